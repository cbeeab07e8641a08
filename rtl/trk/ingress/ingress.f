rtl/trk/ingress/bba_trk_ingress.sv
