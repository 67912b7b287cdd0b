rtl/mqv_pkg.sv
rtl/mqv_credit.sv
