rtl/common/bba_apb_protocol_checker.sv
rtl/common/bba_fifo_checker.sv
rtl/common/bba_fifo_bind.sv
