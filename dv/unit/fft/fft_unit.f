rtl/bba_pkg.sv
-f rtl/fft/fft.f
-f rtl/fft/fft_sim.f
dv/unit/fft/bba_fft_tb.sv
