===========================================================
Brownbul-ACQ interference-mitigation front end: interface
===========================================================

.. sectnum::

Overview
========

The interference-mitigation front end sits between the receiver's ADC and
the acquisition engine or the tracking channel bank. It blanks strong pulses,
cancels up to four narrowband tones with adaptive notch filters and
requantizes the cleaned stream to the 4-bit I and Q samples that the other
two blocks take. Its output port has the form of their sample input, so it
can feed either of them directly. Its output carries no gap mark, so after a
reset of the front end alone or a lost input sample, software must abort the
acquisition jobs and restart the tracking channels that take samples across
the gap.

The block (``bba_im_top``) is used alone. It has its own registers, sample
counter, statistics and interrupt, and it needs nothing from the other
blocks.

The block runs on one clock (``clk_i``, 392.832 MHz) and takes at most one
input sample every 24 cycles. The samples pass these steps in order:

1. The ingress numbers every sample, queues it in a four-entry FIFO and
   hands one sample to each 24-cycle sweep.
2. The pulse blanker measures the sample's power against a noise floor and
   holds the sample for 16 sweeps, so that a pulse can blank the samples
   just before it.
3. Four cascaded adaptive notch stages remove narrowband tones.
4. The requantizer scales the result by a gain that an AGC can steer and
   rounds it to 4 bits. A blanked sample leaves as zero.
5. The monitor sums powers and counts events over windows and publishes one
   snapshot per window to the registers.

Every setting is written to staging registers and applied by a commit to
exactly the samples that arrive after it.

Ports
=====

The ports of ``bba_im_top`` are listed below. All inputs are sampled and all
outputs are driven on the rising edge of ``clk_i``. The top has no
parameter.

==================== ===== ===== ==========================================
Port                 Dir   Width Description
==================== ===== ===== ==========================================
``clk_i``            in    1     core clock, 392.832 MHz
``rst_ni``           in    1     asynchronous reset, active low
``sample_valid_i``   in    1     an input sample is present this cycle
``sample_i_i``       in    12    in-phase input sample, two's complement
``sample_q_i``       in    12    quadrature input sample, two's complement
``sample_valid_o``   out   1     an output sample is present this cycle
``sample_i_o``       out   4     in-phase output sample, two's complement
``sample_q_o``       out   4     quadrature output sample, two's complement
``psel_i``           in    1     APB4 select
``penable_i``        in    1     APB4 enable
``pwrite_i``         in    1     APB4 write
``paddr_i``          in    10    APB4 byte address
``pwdata_i``         in    32    APB4 write data
``pstrb_i``          in    4     APB4 write strobes
``pprot_i``          in    3     APB4 protection, ignored
``prdata_o``         out   32    APB4 read data
``pready_o``         out   1     APB4 ready
``pslverr_o``        out   1     APB4 error
``irq_o``            out   1     interrupt, active high level
==================== ===== ===== ==========================================

The output stream has no backpressure. ``sample_i_o`` and ``sample_q_o``
are zero in every cycle in which ``sample_valid_o`` is low, and an output
sample is never -8.

Reset
-----

``rst_ni`` asserts asynchronously and is released synchronously inside the
block by a two-stage synchronizer, so every flop leaves reset on the same
edge, two rising edges after ``rst_ni`` rises. The first cycle after the
internal reset ends is called R0 below. While the internal reset is
asserted, ``pready_o``, ``pslverr_o``, ``sample_valid_o`` and ``irq_o`` are
low and input samples are neither counted nor stored. The first APB access
and the first input sample are accepted in cycle R0.

A reset clears every register, both setting banks, the input FIFO, the
sample counter, the delay line, the blanker, every notch stage, the AGC and
the monitor. Samples in flight are lost, and no output sample appears for a
sample that arrived before the reset.

Sample streams
==============

Input and sweeps
----------------

A sample is taken in every cycle with ``sample_valid_i`` high, from cycle R0
on. The nominal rate is one sample every 24 cycles, and the long-term rate
must not exceed it. Every sample taken increments the 32-bit sample counter
``SAMPLE_COUNT``, which wraps. A lost sample is counted too.

A sweep starts every 24 cycles, in cycles R0, R0 + 24, R0 + 48 and so on,
whether a sample is waiting or not. The sweep that starts in cycle S takes
the oldest waiting sample that arrived in a cycle before S, if there is one.
The sample is then said to be accepted in that sweep, and S is its sweep
cycle. A sweep that takes no sample is empty.

