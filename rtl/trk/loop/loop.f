rtl/trk/loop/bba_trk_loop_pkg.sv
rtl/trk/loop/bba_trk_loop_cordic.sv
rtl/trk/loop/bba_trk_loop_disc.sv
rtl/trk/loop/bba_trk_loop_filter.sv
rtl/trk/loop/bba_trk_loop_lock.sv
rtl/trk/loop/bba_trk_loop.sv
