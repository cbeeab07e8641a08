rtl/trk/corr/bba_trk_correlator.sv
