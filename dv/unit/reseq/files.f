rtl/mqv_pkg.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_reseq_out.sv
rtl/mqv_reseq_store.sv
rtl/mqv_reseq_age.sv
rtl/mqv_reseq_check.sv
rtl/mqv_reseq.sv
rtl/mqv_regs_ctr.sv
rtl/mqv_regs_pwr.sv
rtl/mqv_regs.sv
