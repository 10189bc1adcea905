# Buffer writes at N = 512 against an FFT that keeps the output rules that fft.sby proves:
# the proof by k-induction over 6 cycles, and the reachability checks (bounded, 24 cycles)
# that show the environment is not empty
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL --blackboxed-module pxo_ram_sp --top pxo_reb_fv -f rtl/common/common.f -f rtl/reb/reb.f rtl/fft/pxo_fft_account_chk.sv rtl/reb/pxo_reb_account_chk.sv dv/formal/pxo_reb_fv.sv
cutpoint -blackbox
prep -top pxo_reb_fv

# Take the FFT's output rules, proved by fft.sby, as assumptions
chformal -assert2assume pxo_reb_fv/u_fft_chk.f_*

# Fail when the properties are missing, so that an empty proof cannot pass
prove: select -assert-min 1 t:$check r:FLAVOR=assert %i t:$assert %u
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i t:$cover %u

[files]
rtl rtl
dv/formal dv/formal
