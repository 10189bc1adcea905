# Port lists of the units, for the stubs of the glue check

# Read every unit as a top, as its own synthesis does
set slang_args [list -DSYNTHESIS]
foreach module $::env(PXO_UNITS) {
  lappend slang_args --top $module
}
foreach flist $::env(PXO_FLISTS) {
  lappend slang_args -f $flist
}
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}
yosys read_slang {*}$slang_args

# Keep the ports only
yosys blackbox {*}$::env(PXO_UNITS)
yosys write_verilog -noattr -blackboxes $::env(PXO_OUT)
