// =============================================================================
// tb_waivers.vlt
// Lint waivers of the common testbench
// =============================================================================

// Read by Verilator only. The simulator takes the file list as it is and
// does not know the configuration syntax.
`ifdef VERILATOR
`verilator_config

// The one-entry FIFO of the testbench makes the count bound of shm_fifo hold
// by its width alone. No shipped build has a FIFO of depth 2^k - 1.
lint_off -rule CMPCONST -file "*rtl/common/shm_fifo.sv" -match "*count_q <= CountW'(DEPTH)*"
`endif
