rtl/im/ingress/bba_im_ingress.sv
