rtl/im/requant/bba_im_agc.sv
rtl/im/requant/bba_im_requant.sv
