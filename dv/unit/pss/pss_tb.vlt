// PSS unit testbench lint waivers

`verilator_config

// The testbench forces the vector count of the unit once before a run to stand for a run
// started 2^32 vectors after the enable, and the release is seen as a second writer.
lint_off -rule MULTIDRIVEN -file "rtl/pss/pxo_pss.sv" -match "*vec_count_q*"
