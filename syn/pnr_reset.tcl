# ============================================================================
# pnr_reset.tcl : time the buffered reset tree from clock tree synthesis on
# ============================================================================

unset_path_exceptions -to [all_registers -async_pins]
