// ============================================================================
// mqv_tb_core_wrap.vlt : hierarchical block for the chassis build
// ============================================================================

`verilator_config

// Each core is verilated once and shared by the eight instances
hier_block -module "mqv_tb_core_wrap"
