=================================================
Brownbul-ACQ tracking channel bank: formal proofs
=================================================

.. sectnum::

Proof set
=========

Three properties of the tracking bank are checked with SymbiYosys at a
``ChannelCount`` of 3. Every running channel accumulates each kept sample of
its run exactly once and in order, every dump yields exactly one record or one
counted drop with each channel's records in order and the STOPPED record last,
and every loop update is ready before its effective sample. Each harness in
``formal/`` instantiates the RTL units as they are and drives their
neighbours with free inputs under stated assumptions.

The harness properties are immediate or single-expression clocked
assertions. The same properties are written as concurrent assertions in
``bba_trk_formal_sva``, which ``bba_trk_formal_sva_bind`` binds into
``bba_trk_top`` in simulation, so every tracking test module runs them.

``make formal-trk`` runs every task below, and each task has a target of its
own. A task fails on any result other than a pass, and each stops after 300 s,
which counts as a failure. CI runs ``make formal-trk-ci``, which leaves out the
latency task because it does not finish.

Results
=======

The results below were measured on two cores of the build machine, with two
tasks running side by side.

=============== ============================ ======= ======= ============ ========= ========
Property        Harness                      Task    Engine  Result       Depth     Run time
=============== ============================ ======= ======= ============ ========= ========
Sample order    ``bba_trk_formal_samples``   bmc     BMC     passed       40 cycles 87 s
Record order    ``bba_trk_formal_records``   order   BMC     passed       20 cycles 39 s
One outcome     ``bba_trk_formal_records``   outcome PDR     proved       unbounded 15 s
Update latency  ``bba_trk_formal_records``   latency PDR     not proved   none      300 s
=============== ============================ ======= ======= ============ ========= ========

The bounded results are weak. A depth of 40 cycles reaches the first
accumulate of a channel started in its first sweeps, and a depth of 20 cycles
reaches STOPPED records but no dump record, because a dump record leaves the
loop processor 42 cycles after its pop. PDR did not converge in 300 s on
the sample order harness, the record order properties or the update latency
property. The latency task therefore fails, and it stays in the set.

Sample order
============

The harness contains the ingress and the channel pipeline. Commands, start
fields, run-time fields, slots, fetched chips and loop updates are free. A
command names one of the three channels, a stop carries the sample count of
its own cycle, and a start leads the count by 8 to 2^30 - 1 samples, a
narrower range than the 8 to 2^31 - 8 that the block accepts. The record unit
reports a STOPPED record only after the channel's STOPPED op. Samples arrive
freely at the port, so losses occur.

One channel and one sample number are picked freely and held. The run window
of the channel opens with the arrival of the first sample at or after T and
closes with the accepted
stop command. The watched sample is expected when it arrives inside the window
and is not lost. The assertions require that an accumulate op of the channel
carries the watched sample only when it is expected and only once, that a later
sample is accumulated only after an expected watched sample, that an earlier
sample is never accumulated after it, and that the STOPPED op finds no
expected sample left. Because both choices are free, this covers every sample
of every channel.

The first run of this harness found that a timed start with a lead near
2^31 could begin on a sample that was still in the input FIFO, because such a
sample lies more than 2^31 behind T and its signed difference from T is
positive. The specification now refuses leads above 2^31 - 8.

Records and outcomes
====================

The harness contains the dump queue, the loop processor and the record unit.
The correlator's accumulators and op register are left out, and the queue is
pushed directly with free entries. The queue holds 8 entries in flops
instead of 48 in macros, since its logic does not depend on the depth. The
register-file macros of the loop state and the record FIFO return free read
data, so that no property rests on stored values. ``m_axis_tready_i`` and the
profiles are free.

Each channel pushes at most one dump entry until its update and one STOPPED
entry until its STOPPED record is done, and pushes nothing after a STOPPED
entry. The harness numbers the entries of each channel in their sample field,
which the queue, the loop processor and the record unit carry unchanged.

The properties are listed below.

===================== =========================================================
Assertion             Requirement
===================== =========================================================
``a_record_in_order`` a record carries the next number of its channel
``a_stopped_is_last`` a record is STOPPED exactly when it is the STOPPED entry
``a_outcome_*``       every accepted record ends in one written last beat or
                      one drop pulse, within 11 cycles
``a_written_whole``   a written record has 10 beats, or 2 if STOPPED
===================== =========================================================

The stream side of the record FIFO is not checked here, because its data
RAM is free. The order on the stream follows from the FIFO order checked by
the record FIFO checker in simulation.

Update timing
=============

The internal error is raised when a channel processes sample d + 128 before
the update of its dump at sample d has arrived. A full-length proof covers
128 sweeps of 24 cycles and is beyond a bounded check, so the bound is
built from the loop processor's latency and the arithmetic below.

A dump popped at cycle t sends its update at t + 42 (step 40 is the write and
the update register follows one cycle later). The next pop waits for the
record slot, which the record unit empties within 11 cycles, so a dump entry
holds the processor for at most 43 cycles and a STOPPED entry for at most 13.
With one dump and one STOPPED entry per channel, the last dump of a sample on
which all channels dump waits behind at most 24 dumps and 24 STOPPED entries
in the full bank. Its update therefore arrives within 24 x 43 + 24 x 13 +
42 = 1,386 cycles of its push. The channel reaches sample d + 128 no earlier
than 128 sweeps after sample d, that is 3,072 cycles, less the pipeline
depth of 8 cycles, so the margin exceeds 1,600 cycles. One dump per channel
is outstanding, because two dumps of a channel are at least one code period of
127 chips apart, over 500 samples at the largest code word.

The latency of 42 cycles is written as ``a_update_latency``. PDR did not
prove it within 300 s, and it has not yet been run in simulation. The queue wait bound and
the arithmetic above are argued, not proved. In simulation, the internal error
pulse is asserted never to fire (``a_update_before_sample``).

Simulation
==========

``bba_trk_formal_sva`` holds the three properties for every channel of the
build. The sample check keeps a window of 64 sample numbers per channel in
place of the free choice of the proof, and the record check keeps the two
entries that each channel can have on their way.
