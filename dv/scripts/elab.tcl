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

# Flatten so that loops across modules are seen, and drop unused nets
yosys proc
yosys flatten
yosys opt_clean -purge

# Reject latches, loops and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
yosys check -assert

# Reject undriven nets that are used. The slang front end ties them to x, so
# look for x where it reaches logic. Multiplexer data inputs (unused branches
# of full cases, indices past an array), asynchronous read clocks and masked
# memory write lanes carry x legitimately, and are not searched.
yosys write_rtlil $dump
set handle [open $dump r]
set undriven 0
set cell_type "-"
set allowed {
  {$mux A} {$mux B} {$pmux A} {$pmux B} {$bmux A} {$bwmux A} {$bwmux B}
  {$memrd_v2 CLK} {$memwr_v2 DATA}
}
while {[gets $handle line] >= 0} {
  if {[regexp {^\s*cell\s+(\S+)\s+(\S+)} $line -> cell_type cell_name]} {
    continue
  }
  if {[regexp {^\s*end\s*$} $line]} {
    set cell_type "-"
    continue
  }
  if {![regexp {^\s*connect\s+(\S+)\s+(.*)$} $line -> port value]} {
    continue
  }
  if {![regexp {[0-9]+'[01xz]*x} [string range $value 0 2000]]} {
    continue
  }
  set port [string trimleft $port "\\"]
  if {$cell_type eq "-"} {
    puts "elab $top: undriven net $port"
    incr undriven
  } elseif {[lsearch -exact $allowed "$cell_type $port"] < 0} {
    puts "elab $top: undriven value reaches port $port of $cell_type $cell_name"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "elab $top: $undriven undriven nets in use"
}

yosys stat
