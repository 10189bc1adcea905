# Symbol of every grid load that reaches the framer, from the search sequencer through
# tracking with every input free: the proof by k-induction over 4 cycles, and the
# reachability checks (bounded, 40 cycles) of a load of each kind
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL --blackboxed-module pxo_ram_sp --top pxo_grid_fv -f rtl/common/common.f rtl/sss/pxo_sss_pkg.sv rtl/sss/pxo_sss_acq.sv rtl/sss/pxo_sss_excl.sv rtl/sss/pxo_sss_regrid.sv rtl/sss/pxo_sss_slot.sv rtl/sss/pxo_sss_seq.sv -f rtl/trk/trk.f -f rtl/trk/trk_chk.f dv/formal/pxo_grid_fv.sv
cutpoint -blackbox
prep -top pxo_grid_fv

# Fail when the properties are missing, so that an empty proof cannot pass
prove: select -assert-min 1 t:$check r:FLAVOR=assert %i t:$assert %u
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i t:$cover %u

[files]
rtl rtl
dv/formal dv/formal
