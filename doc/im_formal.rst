=================================================================
Brownbul-ACQ interference-mitigation front end: formal proofs
=================================================================

.. sectnum::

Proof set
=========

Four properties of the front end are proved with SymbiYosys. Every accepted
sample leaves the output port exactly once, in order of acceptance, in cycle
O = S + 416 after its sweep cycle S. No setting bank is overwritten while a
sample tagged with it is inside the block, from its arrival to its output
cycle. Every window end yields exactly one published snapshot or one
missed-window count. ``SAMPLE_COUNT`` and ``MISSED_COUNT`` count every event
and wrap from 2^32 - 1 to zero. Each harness in ``formal/`` instantiates the RTL units
as they are and drives their neighbours with free inputs under the
assumptions given below.

The delay line is proved at its full depth of 16 sweeps, because the
induction states where each sample is held and needs no unrolling over the
416 cycles of the latency. The notch arithmetic is cut free.

The harness properties are single-expression clocked assertions. The same
properties are written as concurrent assertions in ``bba_im_formal_sva``,
which ``bba_im_formal_sva_bind`` binds into ``bba_im_top`` in simulation, so
every front end test module runs them.

``make formal-im`` runs every proof task, and each task has a target of its
own. CI runs ``make formal-im-ci``, which runs every proof task. A task fails
on any result other than a pass, and each stops after 300 s, which counts as
a failure.

Results
=======

The results below were measured on the shared build machine under load,
with the sample order cover running beside the other tasks.

============== ========================= ======= =========== ======= ========== ==========
Property       Harness                   Task    Engine      Result  Depth      Run time
============== ========================= ======= =========== ======= ========== ==========
Sample order   ``bba_im_formal_order``   order   k-induction proved  unbounded  7 s
Bank exclusive ``bba_im_formal_banks``   held    k-induction proved  unbounded  5 s
Bank exclusive ``bba_im_formal_banks``   reach   BMC cover   reached 8 cycles   1 s
Window outcome ``bba_im_formal_windows`` outcome k-induction proved  unbounded  4 s
Window outcome ``bba_im_formal_windows`` reach   BMC cover   reached 12 cycles  5 s
Count wrap     ``bba_im_formal_counts``  counts  k-induction proved  unbounded  5 s
Count wrap     ``bba_im_formal_counts``  wrap    BMC cover   reached 4 cycles   14 s
Count wrap     ``bba_im_formal_counts``  check   BMC         passed  12 cycles  13 s
Sample order   ``bba_im_formal_order``   reach   BMC cover   reached 445 cycles 7 min 48 s
============== ========================= ======= =========== ======= ========== ==========

Every proof is a k-induction of length 2 with Bitwuzla, so each result holds
for unbounded time. The cover tasks show that the watched events are
reachable from reset, and the depth given for them is the bound of the
search, except the count wrap cover, which starts from a free state (see
Count wrap). The sample order cover is not in CI, because it runs far past the
time-out of a CI task (``make formal-im-reach``).

Sample order
============

Harness
-------

The harness contains the ingress, the blanker (entry decision and delay
line), the notch bank and the requantizer, connected as in the top. The
reset, the sample port, both setting banks, the current bank, the commit
pulse and its restart set are free inputs. The only assumptions are a reset
in the first cycle and a monitor window ``W`` from 10 to 24 in both banks,
the range that the registers accept. Samples arrive in any cycle, so the
FIFO fills and samples are lost. The units take the harness reset directly,
without the reset synchronizer of the top, and a reset can come in any
cycle.

The notch stage outputs, their requests to the shared multiplier and the
ratio multiplier, and the stage state seen by the bank are cut points with
free values. So are the blanker's decision register and power, and the
products and squares of the requantizer. The properties read the valid
flags, tags, samples, flags and power of the hand-overs, which come from
the units' phase counters, slot decodes and carried registers and never
from the cut values. The proof therefore holds for any values that the
arithmetic produces. The output parts are not checked here, since they are
computed by the cut arithmetic, and the bit-exact tests compare them with
the model.

Reference
---------

