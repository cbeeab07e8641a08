rtl/im/notch/bba_im_notch_pkg.sv
rtl/im/notch/bba_im_notch_mult.sv
rtl/im/notch/bba_im_notch_ratio.sv
rtl/im/notch/bba_im_notch_average.sv
rtl/im/notch/bba_im_notch_stage.sv
rtl/im/notch/bba_im_notch.sv
