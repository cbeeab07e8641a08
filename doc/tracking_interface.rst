=============================================
Brownbul-ACQ tracking channel bank: interface
=============================================

.. sectnum::

Overview
========

The tracking channel bank tracks up to 24 GNSS signals on a live 16.368 Msps
complex sample stream. Each channel has its own carrier NCO, code NCO and
early, prompt and late complex correlators, and its FLL-assisted PLL and DLL
are closed in hardware once per integration. Software can aid every channel
with carrier and code estimates from its navigation filter, or open either
loop and use the discriminators as measurements (vector tracking). Every
integration yields one record on a 64-bit AXI4-Stream.

The block (``bba_trk_top``) is used alone. It has its own registers, sample
counter, code store and result stream, and it needs nothing from the
acquisition engine. Software hands a channel over from an acquisition report
by writing its initial code phase and carrier frequency.

The block runs on one clock (``clk_i``, 392.832 MHz), so one sample arrives
every 24 cycles on average. The 24 cycles after a sample is taken from the
input FIFO form its sweep, and in cycle c of a sweep channel c processes the
sample.

Ports
=====

The ports of ``bba_trk_top`` are listed below. All inputs are sampled and all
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
``paddr_i``          in    14    APB4 byte address
``pwdata_i``         in    32    APB4 write data
``pstrb_i``          in    4     APB4 write strobes
``pprot_i``          in    3     APB4 protection, ignored
``prdata_o``         out   32    APB4 read data
``pready_o``         out   1     APB4 ready
``pslverr_o``        out   1     APB4 error
``m_axis_tvalid_o``  out   1     record stream valid
``m_axis_tready_i``  in    1     record stream ready
``m_axis_tdata_o``   out   64    record stream data
``m_axis_tlast_o``   out   1     last beat of a record
``irq_o``            out   1     interrupt, active high level
==================== ===== ===== ==========================================

The top has one parameter. ``ChannelCount`` (1 to 24, default 24) sets the
number of channels. Channels at and above ``ChannelCount`` do not exist, and
their register blocks are not mapped. The sweep keeps its 24 cycles in every
build.

Reset
-----

``rst_ni`` asserts asynchronously and is released synchronously inside the
block by a two-stage synchronizer, so every flop leaves reset on the same
edge, two rising edges after ``rst_ni`` rises. While the internal reset is
asserted, ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``,
``m_axis_tlast_o`` and ``irq_o`` are low, and samples are neither counted nor
stored. The first APB access and the first sample are accepted in the cycle
after the internal reset ends.

A reset clears every register, the input FIFO, the sample counter, every
channel, the dump queue, the loop state, the record FIFO and the loop
profiles. Records in flight are lost. The contents of the code store are
kept, but the slot registers are cleared, so software must program every slot
again before it starts a channel. A reset that asserts while a code store word
is being written can leave the eight words of its row (words 8 i to 8 i + 7 of
the slot) undefined, and every other word is kept.

Sample stream
=============

A sample is taken on every cycle with ``sample_valid_i`` high. The nominal
rate is one sample every 24 cycles. A four-entry input FIFO absorbs jitter,
but the long-term rate must not exceed one sample per 24 cycles.

Every sample taken at the port increments the 32-bit sample counter, which
wraps. A sample's number is the counter value before that increment, so the
first sample after reset is number 0. Every timestamp compares against these
numbers with the signed 32-bit difference, so a comparison holds across the
counter wrap.

If a sample arrives while the input FIFO holds four samples, it is counted but
lost, even when a sample leaves the FIFO in the same cycle, and the
``SAMPLE_LOST`` status bit is set. No channel processes a lost sample, so the
NCOs of every running channel fall one sample behind. The next sample
taken after a lost one carries a gap mark, and every running channel
that processes it sets the ``SAMPLE_LOST`` flag of its current integration.
Software restarts the channels it needs.

A sweep starts every 24 cycles on a free-running cycle count, whether the FIFO
holds a sample or not, and takes the FIFO's oldest sample if there is one. The
first sweep starts in the first cycle after the internal reset ends, which is
the first cycle in which ``pready_o`` can be high. A sample taken in cycle t
can leave the FIFO at a sweep that starts in cycle t + 1 or later, and a
sample arriving in cycle t is lost when the FIFO holds four samples at the
start of cycle t. A sample therefore waits at most 24 cycles in an empty
FIFO. The sweep that starts in cycle S takes its sample at the end of cycle
S - 1, but that sample still counts as held at the start of cycle S.

APB4 interface
==============

Transfers
---------

The slave takes APB4 transfers with no wait state, except for the code store
window. An access to the code store waits with ``pready_o`` low for cycles in
which no channel fetches a chip (section 5.2), and completes within 128
cycles. ``pprot_i`` is ignored.

``pslverr_o`` is raised in the access phase of a transfer that:

