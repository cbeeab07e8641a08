rtl/im/requant/bba_im_agc_checker.sv
rtl/im/requant/bba_im_agc_bind.sv
rtl/im/requant/bba_im_requant_checker.sv
rtl/im/requant/bba_im_requant_bind.sv
