# ============================================================================
# constraints.sdc : 384 MHz clock and port budgets
# ============================================================================

# ASAP7 libraries give times in ps and capacitance in fF
set clk_period 2604
set clk_port   clk_i

create_clock -name core_clk -period $clk_period [get_ports $clk_port]

# ============================================================================
# Port delays
# ============================================================================

# Every unit is timed alone with 30% of the cycle outside each port, so it
# may spend 70% from a flop to an output and 70% from an input to a flop,
# and 40% from an input to an output. These budgets do not add up to one
# cycle. A path from a flop in one unit to a flop in another is timed only
# as two halves in two runs, and may take up to 1.4 cycles and pass both.
set io_max [expr {0.30 * $clk_period}]

# An input can change one clock to output after the edge (33 ps for
# DFFHQNx1), so 30 ps is assumed. An output must hold for the receiver's hold
# time (under 10 ps) plus 10 ps of skew between units.
set in_min  30
set out_min -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max  -clock core_clk $data_inputs
set_input_delay  -min $in_min  -clock core_clk $data_inputs
set_output_delay -max $io_max  -clock core_clk [all_outputs]
set_output_delay -min $out_min -clock core_clk [all_outputs]

# ============================================================================
# Drive and load
# ============================================================================

# Inputs are driven by a small buffer and outputs load four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# Before placement the reset net has no buffer tree, so the timer sees one
# cell driving every asynchronous reset pin and gives the net a slew of tens
# of nanoseconds. Paths into those pins are therefore cut for synthesis.
# Layout lifts the cut before clock tree synthesis (syn/pnr_reset.tcl), once
# the reset tree is buffered, so recovery and removal are timed and repaired
# from then on. A path from the reset into a data pin or a port is always
# timed.
set_false_path -to [all_registers -async_pins]
