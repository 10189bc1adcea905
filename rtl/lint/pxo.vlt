// Lint waivers
//
// Every waiver names the file it applies to and gives its reason.

`verilator_config

// Shared package
// The package holds the constants of every unit, so a build of one unit
// leaves the others' constants unused.
lint_off -rule UNUSEDPARAM -file "rtl/common/pxo_pkg.sv"

// Testbenches
// Monitors in testbenches bump counters with blocking assignments so that the
// final report sees them at once.
lint_off -rule BLKSEQ -file "dv/*"
// Testbenches draw random delays, which the scheduler cannot prove nonzero.
lint_off -rule ZERODLY -file "dv/*"
// The reference edge counter uses the reset input asynchronously, like the
// design it models, and the comparison samples it.
lint_off -rule SYNCASYNCNET -file "dv/unit/common/tb_pxo_rst_sync.sv"
