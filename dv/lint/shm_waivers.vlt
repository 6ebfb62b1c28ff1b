// =============================================================================
// shm_waivers.vlt
// Lint waivers shared by every build
// =============================================================================

`verilator_config

// Assertions read the asynchronous reset in their disable iff clause, which
// is the intended use and not a reset-domain mix.
lint_off -rule SYNCASYNCNET

// Outputs that a parent does not use, such as a FIFO's count or full flag,
// are connected by name to nothing, which says so more plainly than a dummy
// wire.
lint_off -rule PINCONNECTEMPTY

// The package holds constants for every unit, the model and the register
// header, and no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/shm_pkg.sv"

// Store entries are numbered in SHM_ENTRY_W bits in both builds, and the
// small build's four entries use only the low two. The store's assertions
// check every entry number that reaches it against cons_entries.
lint_off -rule WIDTHTRUNC -file "*rtl/cons/shm_cons_store.sv" -match "Bit extraction of * requires 2 bit index, not 3 bits*"
