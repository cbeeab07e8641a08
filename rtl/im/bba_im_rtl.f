rtl/im/bba_im_pkg.sv
rtl/common/bba_apb_pkg.sv
rtl/common/bba_reset_sync.sv
rtl/common/bba_fifo.sv
-f rtl/im/ingress/ingress.f
-f rtl/im/blanker/blanker.f
-f rtl/im/notch/notch.f
-f rtl/im/requant/requant.f
-f rtl/im/monitor/monitor.f
-f rtl/im/control/control.f
rtl/im/bba_im_top.sv