Samples wait in a four-entry FIFO. A sample leaves the FIFO at the end of
cycle S - 1 when the sweep starting in S takes it. A sample that arrives in
cycle t is lost when four samples are waiting at the start of cycle t, even
when one of them leaves at the end of cycle t. A lost sample is never
processed and sets ``IRQ_STATUS.LOST`` (section 7.2) at the end of cycle t.
An accepted sample therefore waits at most 96 cycles.

Every accepted sample carries the number of samples lost since the previous
accepted sample (since reset for the first one). These counts add up to the
monitor's ``MON_LOST`` (section 7.6). Between two accepted samples at most
24 samples can be lost.

Output and latency
------------------

Every accepted sample leaves the output port exactly once, in the order of
acceptance, with ``sample_valid_o`` high in cycle O = S + 416, where S is its
sweep cycle. Empty sweeps produce no output. No setting changes this
latency, and nothing stays inside when the input stops, so the last sample
of a stream leaves 416 cycles after its sweep starts. A sample arriving at
the port in cycle t leaves between t + 417 and t + 512.

Below, O(n) is the output cycle of accepted sample n. An effect of sample n
on a register is visible to a read whose access cycle is after O(n), unless
the section says otherwise.

APB4 interface
==============

Transfers
---------

The slave completes every transfer with no wait state. The access cycle of a
transfer is the cycle in which ``psel_i``, ``penable_i`` and ``pready_o`` are
high. A read returns the registers as they stand at the start of the access
cycle. A write takes effect at the end of the access cycle, so a read in the
next cycle sees it. ``pprot_i`` is ignored.

``pstrb_i`` selects the bytes that a write changes. The other bytes keep
their value, and the range checks below apply to the merged value. A write
with no strobe set at a mapped offset changes nothing and is never refused,
even at a read-only register. ``GO`` counts as written only when
``pstrb_i[0]`` and ``pwdata_i[0]`` are both set. Reserved bits are ignored
on write and read as zero.

``pslverr_o`` is raised in the access cycle of a transfer that:

- addresses an offset that is not in the register map or is not a multiple
  of four;
- writes a read-only register (``ID``, ``STATUS``, ``SAMPLE_COUNT``,
  ``MISSED_COUNT`` and every ``MON_`` register) with a strobe set;
- writes a staging register so that a field of the merged value is outside
  its range (section 5.3);
- writes ``COMMIT`` with ``GO`` set while the lockout holds (section 6.2).

A refused write changes nothing. The read data of a refused transfer is
zero. Reads are refused only at unmapped offsets.

Register map
============

Map
---

The registers are listed below by byte offset. Staging registers are
read-write, read back what was written, and are read by nothing in the
datapath.

