# Every dump yields one record or one drop, in order, and its update in time.
#   order    records of each channel in entry order, STOPPED last, bounded
#            to 20 cycles
#   outcome  one written record or one drop per record, PDR (unbounded)
#   latency  update latency of a popped dump, PDR (not converged in 300 s)
# Queue of 8 entries, loop processor and record unit at three channels, with
# the register-file macros replaced by free read data.

[tasks]
order
outcome
latency

[options]
order: mode bmc
order: depth 20
outcome: mode prove
latency: mode prove
timeout 300

[engines]
order: abc bmc3
outcome: abc pdr
latency: abc pdr

[script]
read_slang --top bba_trk_formal_records -G ChannelCount=3 -G QueueDepth=8 bba_trk_pkg.sv bba_trk_loop_pkg.sv bba_ram_2p.sv bba_trk_formal_regfile64.sv bba_trk_formal_regfile128.sv bba_trk_dump_queue.sv bba_trk_loop_cordic.sv bba_trk_loop_disc.sv bba_trk_loop_filter.sv bba_trk_loop_lock.sv bba_trk_loop.sv bba_trk_record_fifo.sv bba_trk_record.sv bba_trk_formal_records.sv
prep -top bba_trk_formal_records
order: chformal -remove c:a_outcome_* c:a_written_whole c:a_update_* c:a_stopped_bound
outcome: chformal -remove c:a_record_* c:a_stopped_is_last c:a_update_* c:a_stopped_bound
latency: chformal -remove c:a_record_* c:a_stopped_is_last c:a_outcome_* c:a_written_whole c:a_update_bound c:a_stopped_bound
setundef -undriven -anyseq

[files]
../rtl/trk/bba_trk_pkg.sv
../rtl/trk/loop/bba_trk_loop_pkg.sv
../rtl/common/bba_ram_2p.sv
bba_trk_formal_regfile64.sv
bba_trk_formal_regfile128.sv
../rtl/trk/corr/bba_trk_dump_queue.sv
../rtl/trk/loop/bba_trk_loop_cordic.sv
../rtl/trk/loop/bba_trk_loop_disc.sv
../rtl/trk/loop/bba_trk_loop_filter.sv
../rtl/trk/loop/bba_trk_loop_lock.sv
../rtl/trk/loop/bba_trk_loop.sv
../rtl/trk/record/bba_trk_record_fifo.sv
../rtl/trk/record/bba_trk_record.sv
bba_trk_formal_records.sv
