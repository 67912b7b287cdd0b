rtl/mqv_pkg.sv
rtl/mqv_link_pm.sv
