// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Assertions use rst_ni in disable iff, which Verilator reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET

// The package holds format constants that not every build uses
lint_off -rule UNUSEDPARAM -file "*/mqv_pkg.sv"
