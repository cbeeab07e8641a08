rtl/trk/record/bba_trk_record.sv
