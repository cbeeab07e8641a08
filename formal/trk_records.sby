# Records in order, one outcome per record, update latency and queue wait
#   order    records in entry order, STOPPED last, k-induction of length 2
#   outcome  one written record or one drop per record, PDR
#   latency  update exactly 42 cycles after the pop of a dump, k-induction
#            of length 2
#   wait     update, or acceptance of a STOPPED record, within the wait
#            bound of the push, k-induction of length 2
# Queue of 8 entries, loop processor and record unit at three channels, with
# the register-file macros replaced by free read data. The discriminators,
# filters and lock detectors of the loop processor are cut, so their outputs
# are free. For PDR the queue RAM is split into single-bit flops, so that the
# entry fields no property reads leave the model.

[tasks]
order
outcome
latency
wait

[options]
order: mode prove
order: depth 2
outcome: mode prove
latency: mode prove
latency: depth 2
wait: mode prove
wait: depth 2
timeout 300

[engines]
order: smtbmc bitwuzla
outcome: abc pdr
latency: smtbmc yices
wait: smtbmc bitwuzla

[script]
read_slang --top bba_trk_formal_records -G ChannelCount=3 -G QueueDepth=8 bba_trk_pkg.sv bba_trk_loop_pkg.sv bba_ram_2p.sv bba_trk_formal_regfile64.sv bba_trk_formal_regfile128.sv bba_ram_fifo.sv bba_trk_loop_cordic.sv bba_trk_loop_disc.sv bba_trk_loop_filter.sv bba_trk_loop_lock.sv bba_trk_loop.sv bba_trk_record.sv bba_trk_formal_records_pkg.sv bba_trk_formal_records_view.sv bba_trk_formal_records.sv
prep -top bba_trk_formal_records
cutpoint w:u_loop.u_disc.*_o w:u_loop.u_filter.*_o w:u_loop.u_lock.*_o
order: chformal -remove c:a_outcome_* c:a_written_whole c:a_update_* c:a_stopped_bound c:h_latency_* c:h_wait_*
outcome: chformal -remove c:a_record_* c:a_stopped_is_last c:a_update_* c:a_stopped_bound c:h_* c:u_view.*
latency: chformal -remove c:a_record_* c:a_stopped_is_last c:a_outcome_* c:a_written_whole c:a_update_bound c:a_update_expected c:a_stopped_bound c:h_wait_* c:u_view.*
wait: chformal -remove c:a_record_* c:a_stopped_is_last c:a_outcome_* c:a_written_whole c:a_update_latency c:h_latency_*
setundef -undriven -anyseq
outcome: memory_map
outcome: simplemap
outcome: opt_clean

[files]
../rtl/trk/bba_trk_pkg.sv
../rtl/trk/loop/bba_trk_loop_pkg.sv
../rtl/common/bba_ram_2p.sv
bba_trk_formal_regfile64.sv
bba_trk_formal_regfile128.sv
../rtl/common/bba_ram_fifo.sv
../rtl/trk/loop/bba_trk_loop_cordic.sv
../rtl/trk/loop/bba_trk_loop_disc.sv
../rtl/trk/loop/bba_trk_loop_filter.sv
../rtl/trk/loop/bba_trk_loop_lock.sv
../rtl/trk/loop/bba_trk_loop.sv
../rtl/trk/record/bba_trk_record.sv
bba_trk_formal_records_pkg.sv
bba_trk_formal_records_view.sv
bba_trk_formal_records.sv
