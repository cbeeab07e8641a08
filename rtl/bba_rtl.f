rtl/bba_pkg.sv
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/code/code.f
-f rtl/corner/corner.f
-f rtl/fft/fft.f
-f rtl/detector/detector.f
-f rtl/sequencer/sequencer.f
rtl/bba_top.sv