- addresses an offset that is not in the register map or is not a multiple
  of four, or the block of a channel at or above ``ChannelCount``;
- writes a start field (``CH_SETUP`` to ``CH_START_TIME``) of a channel that
  is not IDLE;
- writes ``SLOT_CFG``, ``SLOT_SEC_CODE`` or the code store window of a slot
  that a channel which is not IDLE uses;
- writes ``IF_WORD`` while any channel is not IDLE;
- writes ``CH_LOOP`` with an ``N`` outside 1 to 20, after the strobes apply;
- writes ``CH_COMMAND`` with other than exactly one of ``START``, ``STOP`` and
  ``AID`` set;
- commands a start that is refused (section 6.2), a stop of a channel that
  is IDLE or STOPPING, or an aiding commit that is refused (section 6.6).

A refused write changes nothing. The read data of an error transfer is zero.
Reads are never refused, except at unmapped offsets.

Writes to read-only registers are ignored without an error. ``pstrb_i``
selects the bytes written in every read-write register and in the code store
window, and the bytes cleared in a W1C register. Write-only command
registers act on any write, whatever the strobes.

The lead of a timestamp T is the difference T - C modulo 2^32, where C is
``SAMPLE_COUNT`` in the cycle of the access phase, that is, the number of the
next sample to arrive. A legal lead lies between 8 and 2^31 - 128. The upper
limit keeps the signed difference of T from every sample still in the input
FIFO or the sweep negative, so a timestamp far ahead can never match a sample
that arrived before it was written. Such a sample is at most 120 numbers
behind C, because it waits at most 96 cycles in a full FIFO and 24 in the
sweep, and C rises by at most one per cycle while samples are lost.

Register map
------------

The register map is listed below. Offsets are byte addresses on ``paddr_i``.
Reserved bits read as zero.

========== ======================= ====== ======================================
Offset     Register                Access Description
========== ======================= ====== ======================================
0x0000     ``ID``                  RO     block identity and channel count
0x0004     ``STATUS``              W1C    event bits
0x0008     ``IRQ_ENABLE``          RW     interrupt enables
0x000C     ``SAMPLE_COUNT``        RO     number of the next sample
0x0010     ``IF_WORD``             RW     intermediate frequency word
0x0014     ``RECORD_STATUS``       RO     beats in the record FIFO
0x0018     ``WATERMARK``           RW     record FIFO watermark
0x001C     ``CHANGE``              W1C    channels with a stage or lost change
0x0020     ``ACTIVE``              RO     channels that are not IDLE
0x0030     ``AID_CARRIER``         RW     aiding staging: carrier base word
0x0034     ``AID_RATE``            RW     aiding staging: carrier rate word
0x0038     ``AID_CODE``            RW     aiding staging: code offset word
0x003C     ``AID_TIME``            RW     aiding staging: timestamp
0x0040     ``PROFILE_STAGE[i]``    RW     profile staging, coefficient i at
                                          0x0040 + 4 i, i = 0 to 6
0x005C     ``PROFILE_COMMIT``      WO     copy the staging into one profile
0x0080     ``PROFILE[p][i]``       RO     profile p, coefficient i, at
                                          0x0080 + 32 p + 4 i
0x0100     ``SLOT_CFG[s]``         RW     code and secondary length of slot s,
                                          at 0x0100 + 8 s
0x0104     ``SLOT_SEC_CODE[s]``    RW     secondary code of slot s
0x0800     ``CH_COMMAND[c]``       WO     channel c, at 0x0800 + 64 c: start,
                                          stop or aiding commit
0x0804     ``CH_STATUS[c]``        RO     state, stage, locks, generation
0x0808     ``CH_SETUP[c]``         RW     start field: tag, slot, pilot
0x080C     ``CH_CODE_START[c]``    RW     start field: chip and secondary index
0x0810     ``CH_CODE_FRAC[c]``     RW     start field: chip fraction
0x0814     ``CH_CODE_WORD[c]``     RW     start field: code base word
0x0818     ``CH_RATIO[c]``         RW     start field: code-to-carrier ratio
0x081C     ``CH_SPACING[c]``       RW     start field: half spacing
0x0820     ``CH_EPOCH[c]``         RW     start field: initial epoch counter
0x0824     ``CH_CARRIER[c]``       RW     start field: carrier base word
0x0828     ``CH_RATE[c]``          RW     start field: carrier rate word
0x082C     ``CH_START_TIME[c]``    RW     start field: start timestamp
0x0830     ``CH_LOOP[c]``          RW     run-time: N, profiles, stage, modes
0x0834     ``CH_LOCK[c]``          RW     run-time: lock fraction and counts
0x0838     ``CH_FREQ_LEVEL[c]``    RW     run-time: frequency lock level
0x083C     ``CH_SIGNAL_LEVEL[c]``  RW     run-time: signal presence level
0x2000     ``CODE[s][w]``          RW     chips of slot s, at
                                          0x2000 + 256 s + 4 w, w = 0 to 63
