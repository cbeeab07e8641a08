rtl/fft/bba_fft_pkg.sv
rtl/fft/bba_fft_twiddle_rom.sv
rtl/fft/bba_fft_delay.sv
rtl/fft/bba_fft_tag_store.sv
rtl/fft/bba_fft_butterfly.sv
rtl/fft/bba_fft_rotator.sv
rtl/fft/bba_fft.sv
