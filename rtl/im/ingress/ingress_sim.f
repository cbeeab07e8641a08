rtl/im/ingress/bba_im_ingress_checker.sv
rtl/im/ingress/bba_im_ingress_bind.sv
