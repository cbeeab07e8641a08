# Every accepted sample leaves the output exactly once, in order, at S + 416.
#   order   output valid, loss and tag rules, and the watched sample from the
#           port to the output, 2-induction (unbounded)
#   reach   covers the watched sample at the output port, outside CI
# Ingress, blanker, notch bank and requantizer as they are, with free banks,
# commits and restart sets. The notch stages, the shared multipliers and the
# products of the blanker and the requantizer are cut, since no property
# reads a value computed from them.

[tasks]
order
reach

[options]
order: mode prove
order: depth 2
reach: mode cover
reach: depth 445
order: timeout 300
reach: timeout 1800

[engines]
order: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang --top bba_im_formal_order bba_im_pkg.sv bba_fifo.sv bba_im_ingress.sv bba_im_blanker_entry.sv bba_im_delay_line.sv bba_im_blanker.sv bba_im_notch_pkg.sv bba_im_notch_mult.sv bba_im_notch_ratio.sv bba_im_notch_average.sv bba_im_notch_stage.sv bba_im_notch.sv bba_im_agc.sv bba_im_requant.sv bba_im_formal_order.sv
prep -top bba_im_formal_order
cutpoint w:u_notch.cascade_x w:u_notch.stage_notch_state w:u_notch.stage_mult_request w:u_notch.stage_ratio_request
cutpoint w:u_blanker.u_entry.decision_q w:u_blanker.u_entry.power_q
cutpoint w:u_requant.partial_low_s3 w:u_requant.partial_high_s3 w:u_requant.square_s2 w:u_requant.rounded_square
opt_clean
setundef -undriven -anyseq

[files]
../rtl/im/bba_im_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/im/ingress/bba_im_ingress.sv
../rtl/im/blanker/bba_im_blanker_entry.sv
../rtl/im/blanker/bba_im_delay_line.sv
../rtl/im/blanker/bba_im_blanker.sv
../rtl/im/notch/bba_im_notch_pkg.sv
../rtl/im/notch/bba_im_notch_mult.sv
../rtl/im/notch/bba_im_notch_ratio.sv
../rtl/im/notch/bba_im_notch_average.sv
../rtl/im/notch/bba_im_notch_stage.sv
../rtl/im/notch/bba_im_notch.sv
../rtl/im/requant/bba_im_agc.sv
../rtl/im/requant/bba_im_requant.sv
bba_im_formal_order.sv
