dv/model/mqv_model_pkg.sv
dv/model/mqv_dis_model_pkg.sv
dv/model/mqv_model_sweep.sv
