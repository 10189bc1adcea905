// Lint waivers
//
// Every waiver names the file it applies to and gives its reason.

`verilator_config

// Shared package
// The package holds the constants of every unit, so a build of one unit
// leaves the others' constants unused.
lint_off -rule UNUSEDPARAM -file "rtl/common/pxo_pkg.sv"
// pxo_occ_starts takes the whole descriptor and reads only its DMRS fields.
lint_off -rule UNUSEDSIGNAL -file "rtl/common/pxo_pkg.sv" -match "*'desc'*"
// The macro table serves both memory wrappers, and each uses part of it.
lint_off -rule UNUSEDPARAM -file "rtl/common/pxo_mem_pkg.sv"

// Testbenches
// Monitors in testbenches bump counters with blocking assignments so that the
// final report sees them at once.
lint_off -rule BLKSEQ -file "dv/*"
// Testbenches draw random delays, which the scheduler cannot prove nonzero.
lint_off -rule ZERODLY -file "dv/*"
// The reference edge counter uses the reset input asynchronously, like the
// design it models, and the comparison samples it.
lint_off -rule SYNCASYNCNET -file "dv/unit/common/tb_pxo_rst_sync.sv"

// Checkers
// Checkers clear their scoreboards on the asynchronous reset and also use it
// in the disable condition of their properties.
lint_off -rule SYNCASYNCNET -file "rtl/*_chk.sv"

// Common library
// The flop variant of the register file holds no control state, so only the
// macro variant uses the reset.
lint_off -rule UNUSEDSIGNAL -file "rtl/common/pxo_rf_1r1w.sv" -match "*'rst_n'*"

// Reset synchronizer
// The synchronized reset is the asynchronous reset of every unit, and pxo_ctl also drives
// pready from it so that an APB access waits while the logic is in reset.
lint_off -rule SYNCASYNCNET -file "rtl/common/pxo_rst_sync.sv"
