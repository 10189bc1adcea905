# Synthesis for area and timing

set top $::env(PXO_TOP)
set out $::env(PXO_OUT)
set asap7 $::env(PXO_ASAP7)
set lib_dir $::env(PXO_LIB_DIR)

# Read the slow-corner cells and the macros
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123} {
  set source [glob $asap7/lib/NLDM/asap7sc7p5t_$group.lib*]
  set target $lib_dir/asap7sc7p5t_$group.lib
  if {![file exists $target]} {
    if {[string match *.gz $source]} {
      exec gzip -dc $source > $target
    } else {
      file copy $source $target
    }
  }
  lappend cell_libs $target
}
foreach lib $cell_libs {
  yosys read_liberty -lib $lib
}
foreach lib $::env(PXO_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# Read and synthesize the shipped build
yosys read_slang -DSYNTHESIS --top $top -f $::env(PXO_FLIST)
yosys hierarchy -check -top $top
yosys synth -top $top -flatten

# Map to cells, leaving out those the platform does not use
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys abc -D 2713 {*}$lib_args {*}$dont_use
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys opt_clean -purge

# Report area and write the netlist for timing
foreach lib $::env(PXO_MACRO_LIBS) {
  lappend lib_args -liberty $lib
}
yosys tee -o $out/area.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr $out/$top.v
