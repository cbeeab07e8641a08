==========================================
Brownbul-ACQ acquisition engine: interface
==========================================

.. sectnum::

Overview
========

Brownbul-ACQ searches 384 code-phase hypotheses at half-chip spacing on a live
16.368 Msps complex sample stream. Each sample is mixed to baseband by a
carrier NCO, correlated against a sliding window of the replica code,
integrated coherently over M samples, transformed by an L-point FFT per
hypothesis and squared. The squared magnitudes are accumulated noncoherently
over K segments. A detector then finds the peak, the second peak, the floor
and the threshold crossings, and one report per job leaves on a 64-bit
AXI4-Stream.

The block runs on one clock (``clk_i``, 392.832 MHz), so one sample arrives
every 24 cycles on average. Software loads replica codes into eight code slots
and submits jobs through APB4. The algorithm is the modified parallel
frequency acquisition of *Parallel Frequency Acquisition Algorithm for BeiDou
Software Receiver Based on Coherent Downsampling* (section 3), with the loss
terms of its section 5.

Ports
=====

The ports of ``bba_top`` are listed below. All inputs are sampled and all
outputs are driven on the rising edge of ``clk_i``.

==================== ===== ===== ==========================================
Port                 Dir   Width Description
==================== ===== ===== ==========================================
``clk_i``            in    1     core clock, 392.832 MHz
``rst_ni``           in    1     asynchronous reset, active low
``sample_valid_i``   in    1     a sample is present this cycle
``sample_i_i``       in    4     in-phase sample, two's complement
``sample_q_i``       in    4     quadrature sample, two's complement
``psel_i``           in    1     APB4 select
``penable_i``        in    1     APB4 enable
``pwrite_i``         in    1     APB4 write
``paddr_i``          in    12    APB4 byte address
``pwdata_i``         in    32    APB4 write data
``pstrb_i``          in    4     APB4 write strobes
``pprot_i``          in    3     APB4 protection, ignored
``prdata_o``         out   32    APB4 read data
``pready_o``         out   1     APB4 ready
``pslverr_o``        out   1     APB4 error
``m_axis_tvalid_o``  out   1     result stream valid
``m_axis_tready_i``  in    1     result stream ready
``m_axis_tdata_o``   out   64    result stream data
``m_axis_tlast_o``   out   1     last beat of a report
``irq_o``            out   1     interrupt, active high level
==================== ===== ===== ==========================================

The top has three parameters, each of which leaves out one feature. The
default build has every feature.

======================== ======= =========================================
Parameter                Default Effect when 0
======================== ======= =========================================
``SecondaryEnable``      1       no secondary wipe-off; the job bit is ignored
``DopplerRateEnable``    1       the carrier frequency is not ramped
``NeighborhoodEnable``   1       the report has 5 beats and no neighborhood
======================== ======= =========================================

Reset
-----

``rst_ni`` asserts asynchronously and is released synchronously inside the
block by a two-stage synchronizer, so every flop leaves reset on the same
edge, two rising edges after ``rst_ni`` rises. While the internal reset is
asserted, ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``,
``m_axis_tlast_o`` and ``irq_o`` are low, and samples are neither counted nor stored. The first APB access and the
first sample are accepted in the cycle after the internal reset ends.

A reset clears every register, the job queue, the job records, the result
FIFO, the sample counter and the report sequence number. Jobs in flight are
lost without reports. The contents of the replica RAM are kept, but the code
slot registers are cleared, so software must program every slot again before
it submits a job. A reset that asserts while a replica word is being written
can leave that word and the other word of its pair (words 2 i and 2 i + 1 of
the slot) undefined, and every other word is kept.

Sample stream
=============

A sample is taken on every cycle with ``sample_valid_i`` high. The nominal rate
is one sample every 24 cycles. Samples may come closer together for a while,
because a four-entry input FIFO absorbs jitter, but their long-term rate must
not exceed one per 24 cycles. The engine takes the oldest sample from the FIFO
in the first cycle that is after its arrival and at least 24 cycles after the
previous take.

