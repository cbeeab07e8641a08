===============================================
Brownbul-ACQ acquisition engine: formal proofs
===============================================

.. sectnum::

Proof set
=========

Three properties are proved with SymbiYosys: the corner-turn buffers are
owned exclusively, every job yields exactly one report in submission order,
and an immediate job at the head of the queue starts within the start bound of
the microarchitecture specification (section "Start bound"). Each proof runs on
a harness in ``formal/`` that instantiates the RTL units as they are and
replaces their neighbours with free inputs under stated assumptions.

The proof flow reads immediate assertions and clocked assertions of one
expression only, so every harness property has that form. The same properties
are carried as concurrent assertions by the checkers bound in simulation
(``bba_corner_checker``, ``bba_top_checker`` and ``bba_report_checker``), where
every test checks them.

``make formal`` runs every task below and fails on any result other than a
pass. Each task stops after 300 s, which counts as a failure.

Results
=======

The results below were measured in one run of ``make formal`` (3 minutes in
all) on two cores of the build machine, with the design at full size unless
the table says otherwise.

=========== ========================== ========= ============== ======= ========= =========
Property    Harness                    Task      Engine         Result  Depth     Run time
=========== ========================== ========= ============== ======= ========= =========
Ownership   ``bba_formal_ownership``   prove     PDR            proved  unbounded 3 s
One report  ``bba_formal_one_report``  records   k-induction    proved  unbounded 5 s
One report  ``bba_formal_fifo_order``  fifo_odd  PDR, FIFO of 5 proved  unbounded 54 s
One report  ``bba_formal_fifo_order``  fifo_even PDR, FIFO of 8 proved  unbounded 59 s
One report  ``bba_formal_one_report``  reach     SMT cover      reached 22 cycles 32 s
One report  ``bba_formal_one_report``  stream    bit-level BMC  passed  22 cycles 16 s
Start bound ``bba_formal_start_bound`` ready     PDR            proved  unbounded 12 s
Start bound ``bba_formal_start_bound`` bound     k-induction    proved  unbounded under 1 s
=========== ========================== ========= ============== ======= ========= =========

The k-induction tasks run to a depth of 2 with the invariants of the harness.
Every harness also holds its reset low in the first cycle and leaves it free
afterwards.

The reach task maps the result FIFO to flops before it goes to the SMT solver,
and the stream task runs the bit-level BMC of ABC. With the FIFO kept as an SMT
array, the two tasks took 180 s and 187 s alone and ran past the 300 s limit on
two cores shared with two busy processes. With the present engines they take
58 s and 36 s under that load.

Buffer ownership
================

The harness contains the whole corner turn. Its buffer macros are replaced by
a stand-in whose read data is a free value in every cycle, so no property can
rest on buffer contents. Dumps, job events, flushes and the map-busy input are
free, with no assumption on them.

The property holds whenever reset is released: no state other than FREE,
WRITE and READ, at most one buffer in WRITE, that buffer exactly the one the
writer holds, every macro write or exponent update aimed at the buffer in
WRITE, every macro read at a buffer in READ, and the reader busy only on a
buffer in READ.

Exactly one report per job
==========================

Harness
-------

The harness contains the job records and the report writer with its result
FIFO, at 16 records, a 32-entry FIFO and ten beats per report. The register
block, the ingress, the corner turn and the detector are replaced by free
inputs under the assumptions below.

============================ ==================================================
Input                        Assumption
============================ ==================================================
Submit                       only while fewer than 8 jobs are queued and fewer
                             than 16 records are used, as the register block
                             checks
Abort, abort-all, abort tag  free in every cycle
Job event                    at most one of start, LATE and last per cycle
Start                        only while no job takes samples, for the head
                             record shown two cycles earlier
LATE                         for the head record shown two cycles earlier
Last                         only for the job that takes samples
Stopped                      only on a last, after a stop request for that job
Detector result              only for a job that ended without a stop and has
                             no result taken yet, held until taken
Overflow, overrun, count     free
Stream ready                 free
============================ ==================================================

One submission, picked freely, is watched. Its tag has bit 0 set and every
other tag has it clear, so the watched report can be told from all others and
the proof covers every job.

Properties
----------

The records task proves, at the input of the result FIFO, that every report
is written for a submitted job that has no report yet, that the watched job's
report is the one written in its submission place and no other report carries
its tag, that no more than 16 jobs wait for a report, that no beat is written
into a full FIFO, and that TLAST marks beat 9 of each report and only that
beat. The FIFO tasks prove that the FIFO delivers every accepted entry once, in
order, with a count that matches. Together these give the stream property:
reports leave in submission order, one per job.

The FIFO order is proved at depths 5 and 8, not at 32, because a proof at 32
did not finish within 5 minutes. The stream properties themselves (a report
only for a submitted job, the watched report in its place, at most 19 jobs
waiting) are checked directly by the stream task for 22 cycles, which covers
the first two reports on the stream. The reach task shows that the watched
report and a second report do reach the stream within that depth.

Not proved here: that every job is reported within a bound, and the submit
check of the register block, which is assumed. ``bba_top_checker`` checks the
bound in simulation. The count runs while nothing is queued or taking samples
and no beat waits on the stream. While no beat has waited since the last cycle
with every job reported, every job must report within 14,064 cycles of count.
After a beat has waited, each corner-turn buffer can hold a segment that needs
a whole pass once the map is released, so the bound is then 28,928 cycles. It
is the sum of the result FIFO drain (32), the map's own sweep (768) and one
14,064-cycle bound for each buffer.

Start bound
===========

Harness
-------

The harness contains the ingress. The queue head (valid, record and the whole
descriptor, timed jobs included), stop requests and the samples are free. The
code window is replaced by a free preload flag and record, with one
assumption: once the head has kept its record for 230 cycles, the preload flag
is set with that record. The preload of the code window is not part of this
proof and must meet that time.

The wait counts while an immediate job is at the head, no job takes samples
and samples arrive no more than 24 cycles apart. It restarts when the head
changes and ends with the start or LATE decision for the head.

Proof split
-----------

A counter to 256 is too deep for a direct proof, so the proof is split in two
tasks.

========= =================================================================
Task      Statement
========= =================================================================
ready     once the head is preloaded and waiting, it is decided within 25
          cycles (24 fails, so 25 is exact)
bound     with the ready result as an assumption, the wait never exceeds
          256 cycles, from lemmas that tie the wait to the age of the head
========= =================================================================

The start bound therefore holds with 230 cycles of preload plus 26 cycles for
the next sample period and the decision. A preload of 231 cycles breaks the
bound proof. The specified preload of about 195 cycles leaves 35 cycles of
margin.
