rtl/ingress/bba_sine_table.sv
rtl/ingress/bba_carrier_nco.sv
rtl/ingress/bba_mixer.sv
rtl/ingress/bba_ingress.sv