Every accepted sample increments the 32-bit sample counter, which wraps. A
sample's index is the counter value before that increment, so the first sample
after reset has index 0. Job timestamps compare against this index.

If a sample arrives while the input FIFO holds four samples, it is counted but
lost, even when a sample leaves the FIFO in the same cycle, and
the ``INPUT_OVERFLOW`` status bit is set. A job that is taking samples at that
moment ends with status OVERRUN (section 6.5).

APB4 interface
==============

Transfers
---------

The slave takes APB4 transfers with no wait state for registers. Replica RAM
accesses may take wait states, because they share the macro with the running
job (section 5.5). ``pprot_i`` is ignored.

``pslverr_o`` is raised in the access phase of a transfer that:

- addresses an offset that is not in the register map, or is not a multiple
  of four;
- writes ``JOB_SUBMIT`` while the submit would be refused (section 6.2);
- writes a slot register or the replica RAM of a code slot that a queued or
  running job uses (section 5.5).

A refused write changes nothing. Read data of an error transfer is zero.

Writes to read-only registers are ignored without an error. ``pstrb_i``
selects the bytes written in every read-write register and in the replica RAM
window, and the bytes cleared in ``STATUS``. Write-only command registers
(``JOB_SUBMIT``, ``ABORT``) act on any write, whatever the strobes.

Register map
------------

The register map is listed below. Offsets are byte addresses on ``paddr_i``.
Reserved bits read as zero.

====== ==================== ====== ====================================
Offset Name                 Access Description
====== ==================== ====== ====================================
0x000  ``ID``               RO     block identity and built options
0x004  ``STATUS``           W1C    event bits
0x008  ``IRQ_ENABLE``       RW     interrupt enables
0x00C  ``QUEUE_STATUS``     RO     queue and record occupancy
0x010  ``SAMPLE_COUNT``     RO     sample counter
0x014  ``ABORT``            WO     abort by tag, or abort all
0x020  ``JOB_TAG``          RW     staging: software tag
0x024  ``JOB_MODE``         RW     staging: slot, start mode, wipe-off
0x028  ``JOB_DWELL``        RW     staging: M, L, K
0x02C  ``JOB_WINDOW``       RW     staging: window start
0x030  ``JOB_CARRIER``      RW     staging: carrier frequency word
0x034  ``JOB_RATE``         RW     staging: Doppler-rate word
0x038  ``JOB_CODE_RATE``    RW     staging: code rate word
0x03C  ``JOB_THRESHOLD``    RW     staging: threshold multiplier
0x040  ``JOB_START``        RW     staging: start timestamp
0x044  ``JOB_SUBMIT``       WO     push the staged job
0x100  ``SLOT_LENGTH[s]``   RW     code length, slot s at 0x100 + 16 s
0x104  ``SLOT_SEC_CODE[s]`` RW     secondary code bits
0x108  ``SLOT_SEC_CFG[s]``  RW     secondary length and chip length
0x800  ``REPLICA[s][w]``    RW     replica chips, at 0x800 + 256 s + 4 w
====== ==================== ====== ====================================

Register fields
---------------

The fields of each register are given below. Reset values are zero except
where stated.

