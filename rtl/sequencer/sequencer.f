rtl/sequencer/bba_apb_regs.sv
rtl/sequencer/bba_job_records.sv
rtl/sequencer/bba_report_out.sv
rtl/sequencer/bba_sequencer.sv