The harness keeps its own model of the ingress rules. It counts the samples
waiting at the start of each cycle, loses an arrival when four are waiting,
and lets the sweep starting in cycle S take a sample when one waits or
arrives in cycle S - 1. It records for each of the last 18 sweeps whether
the sweep took a sample, and it forms the tag of every kept arrival from
the current bank, the pending restart set, the losses since the previous
kept sample, the parts at full scale and its own window count.

Assertions
----------

The assertions are listed below.

======================== ========================================================
Assertion                Requirement
======================== ========================================================
``a_output_at_latency``  ``sample_valid_o`` is high exactly in the cycles S + 416
                         of the sweeps that took a sample
``a_monitor_with_port``  the monitor sample is valid with the port sample
``a_lost``               a sample is lost exactly when four are waiting
``a_tag``                every kept sample is tagged as the reference tags it,
                         its window end included
``a_watched_wait``       the watched sample is accepted by a sweep that starts at
                         most 96 cycles after its arrival
``a_watched_accepted``   that sweep holds its parts and tag
``a_watched_blanker``    it leaves the delay line in cycle S + 384 with its parts,
                         tag, suspension flags and power
``a_watched_notch``      it leaves the notch bank in cycle S + 408 with its tag,
                         blank flag, suspension flags and power
``a_watched_port``       it is at the port and the monitor in cycle S + 416 with
                         the same tag, flags and power
======================== ========================================================

The watched sample is one kept arrival, picked by a free input. Its
place in the queue is the number of samples waiting ahead of it. Because the
choice is free, the assertions cover every accepted sample. Together with
``a_output_at_latency`` they show that each output cycle carries the sample
accepted 416 cycles before it, so no sample is lost, duplicated or
reordered, and that a sample arriving in cycle t leaves by t + 512.

Invariants
----------

The induction needs invariants, which the harness states as assertions
(``h_*``). The model's waiting count equals the FIFO count, and the FIFO
write pointer leads the read pointer by the count. The slot equals the
model's phase. The sweep, every delay line entry, the exit register, the
notch bank's busy flag and phase, its output register and the seven valid
stages of the requantizer are each valid exactly when the sweep history
says so. The losses since the last kept sample are at most the phase while
four samples wait and at most 24 otherwise, and the pending restart set and
the window count equal the model's. For the watched sample, the invariants
state where it is held in every cycle until its output, from the FIFO word
at its place to the sweep, delay line entry ``age / 24``, the notch entry
register and the requantizer's held values, and they bound its wait by its
place and the phase.

Cover run
---------

The ``reach`` task covers the watched sample at the output port. In the
trace found, the watched sample arrives in the last cycle of the first sweep
after reset, goes straight into the second sweep and is at the port 416
cycles after that sweep starts, in step 442. The search to 445 cycles took
7 min 48 s, so the task stays outside CI.

Bank exclusivity
================

The harness contains the control unit and the ingress as they are. The
register port, the sample port and the monitor inputs of the control unit
are free, with no assumption on the APB4 protocol, so every sequence of
writes, commits and resets is covered. The watched sample is one kept
arrival, picked freely, with the bank that the ingress tags it with. The
``reach`` task covers a commit that makes the other bank current while the
watched sample is inside.

A sample leaves at most 512 cycles after its arrival, as the sample order
proof shows.
``a_bank_held`` requires that the tagged bank holds the settings it had in
the arrival cycle for the following 512 cycles, and ``a_tag_current`` that
the tag is the current bank. The invariant ``h_watch_lockout`` states that
once a commit has made the other bank current, the lockout counter and the
sample's age add up to at least 575, so the lockout outlasts the sample.
The commit that would overwrite the tagged bank is therefore refused until
the sample has left.

Window outcomes
===============

The harness contains the monitor and the control unit as they are. The
output sample, the floor and stage snapshots, the ingress inputs and the
register port are free, so software clears ``IRQ_STATUS.WINDOW`` in any
cycle, a window end included.

The outcome of a window end in output cycle O is checked in cycle O + 1.
The assertions are listed below.

======================== ========================================================
Assertion                Requirement
======================== ========================================================
``a_window_published``   with ``WINDOW`` clear at the start of O, the snapshot
                         holds the window's number, ``WINDOW`` is set and the
                         missed count is unchanged
``a_window_missed``      with ``WINDOW`` set, the missed count rises by one,
                         ``MISSED`` is set and the snapshot is unchanged
