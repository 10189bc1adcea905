# Generic gate netlist of a unit netlist, for Verilator

set top $::env(PXO_TOP)

# Read the cells with their functions and the macros as black boxes
foreach lib $::env(PXO_CELL_LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# Flatten the cells and the unit's parts into gates and flops
foreach netlist $::env(PXO_NETLISTS) {
  yosys read_verilog $netlist
}
yosys hierarchy -check -top $top
yosys flatten
yosys opt_clean -purge
yosys tee -o $::env(PXO_OUT).stat stat
yosys write_verilog -noattr $::env(PXO_OUT)
