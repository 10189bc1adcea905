# FFT output accounting at N = 512 with the arithmetic cut away: the proof by k-induction
# over 2 cycles, and the reachability checks (bounded, 298 cycles, the first 296 unchecked)
# on a gapless stream, which reach the first output beats. The twiddle lookups, rotators and
# delay lines are cut points, and the rest of the data path drives nothing the properties read.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 298
cover: skip 296
cover: vcd off
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --no-synthesis-define -DFORMAL --blackboxed-module pxo_ram_sp --blackboxed-module pxo_fft_twiddle --blackboxed-module pxo_fft_rotate --blackboxed-module pxo_fft_delay --top pxo_fft_fv -f rtl/common/common.f rtl/fft/pxo_fft_pkg.sv rtl/fft/pxo_fft_twiddle_rom.sv rtl/fft/pxo_fft_twiddle.sv rtl/fft/pxo_fft_rotate.sv rtl/fft/pxo_fft_delay.sv rtl/fft/pxo_fft_run_delay.sv rtl/fft/pxo_fft_stage.sv rtl/fft/pxo_fft_norm.sv rtl/fft/pxo_fft_out.sv rtl/fft/pxo_fft.sv rtl/fft/pxo_fft_account_chk.sv dv/formal/pxo_fft_fv.sv
cover: read_slang --no-synthesis-define -DFORMAL -DFFT_COVER --blackboxed-module pxo_ram_sp --blackboxed-module pxo_fft_twiddle --blackboxed-module pxo_fft_rotate --blackboxed-module pxo_fft_delay --top pxo_fft_fv -f rtl/common/common.f rtl/fft/pxo_fft_pkg.sv rtl/fft/pxo_fft_twiddle_rom.sv rtl/fft/pxo_fft_twiddle.sv rtl/fft/pxo_fft_rotate.sv rtl/fft/pxo_fft_delay.sv rtl/fft/pxo_fft_run_delay.sv rtl/fft/pxo_fft_stage.sv rtl/fft/pxo_fft_norm.sv rtl/fft/pxo_fft_out.sv rtl/fft/pxo_fft.sv rtl/fft/pxo_fft_account_chk.sv dv/formal/pxo_fft_fv.sv
cutpoint -blackbox
prep -top pxo_fft_fv

# Fail when the properties are missing, so that an empty proof cannot pass
prove: select -assert-min 1 t:$check r:FLAVOR=assert %i t:$assert %u
cover: select -assert-min 1 t:$check r:FLAVOR=cover %i t:$cover %u

[files]
rtl rtl
dv/formal dv/formal