========= ========================= ======= =================================
Offset    Register                  Access  Contents
========= ========================= ======= =================================
0x000     ``ID``                    RO      block identifier and version
0x004     ``STATUS``                RO      live state
0x008     ``IRQ_STATUS``            W1C     sticky events
0x00C     ``IRQ_ENABLE``            RW      interrupt enables
0x010     ``COMMIT``                WO      commit of the staging registers
0x014     ``SAMPLE_COUNT``          RO      samples taken at the port
0x018     ``MISSED_COUNT``          RO      windows discarded unread
0x040     ``BLANK_CTRL``            staging blanker mode and windows
0x044     ``BLANK_THRESHOLD``       staging relative threshold factor
0x048     ``BLANK_ABSOLUTE``        staging absolute power threshold
0x04C     ``BLANK_POST``            staging post-blanking window
0x050     ``AGC_CTRL``              staging AGC mode, window, step, level
0x054     ``AGC_TARGET``            staging AGC target fraction
0x058     ``GAIN``                  staging manual and initial gain
0x05C     ``GAIN_MIN``              staging lowest AGC gain
0x060     ``GAIN_MAX``              staging highest AGC gain
0x064     ``MON_CTRL``              staging monitor window
0x068     ``RESTART``               staging one-shot restarts
0x080+16k ``NOTCH_CTRL[k]``         staging stage k mode, width, step, average
0x084+16k ``NOTCH_RATIO[k]``        staging stage k engage and release ratios
0x088+16k ``NOTCH_ZERO[k]``         staging stage k initial zero
0x100     ``MON_INDEX``             RO      window number
0x104     ``MON_IN_POWER_LO``       RO      input power sum, bits 31:0
0x108     ``MON_IN_POWER_HI``       RO      input power sum, bits 47:32
0x10C     ``MON_RQ_POWER_LO``       RO      requantizer input power sum, bits 31:0
0x110     ``MON_RQ_POWER_HI``       RO      requantizer input power sum, bits 63:32
0x114     ``MON_OUT_POWER``         RO      output power sum
0x118     ``MON_BLANKED``           RO      blanked samples
0x11C     ``MON_PULSES``            RO      blanking runs
0x120     ``MON_SUSPENSIONS``       RO      blanking suspensions
0x124     ``MON_IN_CLIPS``          RO      input components at full scale
0x128     ``MON_OUT_CLIPS``         RO      output components saturated
0x12C     ``MON_LOST``              RO      lost samples
0x130     ``MON_FLOOR``             RO      blanker floor
0x134     ``MON_GAIN``              RO      requantizer gain
0x140+32k ``MON_ZERO_I[k]``         RO      stage k zero, real part
0x144+32k ``MON_ZERO_Q[k]``         RO      stage k zero, imaginary part
0x148+32k ``MON_STAGE[k]``          RO      stage k mode and engagement
0x14C+32k ``MON_AVG_X[k]``          RO      stage k input power average
0x150+32k ``MON_AVG_Y[k]``          RO      stage k output power average
========= ========================= ======= =================================

Here k is the stage, 0 to 3. Every other offset below 0x400 is unmapped.

Fields
------

The fields are listed below with their reset values. Unlisted bits are
reserved.

