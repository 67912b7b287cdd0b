rtl/mqv_pkg.sv
rtl/mqv_clock_gate.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_segmenter.sv
rtl/mqv_ing_admit.sv
rtl/mqv_host_ingress.sv
