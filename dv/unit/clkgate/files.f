rtl/mqv_pkg.sv
rtl/mqv_clock_gate.sv
rtl/mqv_segmenter.sv
rtl/mqv_ing_admit.sv
rtl/mqv_host_ingress.sv
rtl/mqv_arb_follower.sv
rtl/mqv_arb_engine.sv
rtl/mqv_arbiter.sv
rtl/mqv_ebm_pkg.sv
rtl/mqv_ebm_master.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_crc32_step.sv
rtl/mqv_crc32_gen.sv
rtl/mqv_link_tx.sv
rtl/mqv_link_rx.sv
rtl/mqv_link_pm.sv
