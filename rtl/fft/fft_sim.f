rtl/fft/bba_fft_checker.sv
rtl/fft/bba_fft_butterfly_checker.sv
rtl/fft/bba_fft_bind.sv
