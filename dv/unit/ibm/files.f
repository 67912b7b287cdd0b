rtl/mqv_pkg.sv
rtl/mqv_ram_sp.sv
rtl/mqv_ram_1r1w.sv
rtl/mqv_clock_gate.sv
rtl/mqv_ibm_free.sv
rtl/mqv_ibm_pwr.sv
rtl/mqv_ibm_alloc.sv
rtl/mqv_ibm_wr.sv
rtl/mqv_ibm_voq.sv
rtl/mqv_ibm_deq.sv
rtl/mqv_ibm.sv
