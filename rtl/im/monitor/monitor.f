rtl/im/monitor/bba_im_monitor.sv
