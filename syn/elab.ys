# ============================================================================
# elab.ys : read the whole design, reject latches, loops and bad nets
# ============================================================================

read_slang --keep-hierarchy -D SYNTHESIS -f rtl/mqv_core.f --top mqv_core
hierarchy -check -top mqv_core
proc
opt_clean

# The design has no intended latch outside the clock-gate wrapper
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u mqv_clock_gate* %d

# Undriven nets, multiple drivers and combinational loops fail the check
check -assert

# Loops through unit ports, which the check of each module alone misses
flatten
check -assert
