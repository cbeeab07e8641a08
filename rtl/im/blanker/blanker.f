rtl/im/blanker/bba_im_blanker.sv
