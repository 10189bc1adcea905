rtl/fft/pxo_fft_twiddle_rom.sv
dv/unit/fft/pxo_fft_rom_tb.sv