=================== ======= ================= ========= ====================================
Register            Bits    Field             Reset     Meaning
=================== ======= ================= ========= ====================================
``ID``              31:16   ``BLOCK``         0xBBA2    block identifier
``ID``              7:0     ``VERSION``       0x10      design version
``STATUS``          0       ``BANK``          0         current setting bank
``STATUS``          1       ``LOCKOUT``       0         a ``COMMIT`` now would be refused
``STATUS``          2       ``SUSPENDED``     0         last output sample was in a suspension
``STATUS``          3       ``AGC_LIMIT``     0         last AGC step was held at a limit
``STATUS``          7:4     ``ENGAGED``       0         bit k: stage k engaged
``IRQ_STATUS``      0       ``WINDOW``        0         a window was published
``IRQ_STATUS``      1       ``MISSED``        0         a window was discarded
``IRQ_STATUS``      2       ``LOST``          0         an input sample was lost
``IRQ_STATUS``      3       ``SUSPENSION``    0         blanking was suspended
``IRQ_STATUS``      7:4     ``CHANGE``        0         bit k: stage k engaged or released
``IRQ_STATUS``      8       ``AGC_LIMIT``     0         an AGC step was held at a limit
``IRQ_ENABLE``      8:0     ``ENABLE``        0         enables of the ``IRQ_STATUS`` bits
``COMMIT``          0       ``GO``            0         write 1 to commit, reads 0
``SAMPLE_COUNT``    31:0    ``COUNT``         0         samples taken, wrapping
``MISSED_COUNT``    31:0    ``COUNT``         0         windows discarded, wrapping
``BLANK_CTRL``      0       ``ENABLE``        0         blanking on
``BLANK_CTRL``      1       ``ABSOLUTE``      0         absolute threshold mode
``BLANK_CTRL``      12:8    ``FLOOR_SHIFT``   10        f, floor time constant 2^f, 4 to 16
``BLANK_CTRL``      20:16   ``RUN_LIMIT``     12        l, run limit 2^l, 8 to 16
``BLANK_CTRL``      27:24   ``PRE``           2         pre-blanking sweeps, 0 to 15
``BLANK_THRESHOLD`` 15:0    ``FACTOR``        0x0800    T, 8 fractional bits, 0x0400 to 0xFFFF
``BLANK_ABSOLUTE``  23:0    ``LEVEL``         0         absolute power threshold
``BLANK_POST``      9:0     ``POST``          32        post-blanking sweeps, 0 to 1,023
``AGC_CTRL``        0       ``AUTO``          1         AGC on, else manual gain
``AGC_CTRL``        12:8    ``WINDOW``        10        w, window 2^w samples, 6 to 16
``AGC_CTRL``        19:16   ``STEP``          5         k, step 2^-k, 2 to 10
``AGC_CTRL``        26:24   ``LEVEL``         4         counted magnitude, 1 to 7
``AGC_TARGET``      15:0    ``FRACTION``      0x3753    target fraction of components, /2^16
``GAIN``            15:0    ``MANTISSA``      0x8000    bit 15 must be set
``GAIN``            20:16   ``SHIFT``         15        gain = MANTISSA x 2^-SHIFT
``GAIN_MIN``        15:0    ``MANTISSA``      0x8000    bit 15 must be set
``GAIN_MIN``        20:16   ``SHIFT``         31
``GAIN_MAX``        15:0    ``MANTISSA``      0x8000    bit 15 must be set
``GAIN_MAX``        20:16   ``SHIFT``         9
``MON_CTRL``        4:0     ``WINDOW``        16        W, window 2^W samples, 10 to 24
``RESTART``         3:0     ``STAGE``         0         bit k: restart stage k
``RESTART``         4       ``AGC``           0         restart the AGC
``NOTCH_CTRL[k]``   1:0     ``MODE``          0         0 OFF, 1 ON, 2 AUTO
``NOTCH_CTRL[k]``   7:4     ``WIDTH``         6         b, pole factor 1 - 2^-b, 2 to 8
``NOTCH_CTRL[k]``   11:8    ``STEP``          6         m, adaptation step 2^-m, 1 to 15
``NOTCH_CTRL[k]``   20:16   ``AVERAGE``       8         t, power average time constant 2^t, 4 to 16
``NOTCH_RATIO[k]``  15:0    ``ENGAGE``        0x0180    8 fractional bits, 0x0100 to 0xFFFF
``NOTCH_RATIO[k]``  31:16   ``RELEASE``       0x0140    8 fractional bits, 0x0100 to 0xFFFF
``NOTCH_ZERO[k]``   15:0    ``REAL``          0         signed, 14 fractional bits
``NOTCH_ZERO[k]``   31:16   ``IMAG``          0         signed, 14 fractional bits
``MON_INDEX``       31:0    ``INDEX``         0         number of the published window
``MON_FLOOR``       23:0    ``FLOOR``         0         integer part of the floor
``MON_GAIN``        15:0    ``MANTISSA``      0         gain after the window
``MON_GAIN``        20:16   ``SHIFT``         0
``MON_ZERO_I[k]``   31:0    ``VALUE``         0         z, 22 fractional bits, sign-extended
``MON_ZERO_Q[k]``   31:0    ``VALUE``         0         z, 22 fractional bits, sign-extended
``MON_STAGE[k]``    1:0     ``MODE``          0         mode of the window's last sample
``MON_STAGE[k]``    4       ``ENGAGED``       0         engagement after the window
``MON_AVG_X[k]``    31:0    ``VALUE``         0         integer part of the average, saturated
``MON_AVG_Y[k]``    31:0    ``VALUE``         0         integer part of the average, saturated
=================== ======= ================= ========= ====================================

The other ``MON_`` registers hold whole 32-bit counts and sums, and they
reset to zero.

Ranges
------

A staging write is refused when the merged value has ``FLOOR_SHIFT`` outside
4 to 16, ``RUN_LIMIT`` outside 8 to 16, ``FACTOR`` below 0x0400, ``WINDOW``
of ``AGC_CTRL`` outside 6 to 16, ``STEP`` of ``AGC_CTRL`` outside 2 to 10,
``LEVEL`` of ``AGC_CTRL`` of 0, a ``GAIN``, ``GAIN_MIN`` or ``GAIN_MAX``
mantissa with bit 15 clear, ``WINDOW`` of ``MON_CTRL`` outside 10 to 24,
``MODE`` of 3, ``WIDTH`` outside 2 to 8, ``STEP`` of ``NOTCH_CTRL`` of 0,
``AVERAGE`` outside 4 to 16, an ``ENGAGE`` or ``RELEASE`` ratio below 0x0100,
or a ``NOTCH_ZERO`` with REAL^2 + IMAG^2 > 2^28 (a zero outside the unit
circle). No check spans two registers: a ``RELEASE`` ratio above the
``ENGAGE`` ratio, or a ``GAIN_MIN`` above ``GAIN_MAX``, is taken as written
(sections 7.4 and 7.5 give the result).

