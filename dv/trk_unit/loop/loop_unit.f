rtl/trk/bba_trk_pkg.sv
rtl/common/bba_ram_2p.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeregfile_128x64.sv
-f rtl/trk/loop/loop.f
-f rtl/trk/loop/loop_sim.f
dv/trk_unit/loop/bba_trk_loop_tb.sv
