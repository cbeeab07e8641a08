rtl/sequencer/bba_apb_checker.sv
rtl/sequencer/bba_axis_checker.sv
rtl/sequencer/bba_records_checker.sv
rtl/sequencer/bba_report_checker.sv
rtl/sequencer/bba_sequencer_bind.sv
