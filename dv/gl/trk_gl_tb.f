-f dv/gl/trk_models.f
dv/trk_tb/bba_trk_tb_top.sv
