rtl/im/notch/bba_im_notch_checker.sv
rtl/im/notch/bba_im_notch_stage_checker.sv
rtl/im/notch/bba_im_notch_bind.sv
