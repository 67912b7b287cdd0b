rtl/mqv_pkg.sv
rtl/mqv_regs_ctr.sv
rtl/mqv_regs_pwr.sv
rtl/mqv_restart.sv
