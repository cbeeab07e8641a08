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
which counts as a failure. CI runs ``make formal-trk-ci``, which runs every task.

Results
=======

The results below were measured on the shared build machine under load, with
two tasks running side by side.

=============== ============================ ======= =========== ====== ========= ========
Property        Harness                      Task    Engine      Result Depth     Run time
=============== ============================ ======= =========== ====== ========= ========
Sample order    ``bba_trk_formal_samples``   lemmas  k-induction proved unbounded 58 s
Sample order    ``bba_trk_formal_samples``   order   k-induction proved unbounded 97 s
Record order    ``bba_trk_formal_records``   order   k-induction proved unbounded 101 s
One outcome     ``bba_trk_formal_records``   outcome PDR         proved unbounded 23 s
Update latency  ``bba_trk_formal_records``   latency k-induction proved unbounded 21 s
Queue wait      ``bba_trk_formal_records``   wait    k-induction proved unbounded 143 s
=============== ============================ ======= =========== ====== ========= ========

The k-induction tasks use an induction length of 1 cycle for the sample order
and 2 cycles for the others, with Bitwuzla for the sample order, the record
order and the queue wait and Yices for the update latency. A task that ends in any state other than proved fails.

Sample order
============

The harness contains the ingress and the channel pipeline as they are.
Commands, start fields, run-time fields, slots, fetched chips and loop
updates are free. A command names one of the three channels, a stop carries
the sample count of its own cycle, and a start leads the count by 8 to
2^30 - 1 samples, a narrower range than the 8 to 2^31 - 128 that the block
accepts. The record unit reports a STOPPED record only after the channel's
STOPPED op. Samples arrive freely at the port, so losses occur.

One channel and one sample number are picked freely and held. The run window
of the channel opens with the first kept sample whose number n satisfies
n - T >= 0 and closes with the accepted stop command. Every arrival of the
watched number starts a new watch, in which the sample is lost, early, inside
the window or late, so the sample count may wrap any number of times. The
assertions are listed below.

==================== ==========================================================
Assertion            Requirement
==================== ==========================================================
``a_taken_expected`` an accumulate op of the channel carries the watched
                     sample only when it is inside the window
``a_taken_once``     the watched sample is accumulated at most once
``a_no_skip``        a later sample is accumulated only after an inside
                     watched sample
``a_in_order``       an earlier sample is never accumulated after it, while
                     the count lies within 2^31 of its arrival
``a_none_left``      the STOPPED op finds no inside sample left
==================== ==========================================================

Because both choices are free, this covers every sample of every channel.

Both tasks are proved by induction of length one with Bitwuzla, so the
result holds for unbounded time. The induction needs invariants, which
``bba_trk_formal_samples_helpers`` states as assertions. They say that the
input FIFO and the sweep hold kept samples in arrival order with bounded
ages, that pipeline stage k holds the step its channel took k cycles earlier
on that sweep's sample, that the channel's phase, start time and stop count
match the harness window, and where the watched sample is held for each of
its classes. They also state the loss rule: a sample is lost exactly when
four are held at the start of its cycle, where the sample of a sweep still
counts as held in the sweep's first cycle. The age of every number in flight (the count less that number)
is kept as a counter of its own and tied to the number by an equality,
because bounds on differences of free 32-bit words took the solvers many
minutes.

The ``lemmas`` task proves the invariants of the ingress, the pipeline and
the run window (``h_*``). The ``order`` task takes them as assumptions and
proves the watched sample invariants (``w_*``) and the properties. This is
sound because the assumed invariants hold in every reachable state.

The outputs of the carrier and code stages, the NCO state, the chip fetch
and the epoch remainder are cut points with free values. The properties read
only the accumulate, stop, channel and sample fields of the op. These come
from the channel table's decisions on the sweep sample, the channel phase and
the start and stop times, which never read the cut values. Dumps, mixer
values and loop updates therefore cannot change the result, and the proof
holds for runs with any dumps and loop updates.

A cover run outside CI, with the inputs steered, reached the accumulate of
the watched sample 130 cycles after reset and the STOPPED op after it at 154
cycles. In it channel 1 is started with a lead of 8, sample T and the four
before it are lost, and the window opens on the next kept sample. Two
one-line faults in copies of the RTL (a stopping channel that ignores C, and
an input FIFO that also keeps the sample it passes straight to the sweep)
make the ``lemmas`` task fail.

The first run of this harness found that a timed start with a lead near
2^31 could begin on a sample that was still in the input FIFO, because such
a sample lies more than 2^31 behind T and its signed difference from T is
positive. Its invariants then showed that a sample can reach a channel up to
120 numbers behind C once samples are lost, so the specification refuses
leads above 2^31 - 128. The harness keeps leads below 2^30 and does not
reach that limit, which the directed tests check.

The induction also found that a channel stopped on any sweep without a
sample, even when a sample below C had arrived after that sweep started and
still waited in the input FIFO, so that sample was never processed. An empty
sweep now carries the sample count of its first cycle and stops the channel
only when that count is at or after C.

Records and outcomes
====================

