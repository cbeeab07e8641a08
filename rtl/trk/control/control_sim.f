rtl/trk/control/bba_trk_control_checker.sv
rtl/trk/control/bba_trk_control_bind.sv
