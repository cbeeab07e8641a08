rtl/code/bba_code_window_checker.sv
rtl/code/bba_code_window_bind.sv
rtl/code/bba_correlator_checker.sv
rtl/code/bba_correlator_bind.sv
