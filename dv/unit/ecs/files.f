rtl/mqv_pkg.sv
rtl/mqv_ecs_port.sv
rtl/mqv_ecs.sv
