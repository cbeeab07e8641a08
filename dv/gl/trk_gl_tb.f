-f dv/gl/trk_models.f
dv/common/bba_tb_clock_reset.sv
dv/trk_tb/bba_trk_tb_top.sv
