dv/gl/bba_gl_reset_bench.sv
dv/gl/bba_im_gl_reset_tb.sv