========== ======================= ====== ======================================

Register fields
---------------

The fields of each register are given below. Reset values are zero except
where stated.

======================= ======= =================== ======================================
Register                Bits    Field               Description
======================= ======= =================== ======================================
``ID``                  31:16   ``BLOCK``           0xBBA1
``ID``                  15:8    ``VERSION``         0x10, release 1.0 (major in 15:12, minor in 11:8)
``ID``                  4:0     ``CHANNELS``        ``ChannelCount``
``STATUS``              4       ``INTERNAL_ERROR``  a loop update missed its sample
``STATUS``              3       ``SAMPLE_LOST``     a sample was lost at the input
``STATUS``              2       ``RECORD_DROPPED``  a record did not fit and was dropped
``STATUS``              1       ``CHANNEL_CHANGE``  a bit of ``CHANGE`` was set
``STATUS``              0       ``WATERMARK``       the record FIFO held more beats than
                                                    ``WATERMARK``
``IRQ_ENABLE``          4:0     as ``STATUS``       enable of each status bit
``SAMPLE_COUNT``        31:0    ``COUNT``           number of the next sample
``IF_WORD``             31:0    ``WORD``            signed, cycles per sample times 2^32
``RECORD_STATUS``       8:0     ``BEATS``           beats in the record FIFO, 0 to 256
``WATERMARK``           8:0     ``BEATS``           watermark in beats
``CHANGE``              23:0    ``CHANNEL``         bit c: channel c changed stage or lost flag
``ACTIVE``              23:0    ``CHANNEL``         bit c: channel c is not IDLE
``AID_CARRIER``         31:0    ``WORD``            signed carrier base word
``AID_RATE``            23:0    ``RATE``            signed carrier rate word
``AID_CODE``            31:0    ``OFFSET``          signed code offset word
``AID_TIME``            31:0    ``TIME``            sample number of the commit
``PROFILE_STAGE[i]``    21:16   ``SHIFT``           coefficient shift, 0 to 63 (reset 63)
``PROFILE_STAGE[i]``    15:0    ``MANTISSA``        coefficient mantissa, unsigned
``PROFILE_COMMIT``      1:0     ``PROFILE``         profile that takes the staging
``PROFILE[p][i]``       21:0    as staging          coefficient i of profile p (shift reset 63)
``SLOT_CFG[s]``         21:16   ``SEC_LENGTH``      secondary code length, 1 to 32
``SLOT_CFG[s]``         10:0    ``LENGTH``          code length in chips, 127 to 2,046
``SLOT_SEC_CODE[s]``    31:0    ``CODE``            secondary chip i in bit i
``CH_COMMAND[c]``       3       ``AID``             commit the aiding staging
``CH_COMMAND[c]``       2       ``STOP``            stop the channel
``CH_COMMAND[c]``       1       ``TIMED``           with ``START``: start at ``CH_START_TIME``
``CH_COMMAND[c]``       0       ``START``           start the channel
``CH_STATUS[c]``        15:8    ``GENERATION``      starts since reset, wrapping at 256
``CH_STATUS[c]``        5       ``SIGNAL_LOST``     lost flag of the last update
``CH_STATUS[c]``        4       ``FREQ_LOCK``       frequency lock of the last update
``CH_STATUS[c]``        3       ``PHASE_LOCK``      phase lock of the last update
``CH_STATUS[c]``        2       ``STAGE``           0 pull-in, 1 lock, after the last update
``CH_STATUS[c]``        1:0     ``STATE``           0 IDLE, 1 PENDING, 2 RUNNING, 3 STOPPING
``CH_SETUP[c]``         24      ``PILOT``           1: pilot, four-quadrant discriminators
``CH_SETUP[c]``         20:16   ``SLOT``            code slot, 0 to 31
``CH_SETUP[c]``         15:0    ``TAG``             software tag, copied to the records
``CH_CODE_START[c]``    20:16   ``SEC_INDEX``       initial secondary index
``CH_CODE_START[c]``    10:0    ``CHIP``            initial chip index
``CH_CODE_FRAC[c]``     31:0    ``FRAC``            initial chip fraction times 2^32
``CH_CODE_WORD[c]``     31:0    ``WORD``            chips per sample times 2^32, unsigned
``CH_RATIO[c]``         23:0    ``RATIO``           code-to-carrier ratio times 2^24, unsigned
``CH_SPACING[c]``       31:0    ``HALF``            half spacing, chips times 2^32, at most 2^31
``CH_EPOCH[c]``         31:0    ``EPOCH``           initial epoch counter
``CH_CARRIER[c]``       31:0    ``WORD``            signed, cycles per sample times 2^32
``CH_RATE[c]``          23:0    ``RATE``            signed carrier rate word
``CH_START_TIME[c]``    31:0    ``TIME``            start timestamp
``CH_LOOP[c]``          27:24   ``FILTER_SHIFT``    lock filter shift k, 0 to 15
``CH_LOOP[c]``          19      ``CODE_OPEN``       1: code loop open
``CH_LOOP[c]``          18      ``CARRIER_OPEN``    1: carrier loop open
``CH_LOOP[c]``          17      ``FORCE_STAGE``     stage used while ``AUTO`` is 0
``CH_LOOP[c]``          16      ``AUTO``            1: automatic stage changes (reset 1)
``CH_LOOP[c]``          13:12   ``LOCK_PROFILE``    profile of the lock stage
``CH_LOOP[c]``          9:8     ``PULL_PROFILE``    profile of the pull-in stage
``CH_LOOP[c]``          4:0     ``N``               code periods per integration, 1 to 20
                                                    (reset 1)
