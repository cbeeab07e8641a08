-f rtl/im/bba_im_rtl.f
-f rtl/common/common_sim.f
-f rtl/im/ingress/ingress_sim.f
-f rtl/im/blanker/blanker_sim.f
-f rtl/im/notch/notch_sim.f
-f rtl/im/requant/requant_sim.f
-f rtl/im/monitor/monitor_sim.f
-f rtl/im/control/control_sim.f
rtl/im/bba_im_top_checker.sv
rtl/im/bba_im_top_bind.sv
formal/bba_im_formal_sva.sv
formal/bba_im_formal_sva_bind.sv
