rtl/trk/record/bba_trk_record_checker.sv
rtl/trk/record/bba_trk_record_bind.sv
