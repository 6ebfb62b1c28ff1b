# =============================================================================
# pnr_reset.tcl
# Reset release timed from clock tree synthesis on
# =============================================================================

# Placement has buffered the reset net by now, so its recovery and removal
# checks are timed like any other path.
unset_path_exceptions -from [get_ports rst_ni]
