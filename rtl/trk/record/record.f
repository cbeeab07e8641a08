rtl/trk/record/bba_trk_record_fifo.sv
rtl/trk/record/bba_trk_record.sv
