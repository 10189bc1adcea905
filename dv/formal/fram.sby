# Framer sample accounting at N = 512 with grid restarts free in time: the proof by
# k-induction over 14 cycles, and the reachability checks (bounded, 40 cycles) that show
# the environment is not empty
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL --blackboxed-module pxo_ram_sp --top pxo_fram_fv -f rtl/common/common.f -f rtl/fram/fram.f -f rtl/fram/fram_chk.f dv/formal/pxo_fram_fv.sv
cutpoint -blackbox
prep -top pxo_fram_fv

# Fail when the properties are missing, so that an empty proof cannot pass
prove: select -assert-min 1 t:$check r:FLAVOR=assert %i t:$assert %u
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i t:$cover %u

[files]
rtl rtl
dv/formal dv/formal
