dv/tb/bba_tb_top.sv
