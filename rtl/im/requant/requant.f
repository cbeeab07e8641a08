rtl/im/requant/bba_im_requant.sv
