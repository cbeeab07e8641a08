rtl/bba_pkg.sv
rtl/trk/bba_trk_pkg.sv
rtl/common/bba_ram_sp.sv
rtl/common/bba_ram_2p.sv
rtl/common/bba_ram_fifo.sv
rtl/common/bba_fifo.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeregfile_128x64.sv
-f rtl/common/common_sim.f
rtl/common/bba_ram_fifo_checker.sv
rtl/common/bba_ram_fifo_bind.sv
-f rtl/trk/corr/corr.f
-f rtl/trk/corr/corr_sim.f
dv/trk_unit/corr/bba_trk_corr_tb.sv