Control
=======

Setting banks
-------------

The block holds two banks of settings, one of them current. Each bank holds
every staging field except ``RESTART``. After reset both banks hold the
reset values of the staging registers and bank 0 is current, so the blanker
and the four stages are off and the AGC is on. The ingress tags every
sample that it takes with the current bank, and every step processes the
sample with the settings of that bank. A sample therefore never sees two
banks, and a commit never takes effect in one step before another.

Commit and lockout
------------------

A write of ``COMMIT`` with ``GO`` set whose access cycle is c copies the
staging registers into the bank that is not current and makes that bank
current. Samples that arrive in cycle c or before keep the old bank, and
samples that arrive in cycle c + 1 or after get the new one. ``STATUS.BANK``
changes at the end of cycle c.

A sample lives at most 512 cycles from its arrival to its output, so a bank
stays in use for at most 512 cycles after the commit that replaced it. A
``COMMIT`` write with ``GO`` set whose access cycle is c' is refused when the
previous accepted commit had its access cycle c and c' - c < 576. After
reset no commit has been accepted, so the first one is never refused.
``STATUS.LOCKOUT`` reads 1 in exactly the cycles in which such a write would
be refused. A refused commit changes nothing. A ``COMMIT`` write with
``GO`` clear does nothing and is not refused.

Restarts
--------

An accepted commit also forms a restart set: bit k for stage k when
``RESTART.STAGE`` bit k is set or stage k's mode goes from OFF in the old
current bank to ON or AUTO in the new one, and the AGC bit when
``RESTART.AGC`` is set or ``AUTO`` goes from 0 to 1. The restart set is ORed
into a pending set, which the next accepted sample takes and clears. That
sample is processed by each restarted stage, and by a restarted AGC, from
its initial state (sections 7.4 and 7.5). An accepted commit clears the
``RESTART`` staging register. A restart set whose commit is followed by no
sample stays pending until one arrives.

Processing
==========

Notation
--------

All values are integers. fdiv(v, 2^s) is v / 2^s rounded towards minus
infinity, an arithmetic right shift. rnd(v, s) is fdiv(v + 2^(s-1), 2^s)
for s >= 1 and v for s = 0, which rounds half up. A complex value v has
parts vr and vi, and \|v|^2 = vr^2 + vi^2. Widths given as "signed n bits"
hold the value with no overflow for every input, and the sizing notes say
why. The fixed-point model checks that no value leaves its width.

Ingress
-------

For each accepted sample the ingress records its 12-bit parts I and Q, the
bank, the pending restart set, the lost count (section 3.1), the number of
its parts at full scale (I or Q equal to -2,048 or 2,047, so 0, 1 or 2) and
whether it ends a monitor window. A sample ends a window when the count of
accepted samples since the previous window end, this one included, is at
least 2^W, with W the ``MON_CTRL.WINDOW`` of its bank. The count then starts again
from zero. The count is zero after reset.

``IRQ_STATUS.LOST`` is set at the end of the cycle in which a sample is
lost, so a read in the next cycle sees it.

Pulse blanker
-------------

Power and floor
~~~~~~~~~~~~~~~

The power of a sample is P = I^2 + Q^2, up to 2^23 (unsigned 24 bits). The
floor F is held with 16 fractional bits (unsigned 40 bits, reset 0). Samples
are handled one at a time in order of acceptance. For a sample with floor
shift f, threshold factor T and absolute level A from its bank:

- In relative mode the sample exceeds when P x 2^24 > F x T.
- In absolute mode it exceeds when P > A.
- When the floor is updated, F becomes F + fdiv(P x 2^16 - F, 2^f).

The floor is updated by every sample that is not blanked at entry (below).
With blanking off, every sample updates it. The floor is zero after reset,
so software should leave blanking off for about 4 x 2^f samples before it
turns it on. Otherwise every sample exceeds until the run limit starts a
suspension.

Entry decision
~~~~~~~~~~~~~~

The blanker is in one of two states, normal and suspended, and starts
normal. Let s be the sweep of the sample and ``post_end`` the last sweep of
the current post-blanking window (none after reset).

