rtl/trk/corr/bba_trk_dump_queue.sv
rtl/trk/corr/bba_trk_correlator.sv
