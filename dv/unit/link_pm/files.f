rtl/mqv_pkg.sv
rtl/mqv_crc32_step.sv
rtl/mqv_link_rx.sv
rtl/mqv_link_pm.sv
