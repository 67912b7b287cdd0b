# ============================================================================
# pnr_cts.tcl : setup and hold repair after clock tree synthesis
# ============================================================================

# The ports' minimum delays are taken at the clock port, so every input that
# feeds a flop directly is short by the insertion delay of the clock tree
# and takes a chain of hold buffers. On a block whose data inputs are nearly
# all registered that is more than the resizer's default share of 20% new
# buffers, so the share is raised here and the repair runs to the end.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "Detailed placement failed after the timing repair: $message"
}
check_placement -verbose
