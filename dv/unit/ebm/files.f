rtl/mqv_pkg.sv
rtl/mqv_ebm_pkg.sv
rtl/mqv_clock_gate.sv
rtl/mqv_ram_sp.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_onehot_mux.sv
rtl/mqv_ebm_free.sv
rtl/mqv_ebm_alloc.sv
rtl/mqv_ebm_banks.sv
rtl/mqv_ebm_linkq.sv
rtl/mqv_ebm_drop.sv
rtl/mqv_ebm_reasm.sv
rtl/mqv_ebm_pktq.sv
rtl/mqv_ebm_master.sv
rtl/mqv_ebm.sv
