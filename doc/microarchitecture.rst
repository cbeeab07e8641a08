==================================================
Brownbul-ACQ acquisition engine: microarchitecture
==================================================

.. sectnum::

Design
======

The engine is a chain of six datapath units under one job sequencer. Samples
enter the ingress, which applies the start rule, mixes each sample to baseband
and holds it for a 24-cycle sweep. During the sweep the code window presents
16 replica chips per cycle and the correlator bank adds or subtracts the
sample into 384 accumulators. Dumps go to one of two corner-turn buffers, the
frame reader feeds the FFT one point per cycle, and the detector squares each
output, accumulates it into the noncoherent map and sweeps the map after the
final segment. The sequencer owns the registers, the job records and the
result stream.

All units run on ``clk_i`` from the synchronized reset. Numbers, formats and
every externally visible rule are given in the interface specification
(``doc/interface.rst``). This document gives the unit boundaries and the
contracts between units.

The units and their modules are listed below.

=================== ================================= =========================
Unit                Modules                           Storage
=================== ================================= =========================
Ingress             ``bba_ingress``,                  input FIFO (4 x 40 bits)
                    ``bba_carrier_nco``,
                    ``bba_sine_table``, ``bba_mixer``
Code window         ``bba_code_window`` and its       replica RAM (256 x 64),
                    submodules                        two 384-position windows
Correlator bank     ``bba_correlator``                384 x 2 x 15-bit flops
Corner turn         ``bba_corner_turn`` and its       2 buffers of 6 macros
                    submodules                        (256 x 256)
FFT                 ``bba_fft`` and its stages        delay lines in flops
Power and detector  ``bba_detector``, ``bba_power``,  map in 6 macros
                    ``bba_nc_accum``, ...             (256 x 256)
Job sequencer       ``bba_sequencer`` and its         16 job records, result
                    submodules                        FIFO (32 x 65 bits)
Common              ``bba_ram_sp``, ``bba_fifo``,
                    ``bba_reset_sync``
=================== ================================= =========================

Common blocks
=============

``bba_ram_sp`` is the single-port RAM wrapper, with parameters ``Depth`` and
``Width``. A read request (``req_i`` high, ``we_i`` low) returns data on
``rdata_o`` in the next cycle, and the data is held until the next read. An
array of at most 4,096 bits is built from flops. A larger array maps to one
macro of the PDK: 256 x 64 to ``fakeram_256x64`` and 256 x 65 to 256 x 256 to
``fakeram7_256x256``, with the unused bits tied off. Any other shape stops the
elaboration. The macro simulation models in ``rtl/models`` are the project's
own.

``bba_fifo`` is a flop FIFO with parameters ``Width`` and ``Depth``, ports
``push_i``, ``push_data_i``, ``pop_i``, ``pop_data_o`` (the head, valid while
not empty), ``full_o``, ``empty_o`` and ``count_o``. A push when full or a pop
when empty is an error caught by its bound checker.

``bba_reset_sync`` asserts its output asynchronously and releases it two
rising edges after its input rises.

Unit contracts
==============

Queue head
----------

The sequencer drives ``sequencer_head`` (``queue_head_t``) from flops: the
oldest queued job, its record number and its descriptor. When the ingress
reports a start or a LATE decision for that record, the head moves to the next
queued job within four cycles, well inside one sample period. Between two
heads ``valid`` is low for two cycles.

Ingress
-------

The ingress pops one sample from its input FIFO per 24-cycle sweep period and
applies the start rule of the interface specification to the head job, using
``window_ingress_preload_done_i`` with a matching
``window_ingress_preload_record_i`` as the preload condition. It reports each
decision on ``ingress_job_event`` (``job_event_t``) as a one-cycle pulse:
``start`` on the first sample of a job, ``late`` for a LATE decision, and
``last`` when the last sample of a job leaves the FIFO. ``sample_index`` is
the index of the sample that caused the event. With the pop in cycle P, a
``last`` with ``stopped`` set comes in cycle P + 1, ``start`` or ``late`` in
cycle P + 2, any other ``last`` in cycle P + 3 and sweep slot 0 in cycle P + 6,
so one sample can give a stopped ``last`` and then a ``start`` or ``late``, or a
``late`` pulse for the head job and then a ``last`` pulse for the running job.

The mixed sample is then held on ``ingress_sweep`` (``sweep_t``) for 24
consecutive cycles with ``slot`` counting 0 to 23. Samples outside a job
produce no sweep. Sweeps of consecutive samples may follow with no gap. The
tags give the job record, the first and last sample of the job, the first and
last sample of a dump, the dump index within the segment, the segment index,
the final-segment flag, L, the dump shift and the wipe-off enable.

Code window
-----------

The code window keeps two windows of 384 positions. One is active for the job
taking samples, and the other is the shadow, which follows the queue head:
whenever the head's record differs from the record loaded in the shadow, the
shadow is preloaded for the head job, and ``preload_done`` is raised with that
record when the preload is complete. A ``start`` event for the shadow's record
claims it. The claimed shadow becomes active on slot 0 of that job's first
sweep, and only then is the old active window released for the next preload.

For the sweep cycle with slot s, the code window drives the code and secondary
bits of hypotheses 16 s to 16 s + 15 on ``window_correlator_bits`` in the next
cycle. After slot 23 of each sweep of a job, the code NCO adds the code rate,
and a carry moves the active window one step forward before the next sweep.