``CH_LOCK[c]``          23:16   ``DEMOTE``          F, updates to demote and to flag loss
``CH_LOCK[c]``          15:8    ``PROMOTE``         P, updates with frequency lock to promote
``CH_LOCK[c]``          7:0     ``PHASE_FRACTION``  phase lock threshold times 2^8
``CH_FREQ_LEVEL[c]``    15:0    ``LEVEL``           frequency lock level
``CH_SIGNAL_LEVEL[c]``  31:0    ``LEVEL``           signal presence level
``CODE[s][w]``          31:0    ``CHIPS``           chip 32 w + i of slot s in bit i
======================= ======= =================== ======================================

A chip value of 1 means -1 in the correlation and 0 means +1. The same holds
for secondary chips. The code store window of a slot has 64 words, enough for
2,048 chips. Chips at and beyond the slot's code length are never read.

Interrupt
---------

``irq_o`` is high while any ``STATUS`` bit and its ``IRQ_ENABLE`` bit are both
set. A status bit, and a bit of ``CHANGE``, is set by its event and cleared by
writing 1 to it. When an event and a clearing write meet in one cycle, the bit
stays set. ``WATERMARK`` is set in every cycle in which the record FIFO holds
more beats than the ``WATERMARK`` register. ``CHANNEL_CHANGE`` is set whenever
a bit of ``CHANGE`` is set.

Code store
==========

Slots
-----

The code store holds 32 slots of up to 2,048 chips. Slot s holds a primary
code of 127 to 2,046 chips and a secondary code of 1 to 32 chips, one
secondary chip per code period. A slot counts as programmed when its
``LENGTH`` is 127 to 2,046 and its ``SEC_LENGTH`` is 1 to 32. A slot without a
secondary code has ``SEC_LENGTH`` 1 and a secondary chip of 0.

A slot is in use while a channel that is not IDLE names it. Writes to the
slot's registers and code store window are then refused. Reads are always
allowed.

Chip fetches
------------

Every channel keeps four chips of its replica, those of chips c - 1, c, c + 1
and c + 2 around its prompt chip index c. When c advances, the channel fetches
the new chip c + 2 from the code store in its own cycle of the sweep, and it
loads all four in four consecutive sweeps after a start. The code store port
therefore sees at most one fetch per cycle. An APB access to the code store
waits for a cycle without a fetch, and a write, which reads and writes the
store, waits for two. Since a running channel fetches at most once in four
sweeps, the wait is bounded.

Channels
========

States
------

A channel is IDLE, PENDING, RUNNING or STOPPING, as ``CH_STATUS.STATE``
shows.

========== ==================================================================
State      Meaning
========== ==================================================================
IDLE       no run; start fields may be written
PENDING    started, loading its chips, waiting for its start sample
RUNNING    processing every sample
STOPPING   stopped; its last records are on their way, the STOPPED record
           last
========== ==================================================================

A start moves an IDLE channel to PENDING. The channel becomes RUNNING on its
start sample. A stop moves a PENDING or RUNNING channel to STOPPING, and the
channel returns to IDLE once its STOPPED record has been written into the
record FIFO or counted as dropped.

Start
-----

A write of ``CH_COMMAND`` with ``START`` starts the channel. Its start
timestamp T is ``CH_START_TIME`` when ``TIMED`` is set, and C + 8 otherwise,
where C is the sample count of the access phase. The start is refused when:

- the channel is not IDLE;
- its slot is not programmed;
- ``CHIP`` is not below the slot's ``LENGTH``, or ``SEC_INDEX`` is not below
  its ``SEC_LENGTH``;
- ``HALF`` exceeds 2^31;
- with ``TIMED``, the lead of T is below 8 or above 2^31 - 128.

A start increments the channel's generation, latches the run-time fields
and loads the chips. The channel runs from the first sample it
sees whose number n satisfies n - T >= 0, which is sample T unless that sample
was lost. The minimum lead of 8 samples covers the four fetch sweeps of the
chip load behind a full input FIFO. The start sample is the channel's sample
0 in section 7.

Stop
----

