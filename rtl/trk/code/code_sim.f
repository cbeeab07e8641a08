rtl/trk/code/bba_trk_code_store_checker.sv
rtl/trk/code/bba_trk_code_store_bind.sv
