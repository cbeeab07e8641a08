=================================================================
Brownbul-ACQ interference-mitigation front end: microarchitecture
=================================================================

.. sectnum::

Units
=====

The front end is built from six units below ``bba_im_top``. The package
``bba_im_pkg`` holds their widths, the bank of settings and the structures
that pass between them. Each unit sits in its own folder under ``rtl/im/``
with a synthesis file list and a simulation file list that adds its
checkers.

================ ======================== ==========================================
Unit             Module                   Function
================ ======================== ==========================================
Ingress          ``bba_im_ingress``       input FIFO, sample counter, sweep, bank
                                          and restart tags, lost count, clips,
                                          window ends
Pulse blanker    ``bba_im_blanker``       power, floor, threshold, run limit and
                                          suspension, 16-sweep delay line with pre-
                                          and post-blanking
Notch bank       ``bba_im_notch``         four adaptive notch stages on one shared
                                          pipelined complex multiplier
Requantizer      ``bba_im_requant``       gain, rounding and saturation to 4 bits,
                                          AGC, output port
Monitor          ``bba_im_monitor``       window sums and counts, snapshot
                                          publication, live status
Control          ``bba_im_control``       APB4 slave, staging registers, two banks,
                                          commit and lockout, status and interrupt
================ ======================== ==========================================

Every unit has ``clk_i`` and the synchronized ``rst_ni`` from the top, which
holds ``bba_reset_sync``. No array of the block exceeds 4,096 bits, so the
block has no macro, and the ingress FIFO is the shared ``bba_fifo``.

Timing
======

One sample passes each unit per sweep. Every hand-over happens a fixed
number of cycles after the first cycle S of the sample's sweep, so the
latency is the same for every sample and the units need no handshake.

=================================== =================== =====================
Hand-over                           Cycle               Package constant
=================================== =================== =====================
ingress to blanker (held 24 cycles) S to S + 23         slot 0 to 23
blanker to notch bank (one cycle)   S + 384             ``NotchEntryCycle``
notch bank to requantizer           S + 408             ``RequantEntryCycle``
output port and monitor             S + 416             ``LatencyCycles``
=================================== =================== =====================

A unit carries a sample's tags and side values in one register per
pipeline step. Since a step holds one sample per sweep, a register that is
loaded once per sweep is enough.

Unit ports
==========

The ports between the units are listed below, with their package types.
Ports named after two units carry data from the first to the second.
``control_units_banks`` carries both banks to every unit, and each unit
selects the bank of its sample by ``tag.bank``.

Ingress
-------

The ingress ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``sample_*_i``                  in    as the top              port samples
``control_ingress_bank_i``      in    1                       current bank
``control_ingress_commit_i``    in    1                       pulse: commit accepted,
                                                              in its access cycle
``control_ingress_restart_i``   in    ``restart_t``           restart set, with commit
``control_units_banks_i``       in    ``bank_t [1:0]``        both banks
``ingress_blanker_sweep_o``     out   ``sweep_t``             sample of the sweep,
                                                              registered, slot 0 to 23
``ingress_control_count_o``     out   32 bits                 ``SAMPLE_COUNT``
``ingress_control_lost_o``      out   1                       pulse: a sample was lost
=============================== ===== ======================= ==========================

``slot`` counts 0 to 23 from R0. ``valid``, the tags and the sample change
only when ``slot`` is 0 and hold for the whole sweep. The bank changes at
the end of a commit's access cycle, so a sample arriving in that cycle keeps
the old bank. The pending restart set is ORed with a commit's set at the end
of its access cycle and taken by the next sample that is not lost.

Pulse blanker
-------------

The blanker ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``ingress_blanker_sweep_i``     in    ``sweep_t``             sample of the sweep
``control_units_banks_i``       in    ``bank_t [1:0]``        both banks
``blanker_notch_sample_o``      out   ``blank_sample_t``      sample leaving the delay
                                                              line, one cycle
``blanker_monitor_floor_o``     out   24 bits                 floor after the last
                                                              window-end sample
=============================== ===== ======================= ==========================