A write of ``CH_COMMAND`` with ``STOP`` stops a PENDING or RUNNING channel.
With C the sample count of the access phase, the channel still processes
every sample numbered below C, but none at or after C. Samples below C that
are still in the input FIFO are therefore processed. The channel writes its
STOPPED entry in its cycle of the first sweep in which that cycle comes after
the access phase and which either carries a sample whose number n satisfies
n - C >= 0, or carries no sample and starts with a sample count S that
satisfies S - C >= 0, where S is ``SAMPLE_COUNT`` in the first cycle of the
sweep. An empty sweep with S below C can
be followed by samples below C, which the channel must still process. Every
dump before that entry still yields its record. The partial integration is dropped. A
stop clears a pending aiding commit. The STOPPED record carries C as
``STOP_SAMPLE``.

Start fields
------------

The start fields are ``CH_SETUP`` to ``CH_START_TIME``. They may be written
only while the channel is IDLE and are read by the channel while it runs.

Run-time fields
---------------

The run-time fields are ``CH_LOOP``, ``CH_LOCK``, ``CH_FREQ_LEVEL`` and
``CH_SIGNAL_LEVEL``. They may be written at any time. The channel latches all
four at its start and at every dump, and the latched values govern the
integration that starts there and travel with that integration's dump to the
loop update. A write whose access phase has a sample count C with
d - C >= 0 is latched at the dump of sample d. A write with C - d >= 6 is not.
In between the order is free.

Aiding commit
-------------

A write of ``CH_COMMAND`` with ``AID`` commits the aiding staging to the
channel. The commit is refused when the channel is not PENDING or RUNNING, or
when the lead of ``AID_TIME`` is below 8 or above 2^31 - 128. The channel
applies the commit on the first sample it processes whose number n satisfies
n - ``AID_TIME`` >= 0. It then replaces its carrier base word with
``AID_CARRIER``, clearing the ramp's fraction, its rate with ``AID_RATE`` and
its code offset with ``AID_CODE``. A commit that is already due on a PENDING
channel's start sample applies on that sample. One commit can be pending per
channel, and a later commit replaces a pending one.

Loop profiles
-------------

Four loop profiles hold seven coefficients each. A write of
``PROFILE_COMMIT`` copies all seven staging registers into one profile in one
cycle. The update of a dump of sample d uses the profile as committed by a
write with d - C >= 0, and not one with C - d >= 128. In between the order
is free.

Channel processing
==================

This section defines every record field bit for bit. The fixed-point model of
the testbench is written from it. ``>>`` is an arithmetic shift, which rounds
toward minus infinity, ``sat(x, a, b)`` clamps x to the range a to b, and
``sat32``, ``sat64`` clamp to the signed range of that width. Words wrap
modulo 2^32 unless stated. A channel's sample j counts the samples it
processes from its start sample, j = 0.

State at the start
------------------

On its start sample a channel sets:

- carrier frequency F = ``CH_CARRIER`` x 2^24, a signed 56-bit value, and
  rate R = ``CH_RATE`` (signed 24 bits)
- carrier phase P = 0 and cycle count Y = 0
- code chip c = ``CHIP``, fraction f = ``FRAC``, epoch counter
  E = ``EPOCH``, secondary index s = ``SEC_INDEX``
- code offset O = 0, carrier loop word Wl = 0 and code loop word Vl = 0
- every accumulator to 0 and every flag to 0.

Per sample
----------

For each sample x = xi + j xq of number n that the channel processes:

1. A pending aiding commit with n - T >= 0 applies: F = ``AID_CARRIER`` x
   2^24, R = ``AID_RATE``, O = ``AID_CODE``.
2. A pending loop update with n - (d + 128) >= 0 applies: Wl and Vl take its
   words (section 8.9).
3. Carrier word W = (F >> 24) + Wl, modulo 2^32.
4. Mix with the phase P, as the acquisition engine does. The sine table holds
   64 entries T[k] = floor(40 sin(2 pi (k + 0.5) / 256) + 0.5). With
   q = P[31:30] and k = P[29:24], sin and cos are (T[k], T[63-k]) for q = 0,
   (T[63-k], -T[k]) for q = 1, (-T[k], -T[63-k]) for q = 2 and
   (-T[63-k], T[k]) for q = 3. Then yi = sat(rnd((xi cos + xq sin) / 16),
   -32, 31) and yq = sat(rnd((xq cos - xi sin) / 16), -32, 31), where rnd
   rounds to the nearest integer, a tie up when n is even and down when n is
   odd.
5. Carrier aiding term A = (``RATIO`` x D + 2^23) >> 24, with
   D = W - ``IF_WORD`` taken as a signed 32-bit value.
6. Code word V = sat(``CODE_WORD`` + O + Vl + A, 0, 2^30), with
   ``CODE_WORD`` unsigned and O, Vl signed, summed without wrap.
