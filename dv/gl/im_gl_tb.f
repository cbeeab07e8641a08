dv/im_tb/bba_im_tb_top.sv
