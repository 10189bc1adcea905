# Elaboration check

set top $::env(PXO_TOP)
set dump $::env(PXO_DUMP)

# Read macro views as black boxes
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# Read the design as synthesis sees it
set slang_args [list -DSYNTHESIS --top $top]
foreach param $::env(PXO_PARAMS) {
  lappend slang_args -G $param
}
foreach flist $::env(PXO_FLISTS) {
  lappend slang_args -f $flist
}
yosys read_slang {*}$slang_args

# Elaborate
yosys hierarchy -check -top $top

# Reject undriven nets. The slang front end drives them with x through a
# buffer, which check cannot see, so look for those buffers.
yosys write_rtlil $dump
set handle [open $dump r]
set undriven 0
set cell_type "-"
while {[gets $handle line] >= 0} {
  regexp {^\s*cell\s+(\S+)\s+\S+} $line -> cell_type
  if {[regexp {^\s*end\s*$} $line]} {
    set cell_type "-"
  }
  if {$cell_type eq "\$buf" && [regexp {^\s*connect\s+\\A\s+.*[0-9]+'[01xz]*x} $line]} {
    set undriven_line $line
  }
  if {$cell_type eq "\$buf" && [info exists undriven_line]
      && [regexp {^\s*connect\s+\\Y\s+(.*)$} $line -> net]} {
    puts "elab $top: undriven bits in $net"
    incr undriven
    unset undriven_line
  }
}
close $handle
if {$undriven > 0} {
  error "elab $top: $undriven undriven nets"
}

# Flatten so that loops across modules are seen
yosys proc
yosys flatten
yosys opt_clean

# Reject latches, loops and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
yosys check -assert

yosys stat
