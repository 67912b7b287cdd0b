dv/model/mqv_model_pkg.sv
dv/model/mqv_model_selftest.sv