Replica RAM requests from the sequencer (``replica_req_t``) are served when
the code window does not need the macro, and are answered by a one-cycle
``ack`` with the read data. The macro's address, write data and requester
select come only from flops without asynchronous reset, and its enables are
gated by one flop that the reset clears, so a reset assertion can only take
the enables low.

Correlator
----------

The correlator registers the sweep cycle so that it lines up with the code
bits, adds or subtracts the sample into the 16 accumulators of the slot and,
on the dump's last sample, rounds, saturates and wipes each sum. It emits
``correlator_corner_dump`` (``dump_t``) for 24 consecutive cycles per dump, one
slot per cycle in slot order. It never stalls.

Corner turn
-----------

The writer takes a free buffer on slot 0 of dump 0 of a segment, writes each
dump cycle into the two lane halves, updates the block exponents and hands the
buffer to the reader after slot 23 of dump L - 1. If no buffer is free, it
raises ``corner_sequencer_overrun`` with the record, and the segment is not
written.

The reader takes full buffers in order. Before the first buffer of a job
(segment 0) it waits for ``detector_corner_map_busy`` to be low and pulses
``corner_detector_map_take`` with the first point, with the job's record on
``corner_detector_map_record``. It then sends the 384
frames of the buffer on ``corner_fft_point`` (``point_t``), one point per
cycle in dump order, hypotheses in ascending order, with no gap inside a
frame. Every tag field other than ``point`` and the four markers is constant
over a frame. The tag carries the block exponent, the dwell scale (on the final
segment), L and the frame and segment markers.

FFT
---

The FFT takes one point per cycle and produces each frame on
``fft_detector_spectrum`` (``spectrum_t``) at a fixed latency, in position
order, with the input tag and ``point`` set to the output position. Gaps
between frames are allowed and flush the pipeline by themselves. Frames of
both lengths follow each other with no gap and no collision.

Power and detector
------------------

The detector squares each output and drives ``power_check``. It updates the
map row of the frame, and on the final segment drives ``final_check`` with each
final value and keeps the running peak and sum. It sets the map token on
``corner_detector_map_take`` and clears it when the job's result has moved to
the report register. After the final segment's last frame it sweeps the map at
16 cells per cycle, then loads the report register, which
``detector_sequencer_result_valid`` and ``sequencer_detector_result_ready``
empty. The job threshold is read from the sequencer by record through
``detector_sequencer_record`` and ``sequencer_detector_threshold``.

Sequencer
---------

The sequencer keeps 16 job records in submission order. A record is queued at
submit, running from its ``start`` event, and finished when its report is known
(LATE at once, ABORTED or OVERRUN on a stopped ``last``, DONE when the
detector offers the result). The oldest record's
report is assembled into the result FIFO when it is finished and the FIFO has
room for a whole report. The record is then freed.

Job end and cleanup
-------------------

A job that is taking samples is ended early by an abort, by an input FIFO
overflow or by a segment that finds no free buffer (OVERRUN). The sequencer
sends ``sequencer_ingress_stop`` (``job_stop_t``, a one-cycle pulse) with the
job's record. The ingress keeps the request until its next pop. If the job is
still taking samples then, the job ends before that sample, even when it is
the job's last one, which is then handled as a sample outside a job (the
start rule applies to it), and the ingress reports ``last`` with ``stopped``
set and the index of that sample. Otherwise the request is dropped, the job
reports normally and an abort sets ``ABORT_MISSED``.

On ``last`` with ``stopped`` the sequencer finishes the record with status
ABORTED or OVERRUN and pulses ``sequencer_flush`` (``job_flush_t``) with the
record. From that cycle the corner turn and the detector drop every trace of
the record:

- the writer returns a buffer it holds for the record to FREE and ignores the
  record's later dumps, which can still come from the sweep in progress;
- the reader frees the record's full buffers, and a buffer it is reading is
  finished at the end of the current frame (the one whose first point was
  read by the flush cycle) and freed, without a map take unless the take
  leaves in the flush cycle itself;
- the detector drops the record's frames that start after the flush, which
  can still come out of the FFT, and finishes the frame under way, so
  ``power_check`` can show up to L - 1 more points of the record. If the
  record holds the map token, the token is released once the record's map
  writes are done, within L + 5 cycles.

A unit stops dropping a record when the ingress reports a new ``start`` for
it. That can only happen after the record's report has left and a new job
has been preloaded for it, at least 195 cycles after the flush, while the
record's last frames leave the FFT within about 112 cycles. A job whose
last sample has been taken is never stopped, so the detector never sees a
flush for a job in its final pass or sweep.

Start bound
-----------

While samples arrive no more than one sample period apart, an immediate job
starts within 256 cycles of the first cycle in which it is at the head of the
queue and no job is taking samples. The code window must report the preload
of such a head within 230 cycles (about 195 are measured), and the ingress
then decides within 25 cycles: one sample period to the next pop and the
decision itself. The count restarts when the head changes, a job starts
taking samples or a sample period passes without a sample. The formal proof
of this bound assumes the 230-cycle preload, which simulation checks.

Pipeline and budget
===================

The report latency at L = 32 is dominated by the final drain of 12,288 points.
The measured latency of each configuration is given by the tests.
