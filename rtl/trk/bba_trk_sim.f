rtl/models/fakeram7_256x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeregfile_128x64.sv
-f rtl/trk/bba_trk_rtl.f
-f rtl/common/common_sim.f
rtl/common/bba_ram_fifo_checker.sv
rtl/common/bba_ram_fifo_bind.sv
-f rtl/trk/ingress/ingress_sim.f
-f rtl/trk/code/code_sim.f
-f rtl/trk/channel/channel_sim.f
-f rtl/trk/corr/corr_sim.f
-f rtl/trk/loop/loop_sim.f
-f rtl/trk/record/record_sim.f
-f rtl/trk/control/control_sim.f
rtl/trk/bba_trk_top_checker.sv
rtl/trk/bba_trk_top_bind.sv
formal/bba_trk_formal_sva.sv
formal/bba_trk_formal_sva_bind.sv
