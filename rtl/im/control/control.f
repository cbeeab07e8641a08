rtl/im/control/bba_im_control.sv
