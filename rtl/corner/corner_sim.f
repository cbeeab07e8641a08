rtl/corner/bba_corner_checker.sv
rtl/corner/bba_corner_bind.sv
