rtl/mqv_pkg.sv
rtl/mqv_clock_gate.sv
rtl/mqv_slot_timer.sv
rtl/mqv_load_mon.sv
rtl/mqv_arb_follower.sv
rtl/mqv_arb_engine.sv
rtl/mqv_arbiter.sv
