rtl/im/control/bba_im_control_checker.sv
rtl/im/control/bba_im_control_bind.sv
