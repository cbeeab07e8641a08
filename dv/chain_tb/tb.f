dv/common/bba_tb_clock_reset.sv
dv/im_tb/bba_im_tb_top.sv
dv/chain_tb/bba_chain_tb_top.sv
