rtl/trk/code/bba_trk_code_store.sv
