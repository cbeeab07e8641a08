rtl/trk/loop/bba_trk_loop_checker.sv
rtl/trk/loop/bba_trk_loop_bind.sv
