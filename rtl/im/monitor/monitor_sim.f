rtl/im/monitor/bba_im_monitor_checker.sv
rtl/im/monitor/bba_im_monitor_bind.sv
