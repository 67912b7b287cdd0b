rtl/mqv_pkg.sv
rtl/mqv_dispatch_join.sv
rtl/mqv_dispatch_group.sv
rtl/mqv_dispatch.sv
