rtl/im/blanker/bba_im_blanker_entry.sv
rtl/im/blanker/bba_im_delay_line.sv
rtl/im/blanker/bba_im_blanker.sv