A normal sample with blanking on (``ENABLE`` of its bank) is blanked at
entry when it exceeds, or when a post-blanking window is open and
s <= ``post_end``. An exceeding sample sets ``post_end`` to s + ``POST``
of its bank, replacing any earlier window, and marks the samples of the
``PRE`` sweeps before it (sweeps s - ``PRE`` to s - 1) for blanking. A
normal sample with blanking off is never blanked at entry, does not set a
window and marks nothing.

The run count counts consecutive samples blanked at entry and is zero
after reset. A sample not blanked at entry sets it to zero. When a sample
blanked at entry brings it to 2^l or more, with l the ``RUN_LIMIT`` of that
sample's bank, the run count returns to zero, the post-blanking window closes and the
blanker becomes suspended from the next sample on.

A suspended sample is never blanked and updates the floor, whatever the
``ENABLE`` of its bank. The suspension
counts its samples. A suspended sample for which that count, before this
sample, is at least 4 x 2^f, and which does not exceed, ends the suspension.
That sample is handled as a normal sample (it is not blanked, since it does
not exceed and no window is open). A suspended sample sets no window and
marks nothing.

Exit decision
~~~~~~~~~~~~~

A sample leaves the blanker 16 sweeps after its own. It is blanked when it
was blanked at entry or marked by a later exceeding sample. A suspended
sample is never marked. The sample that ends a suspension is not a suspended
sample, so it can be marked.
A pulse is a run of consecutive blanked samples in order of acceptance,
counted at its first sample. Empty sweeps do not split a run. The first sample of each suspension carries a suspension mark.

Notch stages
------------

Stage state
~~~~~~~~~~~

Stage k takes the output of stage k - 1, and stage 0 takes the input
sample. Each stage holds:

============= ======================== ==========================================
State         Format                   Initial value
============= ======================== ==========================================
z             signed 24 bits per part, z0 of the bank: ``NOTCH_ZERO`` parts x 2^8
              22 fractional bits
a'            signed 24 bits per part  0
Ax            unsigned 52 bits, 16     0
              fractional bits
Ay            unsigned 52 bits, 16     0
              fractional bits
Aa            unsigned 64 bits, 16     0
              fractional bits
warm count    0 to 4 x 2^16            0
engaged       1 bit                    0
============= ======================== ==========================================

After reset every stage holds its initial state with z0 = 0.

Per sample
~~~~~~~~~~

A stage processes each sample with the settings b, m, t, engage ratio E,
release ratio R and mode of the sample's bank. Its input x has signed
18-bit parts.

A stage in the restart set of the sample first takes its initial state,
with z0 from the sample's bank.

A stage whose mode is OFF outputs x, or zero for a blanked sample, and then
takes its initial state.

A stage in ON or AUTO computes the steps below. Steps 1 to 3 of all four
stages come before step 4 of any stage, because step 4 reads v, the output
of the notch bank for this sample (the requantizer input).

