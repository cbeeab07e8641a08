dv/trk_tb/bba_trk_tb_top.sv
