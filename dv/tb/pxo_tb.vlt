// Testbench lint waivers

`verilator_config

// Testbench counts, indices and messages use 32- and 64-bit integers, and narrower
// register fields are widened into them on purpose.
lint_off -rule WIDTHEXPAND -file "dv/tb/*"
lint_off -rule WIDTHEXPAND -file "dv/tests/*"

// Bus models and test monitors update their private state in order inside one clocked
// process. Only the signals they drive into the design use nonblocking assignments.
lint_off -rule BLKSEQ -file "dv/tb/*"
lint_off -rule BLKSEQ -file "dv/tests/*"

// Tests read whole registers to check one field, and discard the data of accesses made only
// for their response.
lint_off -rule UNUSEDSIGNAL -file "dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "dv/tests/*"

// The testbench imports the shared package for a few of its types and constants.
lint_off -rule UNUSEDPARAM -file "dv/tb/*"
lint_off -rule UNUSEDPARAM -file "rtl/common/pxo_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "rtl/common/pxo_pkg.sv"

// Tests poll the reset level from tasks while the bus models use it as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "dv/tb/*"
