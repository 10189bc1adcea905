# Elaboration check

set top $::env(PXO_TOP)
set dump $::env(PXO_DUMP)

# Read macro views as black boxes
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# Read the design as synthesis sees it
set slang_args [list -DSYNTHESIS --top $top]
foreach flist $::env(PXO_FLISTS) {
  lappend slang_args -f $flist
}
yosys read_slang {*}$slang_args

# Elaborate and flatten so that loops across modules are seen
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Reject latches, loops and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
yosys check -assert

# Reject undriven nets, which the slang front end ties to x
yosys write_rtlil $dump
set handle [open $dump r]
set undriven 0
set cell "-"
while {[gets $handle line] >= 0} {
  regexp {^\s*cell\s+\S+\s+(\S+)} $line -> cell
  if {[regexp {^\s*end\s*$} $line]} {
    set cell "-"
  }
  if {[regexp {^\s*connect\s+(\S+)\s+.*[0-9]+'[01xz]*x} $line -> net]} {
    puts "elab $top: undriven or x-driven net $net (cell $cell)"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "elab $top: $undriven undriven or x-driven nets"
}
yosys stat