The harness contains the dump queue, the loop processor and the record unit.
The correlator's accumulators and op register are left out, and the queue is
pushed directly with free entries. The queue holds 8 entries in flops
instead of 48 in macros, since its logic does not depend on the depth. The
register-file macros of the loop state and the record FIFO return free read
data, so that no property rests on stored values. ``m_axis_tready_i`` and the
profiles are free.

The outputs of the discriminators (with the CORDIC), the loop filters and the
lock detectors are cut, so they take a free value in every cycle. The loop
processor's sequence is set by its busy flag and step counter, which change
only with a pop and with each step, and by the record slot, which waits only
for the record unit. The cut outputs reach nothing but the loop state written
back, the update words and the record fields. No property of this harness can
therefore depend on them, and each one holds for any values these units
produce.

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

The record order and the queue wait are proved by k-induction. Helper assertions in
``bba_trk_formal_records_view`` make it inductive and are proved in the same
task. The view lists every entry on its way, oldest first: the record slot,
the entry in the loop processor, the queue's head, spare and read in flight,
and the RAM words between the read and write pointers. The helpers require
that the entries of a channel carry consecutive numbers from its next record
on, that a STOPPED entry is the last of its channel, that each channel's
entries match the harness's count and flags, and that the queue's count and
pointers agree.

The stream side of the record FIFO is not checked here, because its data
RAM is free. The order on the stream follows from the FIFO order checked by
the RAM FIFO checker in simulation. The dump queue of the harness is the same
``bba_ram_fifo`` module as the record FIFO, so the queue's helpers above also
cover the output stage of the record FIFO.

Update timing
=============

The internal error is raised when a channel processes sample d + 128 before
the update of its dump at sample d has arrived. A full-length check covers
128 sweeps of 24 cycles, so the bound is proved in two parts at 3 channels and
scaled to 24 channels by the arithmetic below.

A dump popped at cycle t is written back at step 40 and sends its update one
cycle later, at t + 42. ``a_update_latency`` watches one pop, picked freely,
and requires the update with the entry's channel and effective sample
d + 128 exactly 42 cycles after the pop, and none before. A helper assertion
keeps the step counter equal to the age of the watched pop.

A dump entry holds the loop processor for 43 cycles, because the record slot
empties one cycle after the update. A STOPPED entry holds it for at most 13
cycles, as its record waits at most 11 cycles for the record unit. With N
channels, an entry has ahead of it at most one entry in service and one dump
and one STOPPED entry of every other channel. A STOPPED entry can also have
the dump of its own channel ahead. The wait bound is

    B = N x (43 + 13) + 42

which is 210 cycles at 3 channels and 1,386 cycles at 24.

``a_update_bound`` requires the update of a watched dump within B cycles of
its push, and ``a_stopped_bound`` requires that the record unit accepts the
record of a watched STOPPED entry within B cycles of its push. Both are proved
by k-induction with a ranking value, the number of cycles the watched entry
can still need. The helper ``h_wait_remaining`` requires that the entry's age
plus this value stays below B, and the induction shows that the value falls
by at least one in every cycle. For an entry still in the queue, the value is
the sum of the terms in the table below.

========================== ====================================================
Term                       Cycles
========================== ====================================================
entry in service           42 - step while the loop processor is busy, or the
                           record unit's remaining beats + 1 while the record
                           slot is full
each dump ahead            44
each STOPPED entry ahead   13
first entry of the queue   2 while it is in the RAM, 1 while it is read
own service                42 for a dump, 11 for a STOPPED entry
========================== ====================================================

A dump ahead counts one cycle more than its service, which covers the cycle
the queue may need to present the next entry. Once the watched dump is in the
loop processor the value is 41 - step, and once a watched STOPPED entry is in
the record slot it is the record unit's remaining beats.

The decrease in each cycle depends on the queue, the loop processor and the
record unit, not on N. At a push, the value is at most 57N + 1 cycles, for a
STOPPED entry behind its own dump and one dump and one STOPPED entry of every
other channel, and at most 57N - 12 cycles for a dump. Both stay below B for N
up to 40, so at 24 channels an update arrives within 1,386 cycles of its push.
The channel reaches sample d + 128 no earlier than 128 sweeps after sample d,
that is 3,072 cycles, less the pipeline depth of 8 cycles, so the margin
exceeds 1,600 cycles. One dump per channel is outstanding, because two dumps
of a channel are at least one code period of 127 chips apart, over 500
samples at the largest code word.

In simulation, ``a_update_latency`` checks the latency of every popped dump,
``a_update_wait`` and ``a_stopped_wait`` check B for the build's channel
count, and ``a_dump_one_open`` and ``a_push_after_stopped`` check the pushes
that B counts on. The internal error pulse is asserted never to fire
(``a_update_before_sample``).

Simulation
==========

``bba_trk_formal_sva`` holds the properties for every channel of the
build, with the wait bound B of its channel count. The sample check keeps a
window of 256 sample numbers per channel in place of the free choice of the
proof, wide enough for samples 120 numbers behind the count, and the record
check keeps the two entries that each channel can have on their way.
