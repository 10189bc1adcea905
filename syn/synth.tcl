# Synthesis of one unit or of the top level

set top $::env(PXO_TOP)
set out $::env(PXO_OUT)
set asap7 $::env(PXO_ASAP7)
set lib_dir $::env(PXO_LIB_DIR)
set black_boxes $::env(PXO_BLACK_BOXES)

# Unpack the slow-corner cell views
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123} {
  set source [glob $asap7/lib/NLDM/asap7sc7p5t_$group.lib*]
  set target $lib_dir/asap7sc7p5t_$group.lib
  if {![file exists $target]} {
    set partial $target.[pid]
    if {[string match *.gz $source]} {
      exec gzip -dc $source > $partial
    } else {
      file copy $source $partial
    }
    file rename -force $partial $target
  }
  lappend cell_libs $target
}

# Read cells and macros as black boxes
foreach lib $cell_libs {
  yosys read_liberty -lib $lib
}
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# Read the sources, leaving out units that are synthesized on their own
set slang_args [list -DSYNTHESIS --top $top]
foreach module $black_boxes {
  lappend slang_args --blackboxed-module $module
}
foreach flist $::env(PXO_FLISTS) {
  lappend slang_args -f $flist
}
yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top
yosys synth -top $top -flatten -noabc

# Map to cells, leaving out those the platform does not use
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use

# Let abc buffer and size against a typical driver and flop load.
# Without a constraint file abc leaves enables with hundreds of loads on
# one minimum-size gate, which no placer would do.
set constr $out/abc.constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle

# Map the units that PXO_ABC_QUICK names without the SAT sweeps of the default script
# (&fraig, scorr). On the multipliers of pxo_mmse and pxo_eq they ran past an hour.
set abc_args {}
if {[info exists ::env(PXO_ABC_QUICK)] && $::env(PXO_ABC_QUICK) ne ""} {
  set script $out/abc.script
  set handle [open $script w]
  puts $handle "strash; dc2; &get -n; &dch -f; &nf -D 2712; &put"
  puts $handle "buffer; upsize -D 2712; dnsize -D 2712; stime -p"
  close $handle
  lappend abc_args -script $script
}
yosys abc -D 2712 -constr $constr {*}$abc_args {*}$lib_args {*}$dont_use
yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero

# Name cells after the nets they drive so that paths can be read
yosys opt_clean
yosys autoname

# Report area and write the netlist for timing
foreach lib $::env(PXO_MACRO_LIBS) {
  lappend lib_args -liberty $lib
}
yosys tee -o $out/area.txt stat {*}$lib_args
yosys tee -q -o $out/area.json stat -json {*}$lib_args
yosys write_verilog -noattr -noexpr $out/$top.v

# Drop the parameter lists that the front end records on black boxes, which OpenSTA
# cannot read. The black boxes are instantiated without overrides, so the netlists
# synthesized on their own hold the same values.
if {[llength $black_boxes] > 0} {
  set handle [open $out/$top.v r]
  set netlist [read $handle]
  close $handle
  foreach module $black_boxes {
    set pattern [string map [list MODULE $module] {(\n\s*MODULE) #\(\n[^;]*?\n\s*\) }]
    regsub -all $pattern $netlist {\1 } netlist
  }
  set handle [open $out/$top.v w]
  puts -nonewline $handle $netlist
  close $handle
}
