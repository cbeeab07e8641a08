rtl/code/bba_code_pkg.sv
rtl/code/bba_replica_port.sv
rtl/code/bba_window_preload.sv
rtl/code/bba_chip_fetch.sv
rtl/code/bba_code_nco.sv
rtl/code/bba_code_window.sv
rtl/code/bba_correlator.sv
