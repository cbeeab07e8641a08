rtl/common/bba_reset_sync.sv
rtl/common/bba_ram_sp.sv
rtl/common/bba_fifo.sv