7. Replica chips, with H = ``HALF`` and chip(k) the primary chip k modulo the
   code length: prompt chip(c); early chip(c + 1) if f + H >= 2^32, else
   chip(c); late chip(c - 1) if f < H, else chip(c). Each is combined with
   secondary chip s by exclusive or, and a result of 0 gives r = +1, of 1
   gives r = -1.
8. Accumulation, for each of early, prompt and late:
   I = sat(I + yi r, -2^25, 2^25 - 1) and Q = sat(Q + yq r, -2^25, 2^25 - 1).
   A sum that clips sets that correlator's saturation flag.
9. Carrier update: {Y, P} = {Y, P} + W, a 64-bit add with W sign-extended,
   and F = F + R, modulo 2^56.
10. Code update: f = f + V. On a carry out of bit 31, c = c + 1, and when c
    reaches the code length it becomes 0 and this sample is an epoch: E =
    E + 1 and s = s + 1 modulo ``SEC_LENGTH``.
11. A sample with the gap mark sets the integration's sample-lost flag.

Dump
----

A dump is made on an epoch sample whose new epoch counter E is a multiple of
the integration's N. The dump of sample d hands to the loop update the six
sums, the three saturation flags, the sample-lost flag, d, E and s after step
10, P, Y and f after steps 9 and 10, the channel's generation and the
run-time fields latched at the start of the integration. The accumulators and
flags are then cleared and the run-time fields latched again (section 6.5),
and the next integration starts with sample d + 1.

A channel that starts with ``EPOCH`` not a multiple of N, or whose N changes,
dumps at the first epoch whose new E is a multiple of the new N, so the first
integration may be shorter than N periods.

Quantization loss
-----------------

The 4-bit input and the 6-bit mix together lose L = 10 log10(V / (2 g^2
sigma^2)) of post-correlation SNR, where sigma is the RMS noise per input
component in LSB, g is the small-signal gain from input to mix output for a
weak carrier, averaged over the 256 table phases and both rounding parities,
and V is the complex noise variance at the mix output. For sigma = 2 LSB,
g = 2.4968 and V = 51.085, so L = 0.104 dB. Of this, the input quantizer
costs 0.090 dB (10 log10(sq^2 / (G^2 sigma^2)) with sq^2 = 4.0816 and
G = 0.99977, the Gaussian density summed at the 15 thresholds), the rounding
to 6 bits and the table amplitude cost 0.015 dB, and the 8-bit table phase
costs 0.0002 dB. The accumulators, the normalization and the code NCO add no
loss in lock. Jitter targets are taken at the input C/N0 less L.

Loop update
===========

Each dump yields one loop update, done in dump order for a channel. Its loop
state is kept per channel and cleared on the first dump of each run.

Loop state
----------

The loop state of a channel is:

- carrier integrators a and v and code integrator u, signed 64 bits each
  (the carrier word times 2^32)
- lock filters ld (signed 32 bits), lp (unsigned 32 bits) and lf (unsigned 24
  bits)
- the stage (0 pull-in, 1 lock), counters cp, cd and cl (0 to 255) and the
  lost flag
- the previous prompt (Ip', Qp'), its N and a valid bit.

Stage and profile
-----------------

The stage of the update is g = stage when ``AUTO`` is 1, else ``FORCE_STAGE``.
The profile is ``LOCK_PROFILE`` when g is 1, else ``PULL_PROFILE``. Its seven
coefficients are, by index i: 0 K1p, 1 K2p, 2 K3p (PLL), 3 K1f, 4 K2f (FLL),
5 K1d, 6 K2d (DLL). A coefficient with mantissa m and shift h has the value
m x 2^-h. The product of an error e with it, in integrator units, is:

- term(e, m, h) = (e m) x 2^(32 - h) for h <= 32, else (e m) >> (h - 32).

Normalization
-------------

Let v range over IE, QE, IP, QP, IL, QL and, when the previous prompt is
valid, Ip' and Qp'. With b the bit length of the largest magnitude of v (the bit length
of 0 is 0), the common shift is z = max(0, b - 15), and each value is
replaced by v >> z, a signed 16-bit value.

CORDIC
------

The CORDIC takes a signed 16-bit pair (x, y) and a mode, pilot or data. For
x = y = 0 its angle and magnitude are 0. Otherwise:

1. If x < 0, x = -x and y = -y, and the angle starts at z = 2^19 in pilot
   mode and at 0 in data mode. Otherwise z = 0.
2. For i = 0 to 15, with the values before the step on the right-hand side:
   if y >= 0, x = x + (y >> i), y = y - (x >> i), z = z + A[i]; else
   x = x - (y >> i), y = y + (x >> i), z = z - A[i].
3. The angle is ((z modulo 2^20, as a signed 20-bit value) + 8) >> 4,
   modulo 2^16 as a signed 16-bit value, in units of 2^-16 cycles. The
   magnitude is the final x.

