# Every window end yields exactly one published snapshot or one missed window.
#   outcome  publish or discard decided by IRQ_STATUS.WINDOW at the start of
#            the output cycle, nothing without a window end, 2-induction
#            (unbounded)
#   reach    covers: a third window published and a first window discarded
# Monitor and control as they are, with free output samples, stage and
# floor snapshots and register transfers.

[tasks]
outcome
reach

[options]
outcome: mode prove
outcome: depth 2
reach: mode cover
reach: depth 12
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top bba_im_formal_windows bba_im_pkg.sv bba_apb_pkg.sv bba_im_monitor.sv bba_im_control_pkg.sv bba_im_control_staging.sv bba_im_control_banks.sv bba_im_control_status.sv bba_im_control.sv bba_im_formal_windows.sv
prep -top bba_im_formal_windows
setundef -undriven -anyseq

[files]
../rtl/im/bba_im_pkg.sv
../rtl/common/bba_apb_pkg.sv
../rtl/im/monitor/bba_im_monitor.sv
../rtl/im/control/bba_im_control_pkg.sv
../rtl/im/control/bba_im_control_staging.sv
../rtl/im/control/bba_im_control_banks.sv
../rtl/im/control/bba_im_control_status.sv
../rtl/im/control/bba_im_control.sv
bba_im_formal_windows.sv