1. p = rnd(z x a', 22), that is pr = rnd(zr a'r - zi a'i, 22) and
   pi = rnd(zr a'i + zi a'r, 22).
2. For a blanked sample, a = p and the output is zero. The state keeps z,
   Ax, Ay, Aa, the warm count and the engagement, and a' becomes a. The
   stage stops here.
3. a = x + p - rnd(p, b) and y = x - rnd(p, b), per part.
4. The error u is v when the stage was engaged before this sample, and y
   otherwise. g = u x conj(a'), that is gr = ur a'r + ui a'i and
   gi = ui a'r - ur a'i.
5. e is the position of the leading one of fdiv(Aa, 2^16), or 0 when that is
   0. The step shift is s = max(m + e - 22, 0).
6. The candidate zc has the parts rnd(g, s) added to those of z, each
   saturated to signed 24 bits. When zcr^2 + zci^2 <= 2^44 (\|zc| <= 1), z
   becomes zc. Otherwise z becomes z - fdiv(z, 2^16), per part, which moves
   it inward by a step small enough not to limit the notch depth.
7. Each average A of a power P (Ax of \|x|^2, Ay of \|y|^2, Aa of \|a|^2)
   becomes A + fdiv(P x 2^16 - A, 2^t).
8. The warm count rises by one and saturates at 4 x 2^16. When it is at
   least 4 x 2^t, the engagement is decided on the new averages. A stage
   that is not engaged engages when 256 Ax > E Ay. An engaged stage releases
   when 256 Ax < R Ay.
9. a' becomes a.

The output of the stage is y in ON, y in AUTO when the stage was engaged
before this sample, and x in AUTO otherwise. A blanked sample gives zero in
every mode, so the requantizer input of a blanked sample is zero. An
engagement or release takes effect from the next sample, and sets bit k of
``IRQ_STATUS.CHANGE`` at the end of cycle O(n) of the sample n that decided
it in step 8. A restart or the OFF mode clears the engagement without
setting ``CHANGE``. The engagement is kept and decided in ON as well, where
it changes only the status.

The reset ratios engage a stage at an input-to-output power ratio of 1.5
and release it below 1.25. A stage that cancels one of two equal tones sees
a ratio of 2, so each of several comparable tones engages its own stage,
while on noise alone a notch passes slightly more power than it takes and
the ratio stays near 1.

An engaged stage adapts on the bank's output because its own y still holds
every tone that a later stage cancels. In y x conj(a') such a tone adds a
constant term that moves the zero off its own tone, by about 2^-2b times
the power ratio of the two tones, and a term at the difference frequency
that drives the zero against the unit circle. With two equal tones at
b = 6 this left the notch 25 to 33 dB deep. The bank's output holds the
other tones only where no later stage cancels them. A stage that is not
engaged adapts on its own y, so it still moves to the strongest tone of its
own input, and the engagement test always compares the stage's own input
and output.

The term rnd(p, b) is rounded to nearest. A floor there would add about half
an LSB of DC to each part of y in every engaged stage, and that offset falls
on the strongest spectral lines of the signal's code.

Sizing
~~~~~~

The stage is sized from the bounds \|a| <= max|x| / (1 - beta) and
\|y| <= 2 max|x|, with beta = 1 - 2^-b, which hold because \|z| <= 1. The
input parts of stage 0 are at most 2,048, so \|x| <= 2,897 for stage 0 and
\|x| <= 2^k x 2,897 for stage k. Stage 3 then has \|a| < 5.94 x 10^6 and
\|y| < 46,400, inside the signed 24-bit and 18-bit parts with room for the
rounding. The error u is y or the bank's output, so its parts fit 18 bits
as well. The average widths follow from \|x|^2 and \|y|^2 below 2^35 and
\|a|^2 below 2^47.

Requantizer
-----------

Gain and rounding
~~~~~~~~~~~~~~~~~

The gain is a mantissa M (16 bits with bit 15 set) and a shift G (0 to 31),
worth M x 2^-G. Each part v of the requantizer input (signed 18 bits) gives
r = v x M and then q = sign(r) x fdiv(\|r| + 2^(G-1), 2^G) for G >= 1, or
q = r for G = 0. This rounds half away from zero, so positive and negative
values are treated alike. The output part is q saturated to -7 to +7. A part
with \|q| > 7 is an output clip. A blanked sample leaves as 0 + 0j and counts
no clip.

In manual mode (``AUTO`` clear) the gain of the sample's bank (``GAIN``) is
used, and after the sample the AGC state becomes that gain with its counts
at zero and its limit flag clear.

AGC
~~~

The AGC state holds a gain, a sample count, a level count and a limit flag,
and after reset the gain of the reset value of ``GAIN`` with zero counts. A
sample whose restart set holds the AGC bit loads the gain of its bank's
``GAIN`` and clears the counts and the flag before it is processed. In
automatic mode the state's gain is used for the sample, and a sample that is
not blanked then adds to the counts:

1. The level count rises by the number of output parts with magnitude of at
   least ``LEVEL`` (0, 1 or 2), and the sample count rises by one.
2. When the sample count is 2^w or more, the window ends. With C the level
   count and F the target fraction, the gain goes down when C x 2^16 >
   F x 2^(w+1), up when C x 2^16 < F x 2^(w+1), and stays otherwise. Both
   counts return to zero.
3. Down: M becomes M - fdiv(M, 2^k). If that is below 2^15, M doubles and G
   rises by one, or, when G is 31, the gain becomes M = 0x8000, G = 31.
4. Up: M becomes M + fdiv(M, 2^k). If that is 2^16 or more, M becomes
   fdiv(M, 2) and G falls by one, or, when G is 0, the gain becomes
   M = 0xFFFF, G = 0.
5. A gain above that of ``GAIN_MAX`` becomes ``GAIN_MAX``, and then a gain
   below that of ``GAIN_MIN`` becomes ``GAIN_MIN``. The limit flag shows
   whether either replaced the gain, and when one did,
   ``IRQ_STATUS.AGC_LIMIT`` is set at the end of cycle O(n).

The new gain applies from the next sample. A window end with the gain
unchanged by step 2 still applies step 5 and sets the flag.

Defaults
~~~~~~~~

For Gaussian noise the 15-level output has its least quantization loss,
0.056 dB in post-correlation SNR, at a standard deviation of 2.83 output
steps per part. At that level 21.6% of the parts have a magnitude of at least
4, so the reset values are ``LEVEL`` = 4 and a target fraction of 14,163 /
2^16. The AGC then holds the output within its noise of that level. The
reset gain is 1.0, and the AGC takes it to the level of the input within a
few tens of windows.

Monitor
-------

The monitor counts every output sample into the current window. Per window
it keeps:

=================== ======================================================
Register            Sum or count over the window's samples
=================== ======================================================
``MON_IN_POWER``    I^2 + Q^2 of the input sample
``MON_RQ_POWER``    \|v|^2 of the requantizer input, of samples not blanked
``MON_OUT_POWER``   the sum of the squares of the two output parts
``MON_BLANKED``     blanked samples
``MON_PULSES``      first samples of pulses
``MON_SUSPENSIONS`` samples with the suspension mark
``MON_IN_CLIPS``    input parts at full scale
``MON_OUT_CLIPS``   output clips
``MON_LOST``        lost counts carried by the samples
=================== ======================================================

The window ends with the sample that ends it at the ingress (section 7.2).
At cycle O(n) of that sample n the window is published when
``IRQ_STATUS.WINDOW`` is clear at the start of cycle O(n). Publishing writes
the sums and counts, the window number, and this state after sample n: the
blanker floor (integer part, fdiv(F, 2^16)), the AGC gain, and for each stage
z, its mode in the bank of sample n, its engagement and the integer parts of
Ax and Ay, each saturated at 2^32 - 1. It also sets ``IRQ_STATUS.WINDOW``. A
window that is not published is discarded, raises ``MISSED_COUNT`` and sets
``IRQ_STATUS.MISSED``. Either way the sums and counts start again from zero
and the window number rises by one. The first window after reset is number
zero. The snapshot registers keep their values until the next publish, so
software reads one coherent window while ``WINDOW`` is set, and clears it to
allow the next one.

Status and interrupt
====================

Live status
-----------

``STATUS.BANK`` and ``STATUS.LOCKOUT`` follow the commit (section 6.2). The
other ``STATUS`` fields show the state after the last sample that has left
the output port, and change at the end of its cycle O(n): ``SUSPENDED``
whether that sample carried a suspension (it was suspended at entry),
``AGC_LIMIT`` the AGC limit flag, and ``ENGAGED`` bit k when stage k was ON
or AUTO and engaged after it. ``ENGAGED`` bit k of an ON stage follows the
engagement. After reset every field is zero.

Sticky events
-------------

The bits of ``IRQ_STATUS`` are set by their events at the times given in
section 7 and cleared by writing 1. A bit set and cleared in the same cycle
stays set. ``SUSPENSION`` is set at the end of cycle O(n) of a sample n that
carries the suspension mark.

``irq_o`` is high in a cycle exactly when a bit of ``IRQ_STATUS`` and the
same bit of ``IRQ_ENABLE`` are both set at the start of that cycle.

Order rules
===========

Requests that meet on one resource resolve as follows:

- A sample that arrives in the access cycle of an accepted ``COMMIT`` keeps
  the old bank.
- A ``COMMIT`` whose access cycle is exactly 576 cycles after the previous
  accepted one is accepted, and one at 575 is refused.
- A window ending in the cycle of a ``WINDOW`` clear is discarded.
- A sticky bit set and cleared in the same cycle stays set.
- A staging write and an accepted ``COMMIT`` cannot meet, since APB carries
  one transfer at a time. A ``COMMIT`` copies the staging registers as
  written by every earlier transfer.
- A reset in mid-stream loses every sample inside, and the first sample
  after it is accepted in the sweep starting at R0 + 24 at the earliest.