The entry decision of the sample of sweep s, with its floor update, run
count, suspension and post-blanking window, finishes inside sweep s. Its
pre-blanking marks reach the entries of the previous ``PRE`` sweeps in the
same sweep. The delay line is a 16-entry shift register that advances once
per sweep, empty entries included, so the entry of sweep s - 16 leaves in
the first cycle of sweep s. The blanker latches the integer part of the
floor after a window-end sample updates it, and holds it for the monitor
until the next window end.

Notch bank
----------

The notch bank ports are listed below.

=============================== ===== ========================== ==========================
Port                            Dir   Type                       Meaning
=============================== ===== ========================== ==========================
``blanker_notch_sample_i``      in    ``blank_sample_t``         stage 0 input
``control_units_banks_i``       in    ``bank_t [1:0]``           both banks
``notch_requant_sample_o``      out   ``notch_sample_t``         stage 3 output, one cycle
``notch_monitor_snapshot_o``    out   ``stage_snapshot_t [3:0]`` stage state after the
                                                                 last window-end sample
=============================== ===== ========================== ==========================

Each stage's state (z, a', the three averages, the warm count and the
engagement) is held in flops. The products of all four stages share one
pipelined complex multiplier of four signed 24 x 24 multipliers on a fixed
schedule of 24 slots per sweep. Each stage takes four slots: its filter
product z x a', its adaptation product u x conj(a'), and two slots of
squares (\|x|^2 with \|y|^2, and \|zc|^2 with \|a|^2). The filter products
depend only on each stage's own state, so the only serial path between the
stages is the subtraction y = x - rnd(p, b) and the mode select. Every
stage writes its state back before the next sample enters, 24 cycles later.
The ratio products of the engagement test (52 x 16 bits) use a separate
small multiplier, one product per stage per sample.

The bank's output v, which an engaged stage adapts on, is registered by
stage 3 in phase 5, after stage 0 has issued its adaptation product in
phase 3. Each stage therefore forms v from its own y. A stage whose output
is y takes rnd(p, b) from the sample and a stage whose output is x takes
nothing, so v is y less the takes of the later stages. A take depends only
on the stage's mode, its restart bit and its state before the sample, and
each stage exports it combinationally. In step 1 a stage registers the sum
of the later stages' takes, which have not run their own step 1 yet, and in
step 2 it forms u = y less that sum when it is engaged, or u = y
otherwise.

The rounded term rnd(p, b) is formed in step 1 as an arithmetic shift of
p + 2^(b-1) on 25 bits, because that sum can leave the 24 bits of p. The
result and p - rnd(p, b) fit 24 bits again since b is at least 2.

Requantizer
-----------

The requantizer ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``notch_requant_sample_i``      in    ``notch_sample_t``      requantizer input
``control_units_banks_i``       in    ``bank_t [1:0]``        both banks
``requant_port_valid_o``        out   1                       ``sample_valid_o``
``requant_port_i_o``            out   4 bits                  ``sample_i_o``
``requant_port_q_o``            out   4 bits                  ``sample_q_o``
``requant_monitor_sample_o``    out   ``out_sample_t``        the output sample's values
                                                              for the monitor
=============================== ===== ======================= ==========================

The port outputs and ``requant_monitor_sample_o`` are registers and are
valid in the same cycle, ``LatencyCycles`` after the sweep start. The AGC
state is updated in the requantizer's own pipeline, once per sample.

Monitor
-------

The monitor ports are listed below.

=============================== ===== ========================== ==========================
Port                            Dir   Type                       Meaning
=============================== ===== ========================== ==========================
``requant_monitor_sample_i``    in    ``out_sample_t``           the output sample
``blanker_monitor_floor_i``     in    24 bits                    floor for the snapshot
``notch_monitor_snapshot_i``    in    ``stage_snapshot_t [3:0]`` stages for the snapshot
``control_monitor_done_i``      in    1                          ``IRQ_STATUS.WINDOW``
``monitor_control_snapshot_o``  out   ``snapshot_t``             ``MON_`` registers
``monitor_control_events_o``    out   ``monitor_events_t``       events of the output cycle
``monitor_control_live_o``      out   ``live_status_t``          live ``STATUS`` fields
``monitor_control_missed_o``    out   32 bits                    ``MISSED_COUNT``
=============================== ===== ========================== ==========================

