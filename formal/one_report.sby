# Exactly one report per job, in submission order.
#   records    job records and report writer, k-induction (unbounded)
#   fifo_odd   result FIFO order at depth 5, PDR (unbounded)
#   fifo_even  result FIFO order at depth 8, PDR (unbounded)
#   reach      covers: the watched report and a second report on the stream
#   stream     stream-side properties end to end, bounded to 22 cycles

[tasks]
records design
reach design
stream design
fifo_odd fifo
fifo_even fifo

[options]
records: mode prove
records: depth 2
fifo: mode prove
reach: mode cover
reach: depth 22
stream: mode bmc
stream: depth 22
timeout 300

[engines]
# Reach maps the result FIFO to flops and stream runs the bit-level BMC.
# With the FIFO as an SMT array, each took about three minutes.
records: smtbmc yices
reach: smtbmc --nomem yices
stream: abc bmc3
fifo: abc pdr

[script]
design: read_slang --top bba_formal_one_report bba_pkg.sv bba_fifo.sv bba_job_records.sv bba_report_out.sv bba_formal_one_report.sv
design: prep -top bba_formal_one_report
records: chformal -remove c:a_report_of_submitted_job c:a_report_of_watched_job c:a_outstanding_bounded
fifo_odd: read_slang --top bba_formal_fifo_order -G Depth=5 bba_pkg.sv bba_fifo.sv bba_formal_fifo_order.sv
fifo_even: read_slang --top bba_formal_fifo_order -G Depth=8 bba_pkg.sv bba_fifo.sv bba_formal_fifo_order.sv
fifo: prep -top bba_formal_fifo_order
setundef -undriven -anyseq

[files]
../rtl/bba_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/sequencer/bba_job_records.sv
../rtl/sequencer/bba_report_out.sv
bba_formal_one_report.sv
bba_formal_fifo_order.sv
