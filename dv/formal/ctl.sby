# Control unit retirement order: the proof by k-induction over 3 cycles,
# and the reachability checks (bounded, 24 cycles) that show the environment is not empty. The
# FIFOs are the flop reference, whose port timing the common FIFO keeps in
# every form that the control unit uses.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL --top pxo_ctl_fv rtl/common/pxo_pkg.sv rtl/common/pxo_mem_pkg.sv rtl/common/pxo_sat_count.sv dv/formal/pxo_fifo_ref.sv -f rtl/ctl/ctl.f dv/formal/pxo_ctl_fv.sv
cutpoint -blackbox
prep -top pxo_ctl_fv

# Fail when the properties are missing, so that an empty proof cannot pass
prove: select -assert-min 1 t:$check r:FLAVOR=assert %i t:$assert %u
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i t:$cover %u

[files]
rtl rtl
dv/formal dv/formal
