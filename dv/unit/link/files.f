rtl/mqv_pkg.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_clock_gate.sv
rtl/mqv_crc32_step.sv
rtl/mqv_crc32_gen.sv
rtl/mqv_pair_seq.sv
rtl/mqv_link_tx.sv
rtl/mqv_link_rx.sv
rtl/mqv_link_pm.sv
rtl/mqv_link.sv