``a_window_none``        without a window end, neither the snapshot nor the
                         missed count changes
``a_missed_count``       the missed count equals the windows discarded
``a_window_events``      the monitor reports exactly one of the two events
======================== ========================================================

The window number is the count of window ends since reset, discarded ones
included, which ``h_number`` ties to the monitor's index. A window end is
the sample that ``a_tag`` tags by the ingress rule, and ``a_watched_port``
shows that this tag reaches the monitor in the sample's output cycle, so
every window end at the ingress yields exactly one outcome.

Count wrap
==========

Harness
-------

The 32-bit counts wrap after 2^32 events, which no simulation reaches, since
2^32 samples take about 1.0 x 10^11 cycles. The harness contains the
ingress, the monitor and the control unit as they are. The sample port, the
monitor's output sample, floor and stage snapshots and the register port are
free. The register port is held to the APB4 rule that an access phase
follows a setup phase to the same address and direction, because the read
data of an access is taken from the setup phase. The harness counts the
samples at the port and the window ends that find ``IRQ_STATUS.WINDOW`` set
at the start of their output cycle, each in its own 32-bit counter that wraps.

Assertions and tasks
--------------------

The assertions are listed below.

======================== ========================================================
Assertion                Requirement
======================== ========================================================
``a_sample_count``       the ingress count equals the harness's sample count
``a_missed_count``       the monitor's missed count equals the harness's count
                         of discarded windows
``a_sample_read``        a read of ``SAMPLE_COUNT`` returns the sample count as
                         it stands at the start of the access cycle
``a_missed_read``        a read of ``MISSED_COUNT`` returns the discarded-window
                         count in the same way
======================== ========================================================

The ``counts`` task proves the assertions by induction from a reset in the
first cycle. The induction step starts from any state in which the
assertions held for two cycles, the harness's counts at 2^32 - 1 included, so
the step from 2^32 - 1 to zero is part of the proof. The ``wrap`` and
``check`` tasks are built with ``FREE_START``: every register starts free,
the reset never comes, the harness's counts start equal to the block's, and
no access is in the first cycle, whose read data would come from the free
state. The ``wrap`` task covers ``c_sample_wrap`` and ``c_missed_wrap``, a
read of each count returning zero after a read of the same count that
returned 2^32 - 1 with exactly one event between them. Both are reached in
step 4. The ``check`` task holds the four assertions along 12 cycles from the
same free start.

With the harness's counts saturating at 2^32 - 1 instead of wrapping, the
``counts`` task fails on ``a_missed_count`` in its induction step, so the
proof depends on the wrap.

Fault checks
============

One-line faults in copies of the RTL were run against the tasks, and each
made its task fail. They are listed below.

=================================================== ========= ==========================
Fault                                               Task      Failing assertion
=================================================== ========= ==========================
ingress FIFO also keeps the sample that goes        order     ``h_waiting``
straight to the sweep
delay line exit taken from the entry one sweep      order     ``h_line_exit``
younger
notch bank hands over the tag of the entering       order     ``a_watched_notch``
sample
lockout loaded with 79 cycles less                  held      ``h_watch_lockout``
commit writes both banks                            held      ``a_bank_held``
window published whatever ``WINDOW``                outcome   ``a_window_events``
a clear of ``IRQ_STATUS`` wins over a set in the    outcome   ``a_window_published``
same cycle
missed count skips blanked window ends              outcome   ``a_missed_count``
=================================================== ========= ==========================

Simulation
==========

``bba_im_formal_sva`` holds the three properties for every sample of a
simulation. It models the ingress queue with the samples themselves and
keeps one entry per sweep for the last 18 sweeps, so it checks the sample,
tag, flags and power at the blanker exit, the notch bank exit and the
output port of every accepted sample, and ``sample_valid_o`` in every cycle.
For the banks it counts, per bank, the samples between their arrival and
their output, and it requires that a commit finds none in the bank it
overwrites, except one leaving in the commit's own cycle. The window
outcomes are checked as in the proof.

The assertions ran without firing in the test modules ``pass``,
``windows``, ``lockout``, ``reset``, ``random``, ``stream``, ``events``,
``pulses``, ``blanker``, ``regs``, ``limits`` and ``agc``. The ``tone`` and
``tones`` modules were not run with them.
