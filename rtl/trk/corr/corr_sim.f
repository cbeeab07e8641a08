rtl/trk/corr/bba_trk_correlator_checker.sv
rtl/trk/corr/bba_trk_correlator_bind.sv
