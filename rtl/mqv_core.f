rtl/mqv_pkg.sv
rtl/mqv_ebm_pkg.sv
rtl/mqv_ram_sp.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_onehot_mux.sv
rtl/mqv_sync.sv
rtl/mqv_reset_sync.sv
rtl/mqv_clock_gate.sv
rtl/mqv_slot_timer.sv
rtl/mqv_regs_ctr.sv
rtl/mqv_arb_ctr.sv
rtl/mqv_regs_pwr.sv
rtl/mqv_regs_crd.sv
rtl/mqv_regs.sv
rtl/mqv_segmenter.sv
rtl/mqv_ing_admit.sv
rtl/mqv_host_ingress.sv
rtl/mqv_ibm_alloc.sv
rtl/mqv_ibm_free.sv
rtl/mqv_ibm_pwr.sv
rtl/mqv_ibm_voq.sv
rtl/mqv_ibm_wr.sv
rtl/mqv_ibm_deq.sv
rtl/mqv_ibm.sv
rtl/mqv_dispatch_join.sv
rtl/mqv_dispatch_group.sv
rtl/mqv_dispatch.sv
rtl/mqv_crc32_step.sv
rtl/mqv_crc32_gen.sv
rtl/mqv_pair_seq.sv
rtl/mqv_link_tx.sv
rtl/mqv_link_rx.sv
rtl/mqv_link_pm.sv
rtl/mqv_link.sv
rtl/mqv_restart.sv
rtl/mqv_load_mon.sv
rtl/mqv_arb_follower.sv
rtl/mqv_arb_engine.sv
rtl/mqv_arbiter.sv
rtl/mqv_reseq_store.sv
rtl/mqv_reseq_out.sv
rtl/mqv_reseq_age.sv
rtl/mqv_reseq_check.sv
rtl/mqv_reseq.sv
rtl/mqv_ebm_free.sv
rtl/mqv_ebm_alloc.sv
rtl/mqv_ebm_banks.sv
rtl/mqv_ebm_linkq.sv
rtl/mqv_ebm_drop.sv
rtl/mqv_ebm_reasm.sv
rtl/mqv_ebm_pktq.sv
rtl/mqv_ebm_master.sv
rtl/mqv_ebm.sv
rtl/mqv_credit.sv
rtl/mqv_ecs_port.sv
rtl/mqv_ecs.sv
rtl/mqv_core.sv