=================== ======= ================== =================================
Register            Bits    Field              Description
=================== ======= ================== =================================
``ID``              31:16   ``BLOCK``          0xBBA0
``ID``              15:8    ``VERSION``        0x10, release 1.0 (major in 15:12, minor in 11:8)
``ID``              2       ``NEIGHBORHOOD``   neighborhood report built
``ID``              1       ``DOPPLER_RATE``   Doppler-rate aiding built
``ID``              0       ``SECONDARY``      secondary wipe-off built
``STATUS``          3       ``INPUT_OVERFLOW`` a sample was lost
``STATUS``          2       ``ABORT_MISSED``   an abort found no abortable job
``STATUS``          1       ``JOB_ERROR``      a report with status other than DONE
``STATUS``          0       ``REPORT``         a report entered the result FIFO
``IRQ_ENABLE``      3:0     as ``STATUS``      enable of each status bit
``QUEUE_STATUS``    20:16   ``RECORDS``        job records in use, 0 to 16
``QUEUE_STATUS``    8       ``RUNNING``        a job is taking samples
``QUEUE_STATUS``    3:0     ``QUEUED``         jobs waiting to start, 0 to 8
``SAMPLE_COUNT``    31:0    ``COUNT``          index of the next sample
``ABORT``           31      ``ALL``            abort every queued job and the running job
``ABORT``           15:0    ``TAG``            tag of the job to abort
``JOB_TAG``         15:0    ``TAG``            software tag, copied to the report
``JOB_MODE``        9       ``SEC_WIPE``       secondary wipe-off at the dump
``JOB_MODE``        8       ``IMMEDIATE``      start on the first possible sample
``JOB_MODE``        2:0     ``SLOT``           code slot
``JOB_DWELL``       24      ``L32``            1: L = 32, 0: L = 16
``JOB_DWELL``       22:16   ``K``              segments, 1 to 64
``JOB_DWELL``       8:0     ``M``              samples per dump, 32 to 511
``JOB_WINDOW``      27:23   ``SEC_INDEX``      secondary chip index
``JOB_WINDOW``      22:12   ``SEC_POS``        primary chip within the secondary chip
``JOB_WINDOW``      11      ``HALF``           half-chip
``JOB_WINDOW``      10:0    ``CHIP``           chip index
``JOB_CARRIER``     31:0    ``FREQ``           signed, cycles per sample times 2^32
``JOB_RATE``        23:0    ``RATE``           signed, see section 8.1
``JOB_CODE_RATE``   31:0    ``RATE``           half-chips per sample times 2^32
``JOB_THRESHOLD``   23:0    ``MULT``           unsigned, 8 integer and 16 fraction bits
``JOB_START``       31:0    ``TIME``           sample index of the first sample
``SLOT_LENGTH``     10:0    ``LENGTH``         code length in chips, 127 to 2,046
``SLOT_SEC_CODE``   31:0    ``CODE``           secondary chip i in bit i
``SLOT_SEC_CFG``    26:16   ``CHIP_LENGTH``    S, primary chips per secondary chip, 1 to 2,046
``SLOT_SEC_CFG``    5:0     ``LENGTH``         secondary code length, 1 to 32
``REPLICA[s][w]``   31:0    ``CHIPS``          chip 32 w + i of slot s in bit i
=================== ======= ================== =================================

A value of 1 for a replica chip means -1 in the correlation and 0 means +1.
The same holds for secondary chips. The replica window of a slot has 64 words,
enough for 2,048 chips. Chips beyond the slot's code length are never read.

Interrupt
---------

``irq_o`` is high while any ``STATUS`` bit and its ``IRQ_ENABLE`` bit are both
set. A status bit is set by its event and cleared by writing 1 to it. When an
event and a clearing write meet in one cycle, the bit stays set.

Code slots
==========

Code and secondary sequence
---------------------------

Each of the eight code slots holds a primary code of 127 to 2,046 chips in the
replica RAM, a secondary code of 1 to 32 chips and the secondary chip length S
in primary chips. A secondary chip lasts S primary chips, independently of the
primary code period. A GPS L1 C/A code at 2.046 Mcps has S equal to its code
length, while a 511-chip test code with S = 2,046 changes its secondary chip
every fourth code period.

Code position
-------------

A position on the replica is a tuple (c, h, p, s): chip index c (0 to length
minus 1), half-chip h (0 or 1), position p within the current secondary chip
(0 to S - 1) and secondary index s (0 to secondary length - 1). One step
forward moves to the next half-chip. From h = 0 it sets h = 1. From h = 1 it
sets h = 0 and advances c by one, wrapping to 0 after the last chip, and
advances p by one. When p wraps from S - 1 to 0, s advances by one and wraps to
0 after the last secondary chip. One step back is the exact inverse.

