# =============================================================================
# constraints.sdc
# Clock and port timing of every layout at 400 MHz
# =============================================================================

# ASAP7 libraries count time in picoseconds.
set clk_period     2500
set in_delay_max   500
set in_delay_min   50
set out_delay_max  500
set out_delay_min  0

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# Hold compares launch and capture on the same edge, so jitter drops out and
# only skew variation beyond the propagated tree is left to cover.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $in_delay_max  $data_inputs
set_input_delay  -clock clk -min $in_delay_min  $data_inputs
set_output_delay -clock clk -max $out_delay_max [all_outputs]
set_output_delay -clock clk -min $out_delay_min [all_outputs]

set_load 2 [all_outputs]

# The reset net reaches every flop unbuffered until placement buffers it, so
# only the data pins are timed before then. syn/pnr_reset.tcl takes this back
# ahead of the clock tree, and reset release is timed from there on.
set_false_path -from [get_ports rst_ni]