A[i] = floor(2^20 atan(2^-i) / (2 pi) + 0.5). The magnitude carries the usual
CORDIC gain of about 1.6468.

Discriminators
--------------

The discriminators are signed 16-bit values.

- PLL: ep is the angle of (IP, QP), in the channel's mode (``PILOT``).
- FLL: with dot = Ip' IP + Qp' QP and cross = Ip' QP - Qp' IP, both are
  shifted right by max(0, b2 - 15), where b2 is the bit length of the larger
  magnitude, and ef is the angle of (dot, cross) in the channel's mode. ef
  is 0, and the FLL is invalid, on the first dump of a run, when the previous
  prompt is not valid, when N differs from the previous dump's, and when the
  dump's sample-lost flag is set.
- DLL: with magnitudes me of (IE, QE) and ml of (IL, QL) in pilot mode,
  num = me - ml and den = me + ml, ed = 0 for den = 0 and otherwise
  sign(num) x min(floor(abs(num) 2^15 / den), 32767).

Filters
-------

Sums are exact and saturated once per line.

- With ``CARRIER_OPEN`` set: a = v = 0 and Wl' = 0. Otherwise:
  a = sat64(a + term(ep, K3p) + term(ef, K2f)),
  v = sat64(v + a + term(ep, K2p) + term(ef, K1f)),
  Wl' = sat32((sat64(v + term(ep, K1p)) + 2^31) >> 32).
- With ``CODE_OPEN`` set: u = 0 and Vl' = 0. Otherwise:
  u = sat64(u + term(ed, K2d)),
  Vl' = sat32((sat64(u + term(ed, K1d)) + 2^31) >> 32).

Wl' and Vl' are the loop words of the update.

Lock detectors
--------------

With pi = sat(IP >> 8, -32768, 32767) and pq likewise from QP, taken from
the raw sums, and k = ``FILTER_SHIFT``:

- ld = ld + ((pi^2 - pq^2 - ld) >> k)
- lp = lp + ((pi^2 + pq^2 - lp) >> k)
- lf = lf + ((abs(ef) x 2^8 - lf) >> k), only when the FLL is valid, except
  that lf = abs(ef) x 2^8 when the FLL is valid and lf is 0
- phase lock: ld x 256 > ``PHASE_FRACTION`` x lp
- frequency lock: the FLL is valid and lf >> 8 < ``FREQ_LEVEL``
- signal presence: lp > ``SIGNAL_LEVEL``

Stage machine
-------------

With P = max(``PROMOTE``, 1) and F = max(``DEMOTE``, 1), and counts that
saturate at 255:

- cp = cp + 1 with frequency lock, else 0
- cd = cd + 1 with neither frequency nor phase lock, else 0
- cl = cl + 1 without signal presence, else 0, and lost = (cl >= F).

When ``AUTO`` is 1, a stage of 0 with cp >= P becomes 1 and a stage of 1 with
cd >= F becomes 0, and a change clears cp and cd. When ``AUTO`` is 0, the
stage becomes ``FORCE_STAGE`` and cp and cd are cleared. A change of the stage
or of the lost flag sets the channel's ``CHANGE`` bit. The new stage governs
the next update.

Update effect
-------------

The previous prompt becomes (IP, QP) with this dump's N and the valid bit
set. The loop words Wl' and Vl' take effect on the first sample n that the
channel processes with n - (d + 128) >= 0. The update is ready before that
sample in every case. If it were not, ``INTERNAL_ERROR`` would be set.

Status timing
-------------

A register shows a value in cycle x when a read whose access phase is in
cycle x returns it. The cycles below follow from the port timing alone,
because records never wait for the stream.

A channel writes its dump into the loop processor's queue in cycle t, its own
cycle of the sweep that carries the dump's last sample d (section 3). It
writes a STOPPED entry in its cycle of the sweep given in section 6.3. The
processor takes the entries of all channels one at a time, in the order in
which they were written. It takes an entry written in cycle t in cycle q, the
first cycle at or after t + 12 in which it is free. For a dump taken in
cycle q:

- ``CH_STATUS`` shows the update's ``STAGE``, ``PHASE_LOCK``, ``FREQ_LOCK``
  and ``SIGNAL_LOST`` from cycle q + 42, and the channel's earlier values up
  to cycle q + 41.
- When the update changes the stage or the lost flag, the channel's bit of
  ``CHANGE`` and ``CHANNEL_CHANGE`` are set from cycle q + 43.
- The dump record goes to the record unit in cycle q + 42, and the processor
  is free again from cycle q + 43.

A STOPPED entry taken in cycle q goes to the record unit in cycle h, the
first cycle at or after q + 1 in which the record unit can take a record, and
the processor is free again from cycle h + 1. The record unit can take the
next record 10 cycles after it took a dump record and 2 cycles after it took
a STOPPED record. A dump record always finds it ready.