The replica value at a position is chip c of the primary code, and its
secondary value is secondary chip s.

Window and hypotheses
---------------------

A job's window start is the position of hypothesis 0 on the job's first
sample. Hypothesis n (0 to 383) is n steps back from hypothesis 0, that is n
half-chips earlier in the code. Hypothesis 0 is therefore the latest code
phase of the window, and the window covers 191.5 chips before it.

For codes shorter than 192 chips the window holds the code more than once, so
hypotheses n and n + 2 x length see the same replica, and the second peak of a
strong signal is an alias of the peak.

Code NCO
--------

The code NCO is a 32-bit accumulator that starts at zero on the job's first
sample. After each sample of the job, the code rate word is added to it. When
the addition carries out of bit 31, the whole window moves one step forward
before the next sample. The window therefore moves at most one half-chip per
sample. The code rate of a 2.046 Mcps code at 16.368 Msps is 2^30.

Slot writes while in use
------------------------

A code slot is in use while a queued job or a job that is still taking
samples names it. A write to ``SLOT_LENGTH``, ``SLOT_SEC_CODE``,
``SLOT_SEC_CFG`` or the replica window of a slot in use is refused with
``pslverr_o``. Reads are always allowed. A replica access waits while the code
window fetches from the replica RAM, and is served within 64 cycles.

Jobs
====

Job fields
----------

A job is written into the staging registers and pushed by a write to
``JOB_SUBMIT``. The staging registers keep their values, so consecutive jobs
need only the fields that change.

========================= =============================================
Field                     Legal values
========================= =============================================
M                         32 to 511
L                         16 or 32
K                         1 to 64
M x L                     at most 16,368 (always met, as 511 x 32 = 16,352)
slot                      0 to 7, with a programmed code length
window chip               below the slot's code length
window secondary position below the slot's S
window secondary index    below the slot's secondary length
========================= =============================================

A slot counts as programmed when its code length is 127 to 2,046, its S is 1
to 2,046 and its secondary length is 1 to 32.

Submit
------

A submit is refused with ``pslverr_o`` when a field is out of range, when the
queue already holds eight jobs or when all sixteen job records are in use. A
refused submit queues nothing.

A job record is taken at submit and freed when the job's report has entered
the result FIFO. The records keep the order of submission, and reports leave
in that order whatever status the jobs end with.

Start rule
----------

The start rule is applied to the job at the head of the queue on each sample
that leaves the input FIFO, at most one job decision per sample. The head job
can start on a sample when its window has been preloaded (at most 256 cycles
after it reached the head) and the previous job has taken its last sample
before this one. A job reaches the head when the job ahead of it starts, ends
LATE or is aborted, so a timed job that reaches the head less than 256 cycles
before its sample can end LATE.

- An immediate job starts on the first sample on which it can start.
- A timed job starts on the sample whose index equals its timestamp. If that
  sample arrives while the job cannot start, or if the signed 32-bit
  difference of sample index minus timestamp is positive when the job is
  considered, the job does not run and gets a LATE report.

Timestamps may be at most 2^31 - 8 samples ahead of the sample counter,
because a sample still waiting in the input FIFO is up to four numbers behind
it unless a later sample was lost.
Consecutive jobs run back to back: when the next job is immediate and
preloaded, or timed for the sample after the previous job's last one, it takes
that sample, and no sample is lost between dwells.

A job takes M x L x K consecutive samples. Its samples form K segments of L
dumps of M samples each.

Abort
-----

A write to ``ABORT`` with ``ALL`` = 0 ends the oldest job whose tag equals
``TAG`` among those that are queued or still taking samples. A job takes
samples until its last sample leaves the input FIFO, and a job whose last
sample has left reports normally. The write acts on samples that leave the
FIFO from the third cycle after its access phase on. When no such job exists,
``ABORT_MISSED`` is set.
A write with ``ALL`` = 1 ends the running job and every queued job. Each ended
job gets an ABORTED report in its turn.

