# SAMPLE_COUNT and MISSED_COUNT count every event and wrap at 2^32.
#   counts  the counts equal the harness's own wrapping counts and their
#           reads return them, 2-induction (unbounded)
#   wrap    covers a read of each count returning 0 after a read returning
#           2^32 - 1 with one event between, from a free start state
#   check   the assertions of counts along 12 cycles from that start state
# Ingress, monitor and control as they are, with free samples, output
# samples, snapshots and register transfers.

[tasks]
counts
wrap
check

[options]
counts: mode prove
counts: depth 2
wrap: mode cover
wrap: depth 8
check: mode bmc
check: depth 12
timeout 300

[engines]
smtbmc bitwuzla

[script]
counts: read_slang --top bba_im_formal_counts bba_im_pkg.sv bba_apb_pkg.sv bba_fifo.sv bba_im_ingress.sv bba_im_monitor.sv bba_im_control_pkg.sv bba_im_control_staging.sv bba_im_control_banks.sv bba_im_control_status.sv bba_im_control.sv bba_im_formal_counts.sv
wrap: read_slang -D FREE_START --top bba_im_formal_counts bba_im_pkg.sv bba_apb_pkg.sv bba_fifo.sv bba_im_ingress.sv bba_im_monitor.sv bba_im_control_pkg.sv bba_im_control_staging.sv bba_im_control_banks.sv bba_im_control_status.sv bba_im_control.sv bba_im_formal_counts.sv
check: read_slang -D FREE_START --top bba_im_formal_counts bba_im_pkg.sv bba_apb_pkg.sv bba_fifo.sv bba_im_ingress.sv bba_im_monitor.sv bba_im_control_pkg.sv bba_im_control_staging.sv bba_im_control_banks.sv bba_im_control_status.sv bba_im_control.sv bba_im_formal_counts.sv
prep -top bba_im_formal_counts
setundef -undriven -anyseq

[files]
../rtl/im/bba_im_pkg.sv
../rtl/common/bba_apb_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/im/ingress/bba_im_ingress.sv
../rtl/im/monitor/bba_im_monitor.sv
../rtl/im/control/bba_im_control_pkg.sv
../rtl/im/control/bba_im_control_staging.sv
../rtl/im/control/bba_im_control_banks.sv
../rtl/im/control/bba_im_control_status.sv
../rtl/im/control/bba_im_control.sv
bba_im_formal_counts.sv