With nothing ahead in the queue, q = t + 12, so ``CH_STATUS`` changes in
cycle t + 54 and ``CHANGE`` in cycle t + 55.

Records
=======

Order and framing
-----------------

Every dump yields one record, and every stop one STOPPED record. A record is
written into the record FIFO only when it fits whole, and it leaves as
consecutive beats with ``m_axis_tlast_o`` on the last. ``m_axis_tlast_o`` is
low whenever ``m_axis_tvalid_o`` is low. The record FIFO holds 256 beats,
25 dump records. A channel's records leave in dump order, and its STOPPED
record leaves last. The order of different channels' records is free.

A record that does not fit is dropped. The channel's drop count (saturating at
255) rises, the ``RECORD_DROPPED`` status bit is set, and the channel's next
written record carries the count, which is then cleared. The channels never
wait for the stream.

The sequence number counts a channel's records from 0 at each start,
dropped records included, and wraps at 256.

Dump record
-----------

A dump record has 10 beats. Its fields are listed below. Sums are
sign-extended to 32 bits.

==== ======= ===================== ============================================
Beat Bits    Field                 Description
==== ======= ===================== ============================================
0    63:48   ``START_CODE``        0xBBA7
0    47:44   ``BEATS``             10
0    43:40   ``KIND``              0 dump, 1 STOPPED
0    36:32   ``CHANNEL``           channel
0    31:24   ``SEQUENCE``          sequence number
0    23:16   ``GENERATION``        generation of the run
0    15:0    ``TAG``               ``CH_SETUP.TAG``
1    31:0    ``DUMP_SAMPLE``       d
1    63:32   ``EPOCH``             E after the dump's epoch
2    31:0    ``IE``                early in-phase sum
2    63:32   ``QE``                early quadrature sum
3    31:0    ``IP``                prompt in-phase sum
3    63:32   ``QP``                prompt quadrature sum
4    31:0    ``IL``                late in-phase sum
4    63:32   ``QL``                late quadrature sum
5    15:0    ``PLL``               ep
5    31:16   ``FLL``               ef
5    47:32   ``DLL``               ed
5    48      ``SAT_E``             early saturation flag
5    49      ``SAT_P``             prompt saturation flag
5    50      ``SAT_L``             late saturation flag
5    51      ``SAMPLE_LOST``       sample-lost flag of the integration
5    52      ``STAGE``             stage after the update
5    53      ``PHASE_LOCK``        phase lock of the update
5    54      ``FREQ_LOCK``         frequency lock of the update
5    55      ``SIGNAL_LOST``       lost flag after the update
5    56      ``FLL_VALID``         the FLL was valid
5    57      ``CARRIER_OPEN``      latched ``CARRIER_OPEN``
5    58      ``CODE_OPEN``         latched ``CODE_OPEN``
5    63:59   ``N``                 latched N
6    31:0    ``LOCK_DIFF``         ld after the update
6    63:32   ``LOCK_POWER``        lp after the update
7    15:0    ``LOCK_FREQ``         lf >> 8 after the update
7    23:16   ``DROPS``             records of the channel dropped before this
7    28:24   ``SEC_INDEX``         s after the dump's epoch
7    63:32   ``CODE_LOOP``         Vl' of the update
8    31:0    ``CARRIER_PHASE``     P after the dump's last sample
8    63:32   ``CARRIER_CYCLES``    Y after the dump's last sample
9    31:0    ``CODE_FRAC``         f after the dump's last sample
9    63:32   ``CARRIER_LOOP``      Wl' of the update
==== ======= ===================== ============================================

STOPPED record
--------------

A STOPPED record has 2 beats. Beat 0 is as above with ``BEATS`` 2 and
``KIND`` 1. Beat 1 carries ``STOP_SAMPLE`` (C of the stop) in 31:0 and
``DROPS`` in 39:32. Its other bits are zero.

Order rules
===========

APB carries one access at a time, so two commands never meet on one channel in
one cycle. Where a command and the channel's own processing meet, the outcome
is as listed below.

================================== ============================================
Meeting                            Outcome
================================== ============================================
stop and a sample in the FIFO      samples numbered below C are processed,
                                   later ones are not (section 6.3)
stop and a dump on the last sample the dump below C yields its record before
                                   the STOPPED record
aiding commit and its sample       applies on the first processed sample with
                                   n - T >= 0; the lead of 8 keeps the commit
                                   ahead of that sample
run-time write and a dump          latched at dump d if d - C >= 0, not if
                                   C - d >= 6, free in between
profile commit and an update       used by the update of dump d if d - C >= 0,
                                   not if C - d >= 128, free in between
slot write and a start             a slot named by a channel that is not IDLE
                                   refuses the write
code store access and a fetch      the fetch goes first and the access waits
status event and clearing write    the bit stays set
start after a stop                 refused until the STOPPED record is written
                                   or dropped and the channel is IDLE
================================== ============================================