An aborted job at the head of the queue leaves the head at once, but it is
ended about 10 cycles later, so that a start decided on the old head in the
meantime still wins. Its slot stays in use until then. If the start wins, the
job is stopped as a job taking samples. An abort-all sets ``ABORT_MISSED``
only when it ends no job.

An aborted job that was taking samples ends before the next sample that
leaves the input FIFO, and that sample can start the next job. Its partial
results are dropped, and the next job starts clean.

Overrun
-------

A job that is taking samples ends with status OVERRUN when a sample is lost
to a full input FIFO, or when one of its segments finds both corner-turn
buffers taken. A job that starts on a sample that was already in the input
FIFO when a later sample was lost also ends OVERRUN, because its samples
would span the gap. The second case arises when the result stream is held, so the
detector's report register stays full and the map is not released. It is
cleaned up as an abort, so the engine recovers as soon as the stream drains.

Reports
=======

Order and framing
-----------------

Every job yields exactly one report, with status DONE, ABORTED, LATE or
OVERRUN, and reports leave in submission order. A report is written into the
result FIFO only when it fits whole, and it leaves as consecutive beats with
``m_axis_tlast_o`` on the last. ``m_axis_tlast_o`` is low whenever
``m_axis_tvalid_o`` is low. The result FIFO holds 32 beats.

The first beat carries a start code, the beat count and a sequence number, so
a consumer that was not reset with the block can drop a fragment cut by a
reset. The sequence number counts reports from 0 after reset and wraps at 256.

Report format
-------------

A report has 10 beats in the default build and 5 without the neighborhood.
Every report of a build has the same length. Reports with a status other than
DONE carry zeros in every result field. The beats are listed below.

==== ======= ===================== ======================================
Beat Bits    Field                 Description
==== ======= ===================== ======================================
0    63:48   ``START_CODE``        0xBBAC
0    47:40   ``BEATS``             10, or 5 without the neighborhood
0    39:32   ``SEQUENCE``          report sequence number
0    31:16   ``TAG``               job tag
0    15:14   ``STATUS``            0 DONE, 1 ABORTED, 2 LATE, 3 OVERRUN
0    13      ``DETECT``            the peak crossed the threshold
1    31:0    ``START``             index of the first sample, see below
1    35:32   ``DWELL_SCALE``       smallest block exponent of the dwell
1    49:36   ``CROSSINGS``         cells over the threshold
2    23:0    ``PEAK_VALUE``        peak cell value
2    28:24   ``PEAK_BIN``          peak Doppler bin
2    40:32   ``PEAK_HYP``          peak hypothesis
3    23:0    ``SECOND_VALUE``      second peak cell value
3    28:24   ``SECOND_BIN``        second peak Doppler bin
3    40:32   ``SECOND_HYP``        second peak hypothesis
4    37:0    ``SUM``               sum of every cell
4    63:40   ``FLOOR``             cell mean, rounded down
5-9  23:0    ``NEIGHBOR[2 j]``     neighborhood cell 2 j in beat 5 + j
5-8  55:32   ``NEIGHBOR[2 j + 1]`` neighborhood cell 2 j + 1 in beat 5 + j
==== ======= ===================== ======================================

All other bits are zero. ``START`` is the index of the job's first sample for
a job that started, and the programmed timestamp for a job that never started
(0 for an immediate job).

Doppler bin b (0 to L - 1) is the FFT bin b, so a residual carrier of f Hz
after the mix appears at bin round(f M L / 16.368e6) modulo L.

The neighborhood holds nine cells. ``NEIGHBOR[3 i + j]`` is the cell of
hypothesis peak + i - 1 at bin peak + j - 1 modulo L, for i and j from 0 to 2,
so ``NEIGHBOR[4]`` is the peak. A hypothesis outside 0 to 383 gives zeros.

Processing, bit for bit
=======================

This section defines every cell value and every report field. The fixed-point
model of the testbench is written from it. Integer division ``//`` rounds
toward minus infinity, ``>>`` is an arithmetic shift, and ``sat(x, a, b)``
clamps x to the range a to b.

