-f rtl/models/models.f
-f rtl/bba_rtl.f
-f rtl/common/common_sim.f
-f rtl/ingress/ingress_sim.f
-f rtl/code/code_sim.f
-f rtl/corner/corner_sim.f
-f rtl/fft/fft_sim.f
-f rtl/detector/detector_sim.f
-f rtl/sequencer/sequencer_sim.f
rtl/bba_top_checker.sv
rtl/bba_top_bind.sv
