dv/model/mqv_model_pkg.sv
