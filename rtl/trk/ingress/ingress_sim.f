rtl/trk/ingress/bba_trk_ingress_checker.sv
rtl/trk/ingress/bba_trk_ingress_bind.sv
