// Lint waivers of the gate-level builds

`verilator_config

// The generic netlists are Yosys output, with unused cell pins and escaped names, so their
// lint is left to the synthesis flow.
lint_off -file "*_generic.v"

// The macro shapes share one file and one pair of macros.
lint_off -rule DECLFILENAME -file "dv/gate/pxo_gate_vlt_macros.sv"

// The package of the unit that a netlist replaces keeps constants that only its RTL reads.
lint_off -rule UNUSEDPARAM -file "rtl/*_pkg.sv"
