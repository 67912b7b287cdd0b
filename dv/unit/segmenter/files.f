rtl/mqv_pkg.sv
rtl/mqv_segmenter.sv
