rtl/trk/corr/bba_trk_dump_queue_checker.sv
rtl/trk/corr/bba_trk_dump_queue_bind.sv
rtl/trk/corr/bba_trk_correlator_checker.sv
rtl/trk/corr/bba_trk_correlator_bind.sv