``monitor_control_events_o`` is decoded from the registered output sample
in its output cycle, so the control sets the sticky bits at the end of that
cycle. The snapshot, the live fields and the missed count are registers
updated at the same edge.

Control
-------

The control ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
APB4 and ``irq_o``              both  as the top              register port
``ingress_control_count_i``     in    32 bits                 ``SAMPLE_COUNT``
``ingress_control_lost_i``      in    1                       sets ``IRQ_STATUS.LOST``
``monitor_control_*_i``         in    as above                snapshot, events, live
                                                              fields, missed count
``control_units_banks_o``       out   ``bank_t [1:0]``        both banks
``control_ingress_bank_o``      out   1                       current bank
``control_ingress_commit_o``    out   1                       pulse: commit accepted
``control_ingress_restart_o``   out   ``restart_t``           restart set of the commit
``control_monitor_done_o``      out   1                       ``IRQ_STATUS.WINDOW``
=============================== ===== ======================= ==========================

An accepted commit writes the staging registers into the bank that is not
current, flips the current bank and starts the 576-cycle lockout counter,
all at the end of its access cycle. The restart set is formed from
``RESTART`` and from the modes of the old current bank and the staging
registers.

Notch schedule
==============

The notch bank counts phases from the cycle in which a sample enters it
(phase 0, ``NotchEntryCycle`` after the sweep start). Stage k runs step j of
its own pipeline in phase j + k, so each stage follows the one before it by
one cycle and the four stages take their multiplier slots in turn. Every step
of a sample ends by phase 21, and the output register and the snapshot are
loaded at the end of phase 23, so the bank holds one sample at a time and
needs no state forwarding between samples. The stages read the settings of
the sample's bank in every phase rather than a copy, which relies on the
commit lockout to keep that bank unchanged while the sample is inside.

The steps of one stage are listed below. The multiplier result of a request
issued in step j is read in step j + 3, and the ratio result in step j + 4.
The multiplier returns the sums of its two lane pairs, which are the parts
of a complex product or two squared magnitudes, and it adds the rounding
of p to the filter product.
Each stage has one two-cycle average unit, which takes Ax, Ay and Aa in
turn.

The step numbers are derived from the step whose result each one reads and
from the latencies, so a deeper multiplier moves every later step with it.
The bound checker stops elaboration when a step would read a register
before its write or when two slots of a stage come closer than four steps,
and it tags every product with the stage and step that asked for it.

==== ========================================================== ==================
Step Action                                                     Multiplier
==== ========================================================== ==================
1    initial state on a restart or in OFF, rnd(p, b),
     p - rnd(p, b), the step shift s and the sum of the
     later stages' takes
2    a, y, u and the stage output, passed to the next stage
3    a' becomes a                                               u x conj(a')
6    fdiv(2g, 2^s), clamped
7    candidate zc                                               \|x\|^2, \|y\|^2
10   \|x\|^2 and \|y\|^2 taken
11   Ax, low half                                               \|zc\|^2, \|a\|^2
12   Ax written, Ay low half
13   Ay and the warm count written
14   ratio product issued (E, or R when engaged), z written     ratio multiplier
     (zc, or the inward move), \|a\|^2 taken
15   Aa, low half                                               z x a'
16   Aa written
18   engagement decided and written, p of the next sample
     written
==== ========================================================== ==================

The slot owners of the shared complex multiplier in each phase of the sweep
are given below. Phases 0 to 2 and 19 to 23 are free.

========= ================== ========= =====================
Phases    Products           Stages    Ratio multiplier
========= ================== ========= =====================
3 to 6    u x conj(a')       0 to 3
7 to 10   \|x\|^2, \|y\|^2   0 to 3
11 to 14  \|zc\|^2, \|a\|^2  0 to 3
14 to 17                               stages 0 to 3
15 to 18  z x a'             0 to 3
========= ================== ========= =====================

A restart or an OFF stage takes the initial state at the end of step 1.
Step 1 reads p and Aa before that write, so it uses zero for both when the
sample restarts the stage. The filter product z x a' is formed for the next
sample in every mode, since it depends only on the stage's own state, and it
is zero after an initial state because a' is then zero.
