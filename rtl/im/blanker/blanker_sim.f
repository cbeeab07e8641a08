rtl/im/blanker/bba_im_blanker_checker.sv
rtl/im/blanker/bba_im_blanker_bind.sv
