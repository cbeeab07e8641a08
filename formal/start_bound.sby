# An immediate job at the head starts within 256 cycles.
#   ready   a preloaded head starts within 25 cycles, PDR (unbounded)
#   bound   wait of at most 256 cycles from the lemmas, with the ready result
#           taken as an assumption, k-induction (unbounded)

[tasks]
ready
bound

[options]
ready: mode prove
bound: mode prove
bound: depth 2
timeout 300

[engines]
ready: abc pdr
bound: smtbmc yices

[script]
read_slang --top bba_formal_start_bound bba_pkg.sv bba_fifo.sv bba_sine_table.sv bba_carrier_nco.sv bba_mixer.sv bba_ingress.sv bba_formal_start_bound.sv
prep -top bba_formal_start_bound
ready: chformal -remove c:a_immediate_start_bounded c:a_age_in_range c:a_wait_has_head c:a_wait_within_age c:a_wait_within_ready
bound: chformal -assert2assume c:a_preloaded_start_bounded
setundef -undriven -anyseq

[files]
../rtl/bba_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/ingress/bba_sine_table.sv
../rtl/ingress/bba_carrier_nco.sv
../rtl/ingress/bba_mixer.sv
../rtl/ingress/bba_ingress.sv
bba_formal_start_bound.sv