Ingress and mix
---------------

The carrier NCO of a job starts with phase 0 and frequency F0 = ``FREQ`` x
2^24 (a signed 56-bit word with 24 fraction bits). For job sample j the phase
is theta_j, with theta_0 = 0 and, modulo 2^32:

- theta_(j+1) = theta_j + (F_j >> 24)
- F_(j+1) = F_j + ``RATE`` (signed, sign-extended), or F_j without
  Doppler-rate aiding.

One ``RATE`` unit is 2^-24 of a frequency unit per sample, about 0.0037 Hz/s,
and the 24-bit field covers about +/-31,000 Hz/s.

The sine table holds 64 entries T[k] = floor(40 sin(2 pi (k + 0.5) / 256) +
0.5) for k = 0 to 63. With the phase quadrant q = theta[31:30] and index
k = theta[29:24], the sine and cosine are:

== ============ ============
q  sin          cos
== ============ ============
0  T[k]         T[63 - k]
1  T[63 - k]    -T[k]
2  -T[k]        -T[63 - k]
3  -T[63 - k]   T[k]
== ============ ============

The input sample x = xi + j xq is mixed down with exp(-j theta):

- yi = sat(rnd_j((xi cos + xq sin) / 16), -32, 31)
- yq = sat(rnd_j((xq cos - xi sin) / 16), -32, 31)

where rnd_j rounds to the nearest integer, and a tie up on even job samples j
and down on odd ones. A carrier word of zero holds the phase where 40 x / 16
ties for every odd x, and a fixed tie direction there would cost up to 0.4 dB
on a weak peak.

Correlation and dump
--------------------

For each hypothesis n, sample j of the job uses the replica r = +1 (chip 0) or
-1 (chip 1) at hypothesis n of the window for that sample (section 5.3 and
5.4). Over the M samples of a dump, the accumulator sums y x r for each
component. After the M-th sample the sum a of each component is rounded:

- sh = 0 for M up to 64, 1 up to 128, 2 up to 256 and 3 up to 511
- d = sat((a + 2^(sh-1)) >> sh, -2047, 2047), or sat(a, -2047, 2047) for sh = 0
- if the job's ``SEC_WIPE`` is set, and the secondary chip of hypothesis n on
  the dump's last sample is 1, d becomes -d.

Dump i (0 to L - 1) of a segment holds the dumps of samples i M to (i + 1) M - 1
of that segment.

Block exponent
--------------

For each hypothesis of a segment, the block exponent e is 11 minus the bit
length of the largest \|d\| over both components of its L dumps, where the bit
length of 0 is 0. The dumps are scaled to x_i = d_i x 2^(e + 5), an 18-bit
signed value for each component.

FFT
---

The L-point FFT works on x_0 to x_(L-1) with these operations on complex
18-bit values:

- ``bsum(a, b)`` = (a + b + 1) >> 1 and ``bdif(a, b)`` = (a - b + 1) >> 1,
  for each component
- ``mj(a)`` = (a.im, -a.re), with the negation saturated to 131,071
- ``tw(a, e, N)`` = the product of a and W = exp(-2 pi j e / N), with
  W.re = floor(65536 cos(2 pi e / N) + 0.5) and W.im = floor(-65536
  sin(2 pi e / N) + 0.5), and each component of the product
  sat((p + 2^15) >> 16, -131072, 131071), where p.re = a.re W.re - a.im W.im
  and p.im = a.re W.im + a.im W.re.

For L = 32, a leading radix-2 stage runs first, for j = 0 to 15:

- a = x_j, b = x_(j+16), x_j = bsum(a, b), x_(j+16) = tw(bdif(a, b), j, 32)

and the two blocks x_0 to x_15 and x_16 to x_31 are then each transformed as a
16-point block. For L = 16 the single block is x_0 to x_15. A 16-point block
runs two radix-2^2 stage pairs. The first pair, on the whole block:

- stage A, for j = 0 to 7: a = x_j, b = x_(j+8), x_j = bsum(a, b),
  x_(j+8) = bdif(a, b), and for j = 4 to 7 x_(j+8) = mj(x_(j+8))
- stage B, for each half o = 0, 8 and j = 0 to 3: a = x_(o+j),
  b = x_(o+j+4), x_(o+j) = bsum(a, b), x_(o+j+4) = bdif(a, b)
- twiddle, for each position t = 8 u + 4 v + w (u, v in 0 to 1, w in 0 to
  3): x_t = tw(x_t, w (u + 2 v), 16), where a factor of 1 (exponent 0) leaves
  the value unchanged

The second pair, on each quarter o = 0, 4, 8, 12:

- stage C, for j = 0 to 1: a = x_(o+j), b = x_(o+j+2), x_(o+j) = bsum(a, b),
  x_(o+j+2) = bdif(a, b), and for j = 1 x_(o+3) = mj(x_(o+3))
- stage D, for each pair o' = o, o + 2: a = x_(o'), b = x_(o'+1),
  x_(o') = bsum(a, b), x_(o'+1) = bdif(a, b)

After the transform, position t holds bin bitrev(t) over log2 L bits, scaled
by 1/L. The FFT leaves a frame in position order 0 to L - 1.

Power
-----

Each output component is rounded to 16 bits, v = sat((x + 2) >> 2, -32768,
32767), and the power of the cell is P = v.re^2 + v.im^2. Its contribution is
c = min(P >> 13, 2^18 - 1), in the scale of the frame's block exponent e.

Noncoherent accumulation
------------------------

Each hypothesis row of the map holds L cells of 24 bits and a row exponent.
The first segment of a job writes each cell with its contribution and the row
exponent with the frame's e. A later segment with frame exponent e and row
exponent r sets r' = min(r, e) and updates each cell:

- v' = (v >> 2 (r - r')) + (c >> 2 (e - r'))

The dwell scale D is the smallest block exponent of every frame of the job.
During the final segment each updated cell is aligned to the dwell scale,
f = v' >> 2 (r' - D), and these final values feed the detector. For K = 1 the
first segment is the final one.

Detector
--------

The scan order is hypothesis 0 to 383, and within a hypothesis FFT position
0 to L - 1. Cell (n, t) has bin bitrev(t).

- ``PEAK`` is the largest final value, the first in scan order among equals.
- ``SUM`` is the sum of every final value, and ``FLOOR`` = SUM // (384 L).
- A cell crosses the threshold when f x 384 L x 2^16 > ``MULT`` x SUM.
  ``CROSSINGS`` counts those cells, and ``DETECT`` tells whether the peak
  crosses.
- ``SECOND`` is the largest final value outside the peak's neighborhood, the
  first in scan order among equals. The neighborhood is the 3 x 3 cells of
  hypotheses peak - 1 to peak + 1 and bins peak - 1 to peak + 1, where bins
  wrap modulo L and hypotheses do not.
- ``DWELL_SCALE`` is D.

On noise, each cell of a one-segment dwell is close to exponentially
distributed, so a multiplier of -ln(Pfa) gives a false-alarm rate near Pfa.
For K segments, the multiplier is the upper Pfa point of the chi-square
distribution with 2 K degrees of freedom, divided by 2 K.

Check points
============

Two internal streams of ``bba_top`` are named for the testbench, which checks
every cell against the fixed-point model there.

=============== ===================== ==========================================
Signal          Type                  Meaning
=============== ===================== ==========================================
``power_check`` ``power_cell_t``      each contribution c, with its frame tag
``final_check`` ``final_cell_t``      each final value f of the final segment
=============== ===================== ==========================================

Both are packed structs of ``bba_pkg``, with fields in declaration order from
the most significant bit. In ``power_check``, ``tag.point`` is the FFT
position t, ``tag.hyp`` the hypothesis, ``tag.exponent`` the frame's block
exponent and ``tag.record`` the job record.
