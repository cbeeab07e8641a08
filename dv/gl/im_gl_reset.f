dv/gl/bba_im_gl_reset_tb.sv
