rtl/im/notch/bba_im_notch.sv
