# No setting bank is overwritten while a sample tagged with it is inside.
#   held    the watched sample's bank keeps its settings for the 512 cycles
#           of its lifetime, 2-induction (unbounded)
#   reach   covers a commit that moves away from the watched sample's bank
# Control and ingress as they are, with free register transfers, samples and
# monitor inputs.

[tasks]
held
reach

[options]
held: mode prove
held: depth 2
reach: mode cover
reach: depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top bba_im_formal_banks bba_im_pkg.sv bba_apb_pkg.sv bba_fifo.sv bba_im_ingress.sv bba_im_control_pkg.sv bba_im_control_staging.sv bba_im_control_banks.sv bba_im_control_status.sv bba_im_control.sv bba_im_formal_banks.sv
prep -top bba_im_formal_banks
setundef -undriven -anyseq

[files]
../rtl/im/bba_im_pkg.sv
../rtl/common/bba_apb_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/im/ingress/bba_im_ingress.sv
../rtl/im/control/bba_im_control_pkg.sv
../rtl/im/control/bba_im_control_staging.sv
../rtl/im/control/bba_im_control_banks.sv
../rtl/im/control/bba_im_control_status.sv
../rtl/im/control/bba_im_control.sv
bba_im_formal_banks.sv
