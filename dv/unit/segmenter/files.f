rtl/mqv_pkg.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_segmenter.sv
