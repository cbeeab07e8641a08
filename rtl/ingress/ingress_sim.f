rtl/ingress/bba_ingress_checker.sv
rtl/ingress/bba_ingress_bind.sv
