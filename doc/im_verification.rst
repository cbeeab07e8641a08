==============================================================
Brownbul-ACQ interference-mitigation front end: test plan
==============================================================

.. sectnum::

Testbench
=========

The front end is verified at the top level by one cocotb testbench. The
harness ``bba_im_tb_top`` instantiates ``bba_im_top`` and drives its ports
from a sample player, in which every sample has its own port cycle, and an
APB4 master, in which every transfer can have its own access cycle. It
captures every output sample, every completed transfer and every change of
``irq_o`` with its cycle. The environment feeds the same arrivals and
transfers to the bit-exact model in cycle order and compares every output
sample, read, PSLVERR and interrupt edge with it. Every expected value comes
from the models of section 2, from the specification's rules or from theory,
never from the design.

The simulator of the tool flow runs each test module as
``make test-im-<module>`` with every bound checker on and every register of
``bba_im_top`` starting from a random state drawn from the seed.

The parts of the testbench are listed below.

==================================== ==========================================
Part                                 Function
==================================== ==========================================
``dv/im_tb/bba_im_tb_top.sv``        harness: clock, reset at programmed
                                     cycles, sample player, APB master with
                                     access cycles, output and interrupt
                                     capture, port rules
``dv/im_tb/bba_im_env.py``           reset epochs with one model each, queues
                                     of arrivals and transfers, and the
                                     comparison with the model
``dv/model/bba_im_stimulus.py``      signal generator, arrival patterns,
                                     register words, the ingress and lockout
                                     rules, and the measurements
==================================== ==========================================

Models and signal generator
===========================

The bit-exact model ``dv/model/bba_im_model.py`` is written from the
interface specification alone. Besides the port behaviour it keeps one record
per accepted sample (sweep and output cycle, bank, blanker flags and floor,
each stage's output, zero and engagement, requantizer input, output and gain)
and one entry per monitor window, and the tests measure their targets on
these records. Every port output of the design equals the model's, so a
figure measured on the output of a passing test holds for the design. A figure
measured inside, such as a tone at a stage output or a zero, is the model's
for the same input, and the design agrees with it only as far as the outputs
show. The float
model ``dv/model/bba_im_float_model.py`` runs the blanker and the notch
stages in double precision.

The signal generator makes, from a seed:

- a BPSK signal at 2.046 Mcps with a random code of 127 to 1,023 chips, at a
  stated C/N0, carrier offset and code phase;
- complex Gaussian noise of a stated deviation per part, with steps in its
  level;
- CW tones at a stated power above the noise and offset from the carrier;
- DME-like pulse pairs (Gaussian, 3.5 us wide at half amplitude, 12 us
  apart) at a stated mean rate and peak power, and rectangular pulses;
- steps in the power of the whole input;
- arrivals at one sample per 24 cycles, jittered within each 24-cycle slot,
  in bursts of consecutive cycles up to and past the FIFO depth, and stopped
  and restarted.

The input is rounded half up and clipped to 12 bits. The generator keeps
each clean component, so a test can leave one out and run the model again on
the same noise. Post-correlation SNR is measured by correlating the 4-bit
output with the known code and carrier over 1 ms blocks. The noise power of
a block is taken from 32 correlations with shifted copies of the code, and a
loss is the ratio of the SNR of a run to that of a paired run on the same
noise and signal without the interference. ``make model-test`` runs the
generator's own checks against closed forms: tone power and phase, the
post-correlation SNR against C/N0 times 1 ms, the pulse shape and rate,
rounding and clipping, the arrival patterns and the register words, and the
FIFO rule of the generator against the model.

Top-level tests
===============

The test modules are listed below with the rows of the design review that
each covers. Every output sample, read and interrupt edge of every test is
compared with the model.

============ ================================================================ ==========
Module       Content                                                          Review
============ ================================================================ ==========
pass         reset defaults with the AGC on, random manual gains, bunched
             input up to the FIFO depth and FIFO overflow
regs         reset values, refused transfers, strobes and reserved bits,
             every interrupt event with W1C
reset        reset alone in mid-stream, a long reset with a transfer held,
             two resets in a row and an access in the first cycle after
stream       input stopped in mid-stream with commits in the stop, and
             arrivals in every cycle of the sweep                              IM-2
windows      published and missed windows and a WINDOW clear in the
             publishing cycle
lockout      commits 575 and 576 cycles apart under a FIFO backlog, commits
             meeting arrivals, restart sets                                    IM-3
tone         one tone 40 dB above the noise at +2.5 and -4.75 MHz, stage 0
             in AUTO from z = 0, ON from a zero seeded on a tone at +1.2 MHz,
             and noise with every function on and no tone
tones        two tones 35 dB above the noise on two stages, and four tones
             from 38 to 29 dB on four stages, against the response of the
             stages' zeros
pulses       a tone held by stage 0 across DME pairs with pre 15 and post
             400, and with no pre-window and post 40, blanked samples zero at
             every stage, blank flags against the window rule, and DME pairs
             in noise                                                          IM-1
blanker      T = 4 and f = 4 against the float blanker, the false-blanking
             rate at T = 6 and 8 with f = 8, absolute mode with exceeding
             checked as P > A and the monitor counts, a 20 dB noise step
             through a suspension and back, and blanking off with the floor
             running                                                           IM-4, IM-5
limits       full-scale tones through four ON stages at b = 2 and b = 8,
             full-scale noise, zeros seeded on the unit circle with the
             inward move and the range check at the circle, and steps,
             averages and ratios at their bounds
agc          a 20 dB fall in input power at the reset AGC settings, the gain
             held at GAIN_MAX and GAIN_MIN with the status, sticky bit and
             interrupt, manual gains against the rounding formula, and AGC
             restarts
events       commits 574 to 577 cycles apart with three samples waiting,
             clears and a commit in the output cycle of a window's last
             sample, W lowered under a running count, a restart in the
             output cycle of an engagement, blanking turned off in the
             arrival cycle of a pulse and changed where a pulse starts, and
             bunched, stopped and jittered input against the FIFO rule         IM-2, IM-3
random       random settings, staging writes with random strobes, refused
             writes, commits inside and outside the lockout, reads of every
             register and arrival patterns of every kind, on three seeds
mutants      four stages in AUTO on all-zero input past the warm count,       L-1
             stage 0 ON with its zero seeded at 0.999 of the unit circle on a
             full-scale tone at -1.2 MHz, and AGC windows ending with the
             level count on target, at the reset gain and at a reloaded gain
             above GAIN_MAX
extremes     blanking at f = 16 and a run limit of 2^16 on a tone with a       IM-4
             pulse at full scale, the monitor sums at full-scale input with
             the output saturated, the notch averages with a full-scale tone
             raised by three stages and held by a fourth at b = 8, and the
             AGC stepping up to its highest gain
============ ================================================================ ==========

The mutants module holds the cases added for rows of the front end mutant
table that survived the other modules, and for the two places that the
coverage run did not reach (see Cover points).

Besides the comparison with the model, each scenario module checks what it is
about against a rule or figure of its own, as listed below.

============ ================================================================
Module       Own checks
============ ================================================================
tone         engagement within 4,096 samples, the tone at least 30 dB down at
             the stage output and at the output port, the zero within 10 kHz
             of the tone, and at the
             heavy size a post-correlation loss of at most 2 dB against the
             run without the tone and above 8 dB with the stages OFF. With no
             tone no stage engages, and at the heavy size the loss against
             the unquantized input is at most 0.2 dB
tones        every stage engaged, one zero within 10 kHz of each tone, each
             tone at the last stage within 1 dB of the averaged response of
             the first-order notches at the stages' zeros and no stronger at
             the output port, and at the heavy size a loss of at most 3 dB
pulses       blank flags equal to those rebuilt from the exceeding samples by
             the pre- and post-window rule, one pulse start per run, the tone
             at least 30 dB down at the stage output and at the output port in
             the 256 samples after every run, the float
             stage on the same blank flags as well, a float stage fed zeros
             instead leaking the tone, and at least 99% of the pulse energy
             blanked in noise
blanker      exceeding counts within Poisson bounds of the float blanker, at
             the heavy size the false-blanking rate within 20% of e^-T, the
             suspension at exactly 2^l samples blanked at entry, lasting 4 x
             2^f samples at least and ending on a sample that does not
             exceed, and MON_FLOOR at the noise power
limits       zeros inside the unit circle, stage outputs inside 18 bits, and
             inward moves seen as z - fdiv(z, 2^16)
agc          settling within 0.5 dB of the steady level inside 2^18 samples,
             the steady level at 2.83 output steps per part, the limits held,
             and every manual output against the rounding formula
events       bank tags and accepted commits against the lockout rule, window
             ends and publish flags, CHANGE set and cleared in one cycle
random       sweeps and losses against the FIFO rule, latency of 416 cycles,
             the lockout and bank tags, and blanked samples leaving as zero
mutants      no engagement, engaged bit or CHANGE interrupt on equal averages,
             the adaptation term beyond 27 bits in both directions and the z
             candidate saturated in a replay of the model's stage, the gain
             unchanged at every window end on target, and GAIN_MAX,
             STATUS.AGC_LIMIT and IRQ_STATUS.AGC_LIMIT applied after a reload
extremes     the run at entry, the suspension from the sample after the
             2^l-th and its end on the first sample that does not exceed
             after 4 x 2^f, MON_BLANKED, MON_PULSES and MON_SUSPENSIONS of
             every window against the blank flags, STATUS.SUSPENDED,
             IRQ_STATUS.SUSPENSION and irq_o rising at O + 1 of the
             suspension's first sample, and at the heavy size stage 0 at
             t = 16 engaging when its warm count reaches 4 x 2^16. Input power
             and clip sums of every window from the input parts, and with
             the stages OFF the requantizer and output sums as well. The
             gain reaching M = 0xFFFF, G = 0 by the step rule, with no limit
             flag, sticky bit or interrupt
============ ================================================================

Sizes and results
=================

The CI size of every scenario module runs in under two and a half minutes on
the simulator. The statistical runs are repeated at a heavy size, set by
``BBA_IM_HEAVY=1`` in the environment of ``make test-im-<module>``, which CI
does not run. The results of the CI size are listed below, each with the run
time of the module on the simulator with seed 1, on a machine shared with
other runs. Seed 2 passes as well.

============ ===== ======== ==================================================
Module       Tests Run time Measured
============ ===== ======== ==================================================
tone         4     90 s     engaged after sample 1,023, the tone 60.6 to
                            61.4 dB down, no engagement with no tone
tones        2     73 s     all stages engaged after sample 1,023, zeros
                            within 81 Hz, tones 50 to 58 dB down and within
                            0.3 dB of the notch responses
pulses       3     68 s     tone at least 41.7 dB down after every run
                            (float stage 41.8 dB, 12 dB if fed zeros),
                            100.00% of the pulse energy blanked
blanker      6     82 s     3.6% exceeding at T = 4 and f = 4 (float blanker
                            the same), suspension of 256 samples, MON_FLOOR
                            130 for a noise power of 128
limits       5     37 s     largest stage output part 2,650, inward moves on
                            every stage
agc          4     126 s    settled after 78,848 samples (76,624 by the step
                            size), steady output 11.9 dB (12.1 dB expected)
events       5     40 s     all rules met
random       3     49 s     about 6,900 outputs and 1,260 transfers per seed
mutants      3     9 s      term beyond 27 bits 96 times up and 61 times down,
                            z candidate saturated on 276 samples, no
                            engagement on zero input, gain held over 16
                            windows on target
extremes     4     61 s     a run of 5,032 samples at entry under l = 16 with
                            no suspension, a suspension under f = 16 held for
                            6,345 samples until f changed, MON_IN_POWER
                            0x2_0000_0000 at full scale, Aa of the last stage
                            5.2 x 10^11, highest gain from sample 3,199
============ ===== ======== ==================================================

The heavy sizes were run on the model alone, with the same checks, and give
the figures below. The heavy sizes of the tone, tones and pulses modules were
also run on the design, in 44, 14 and 11 minutes, bit-exact with the model
and so with the same figures. The table dates from the design before the
rounded subtracted term of the notch stages, and the two-tone row from the
design before that rounding but after the stages took the bank's output.
The tone and two-tone figures of the current design are given under
Performance targets.

============================================== ==============================
Figure                                         Heavy-size result
============================================== ==============================
one tone, loss against no tone (16 ms)         0.25 dB and 0.20 dB
one tone, loss with the stages OFF             no correlation peak left
no interference, loss against unquantized      0.06 dB, 1.18% blanked, no
input (2^20 samples)                           engagement
false blanking at f = 8 (2^20 samples)         1.11 times e^-T at T = 6, 1.01
                                               at T = 8
two tones, loss against no tones (16 ms)       0.24 dB, bound 3 dB
DME pairs at 2,700 per second, energy blanked  99.999%
DME pairs, loss against no pulses (16 ms)      0.44 dB
exceeding at T = 4 and f = 4 (2^20 samples)    3.69%, float blanker the same
noise step, exceeding after recovery           870 of 261,376, float blanker
                                               the same
AGC, settling after a 20 dB fall               152,576 samples, bound 2^18
============================================== ==============================

Performance targets
===================

The performance targets of the block are measured on the bit-exact model at
full size by ``make model-targets-im``, and ``make model-test`` runs the same
scenarios at a reduced size. Each target is also repeated on the design by a
module ``test_im_heavy_<name>``, which ``make test-im`` runs at a default
size and ``make test-heavy-im`` (or ``make test-heavy-im-<name>``) at its
heavy size. A repeat compares every output, read and interrupt edge with the
model as every module does. Its port figures (output cycles, output level and
post-correlation SNR) are measured on the design's own outputs, and its
figures from inside the block (engagement, zeros, stage outputs, blank and
exceeding flags) are the model's for the same input.

Unless stated otherwise, a scenario has complex noise of 8 LSB per part, a
BPSK signal at 45 dB-Hz with a random code of 1,023 chips, and the reset
settings with the AGC in automatic mode and its gain loaded at 2.83 divided
by the noise deviation. Blanking, where it is used, is turned on after 8,192
samples, once the floor has run for eight time constants. Post-correlation
SNR is taken over the 1 ms blocks after the first millisecond, and a loss is
the ratio to a paired run on the same noise and signal with the interference
left out (for no interference, to the unquantized input). The scenarios of
the full size are listed below.

================ ============================================================
Target           Full-size scenario on the model
================ ============================================================
stream           262,144 samples in bursts of four in consecutive cycles, one
                 burst every four sweeps, with the four stages in AUTO
no interference  the blanker on and the four stages in AUTO, four seeds of
                 2^20 samples
one tone         CW 40 dB above the noise at -6, -3.5, -1, +1, +3.5 and
                 +6 MHz, 32 ms each, stage 0 in AUTO from z = 0, the tone
                 measured at the stage output over the second half of the
                 run, and the same run with stage 0 OFF
two tones        two CW 35 dB above the noise, 32 ms each, stages 0 and 1 in
                 AUTO, at -1.75 and +1.5, +2 and +3, -5.5 and +4, and -2.5
                 and +1.25 MHz in both orders, each stage engaged for good
                 within the first millisecond
false blanking   noise of 20 LSB per part alone, through the blanker of the
                 bit-exact model alone with one sample per sweep, because
                 the whole model takes about five minutes per 10^7 samples.
                 Blanking goes on after 16 x 2^f samples, and 10^7 samples
                 follow at T = 6, 7 and 8 with f = 8, and at T = 6 and 8
                 with f = 12. Samples in a suspension are not counted
pulses           DME pairs 40 dB above the noise at 2,700 pairs per second
                 from the first millisecond, 32 ms, in relative mode with pre
                 4 and post 64. The same over a tone 40 dB above the noise at
                 +2 MHz held by stage 0, in absolute mode at the tone's crest
                 plus six noise deviations with pre 15 and post 64, because
                 a relative floor would sit on the tone's power
noise step       noise of 16 LSB per part rising by 20 dB, 2^17 samples
                 before and 2^19 after, at T = 6, f = 8 and a run limit of
                 2^8, and at the reset T = 8, f = 10 and 2^12. The blanked
                 fraction from the run limit plus 8 x 2^f samples after the
                 step is compared with a run on the same noise at the higher
                 level throughout
AGC              the whole input falling by 20 dB from 160 LSB per part, and
                 rising by 20 dB from 16 LSB, 32,768 samples before the step
                 and 327,680 after, at the reset AGC settings
================ ============================================================

The output level of the AGC target is the output power over eight AGC
windows (8,192 samples), and its steady level is the mean over the last
eighth of the run. Over a single window of 1,024 samples the level scatters
by about 0.23 dB in steady state, so single windows still leave the 0.5 dB
band at 305,152 samples after the fall although the gain has settled by
about 74,000.

The results are listed below. The figure is that of ``make model-targets-im``,
and the repeat on the design is named beside it.

===================== ======================================== ========================== ======
Target                Figure                                   Make target                Result
===================== ======================================== ========================== ======
stream                262,144 outputs for 262,144 samples, up  ``model-targets-im``       met
                      to four waiting, none lost, every output ``test-heavy-im-stream``
                      416 cycles after its sweep and at the
                      cycle of the FIFO rule
no interference       no stage engaged in 4 x 2^20 samples,    ``model-targets-im``       met
                      1.23% blanked                            ``test-heavy-im-quiet``
no interference, loss 0.11 dB over 252 ms, bound 0.2 dB        ``model-targets-im``       met
                                                               ``test-heavy-im-quiet``
one tone, engagement  engaged after sample 1,023 at every      ``model-targets-im``       met
                      offset and held, bound 4,096             ``test-heavy-im-tone``
one tone, suppression 60.7 to 60.8 dB down at the stage output ``model-targets-im``       met
                      (60.9 to 61.0 dB at the port), zeros     ``test-heavy-im-tone``
                      within 49 Hz, bound 30 dB
one tone, loss        -0.07 to 0.23 dB over 31 ms, bound 2 dB  ``model-targets-im``       met
                                                               ``test-heavy-im-tone``
one tone, stages OFF  13.9 to 24.2 dB, and no correlation peak ``model-targets-im``       met
                      left at -6 and -1 MHz, bound above 8 dB  ``test-heavy-im-tone``
two tones, stages     both stages engaged for good by sample   ``model-targets-im``       met
                      3,092 in every pair, zeros within 0.07   ``test-heavy-im-tone``
                      kHz of their tones, bound 10 kHz
two tones, loss       0.16, 0.14 and 0.11 dB at -1.75 and      ``model-targets-im``       met
                      +1.5, +2 and +3, -5.5 and +4 MHz, 0.29   ``test-heavy-im-tone``
                      dB at -2.5 and +1.25 MHz, and 0.23 dB in
                      the reverse order. On the design
                      0.22 dB at -2.5 and +1.25 MHz (seed 6,
                      15 ms). Bound 3 dB
false blanking        1.149, 1.102 and 1.105 times e^-T at T = ``model-targets-im``       met
                      6, 7 and 8 with f = 8, and 1.099 and     ``test-heavy-im-blanking``
                      1.037 at T = 6 and 8 with f = 12, over
                      10^7 samples each, bound 20%
pulses, energy        99.999% of the pulse energy blanked      ``model-targets-im``       met
                      (9.00% of the samples), over the tone    ``test-heavy-im-pulses``
                      99.997% (6.34%), bound 99%
pulses, loss          0.31 dB, over the tone 0.28 dB, bound 1  ``model-targets-im``       met
                      dB                                       ``test-heavy-im-pulses``
noise step            one suspension at each setting, and from ``model-targets-im``       met
                      the run limit plus 8 x 2^f samples after ``test-heavy-im-blanking``
                      the step the blanked fraction equals
                      that of the steady run (9.445% and
                      1.152%)
AGC                   within 0.5 dB after 73,728 samples after ``model-targets-im``       met
                      the fall and after the rise, steady      ``test-heavy-im-agc``
                      12.03 and 12.00 dB, bound 2^18
===================== ======================================== ========================== ======

The two-tone loss depends on the seed, because a residual tone costs as much
as the code's spectrum at its frequency, so the pairs of the target were
also run on the model at full size with seeds 3 to 8, in both orders. Every
one of these 48 runs meets the target, with losses of -0.02 to 0.34 dB, both
stages engaged for good by sample 3,099 and zeros within 0.21 kHz. Both
tones are about 56 dB down at the last stage, and two fixed notches on the
tones cost at most 0.12 dB. The subtracted term rnd(p, b) is rounded to
nearest, so an engaged stage leaves no DC offset at the bank's output. With
the term rounded down, every engaged stage added about 0.5 LSB to each part,
which after the carrier is removed falls on the strongest lines of the
code's spectrum. In the run at -2.5 and +1.25 MHz with seed 8 over 16 ms the
loss is 0.12 dB, against 0.97 dB with the term rounded down and 0.14 dB on
the float model. With the term rounded down the 48 runs lost 0.08 to 1.11
dB.

The repeats on the design are listed below with their sizes and results on
seed 1, on a machine shared with other runs. At the default size the AGC
window is 2^6, so the settling bound scales to 2^14 samples, the pairs of
the pulse run come at 8,000 per second, and the false-blanking bound widens
to four standard deviations of the expected count. The default size holds no
loss figure, since a loss needs whole milliseconds after the first.

======== ================ ================== ================ ===================
Module   Default size     Default result     Heavy size       Heavy result
======== ================ ================== ================ ===================
stream   4,096 samples    14 s, met          65,536 samples   2 min, none lost,
                                                              every output at its
                                                              cycle, met
quiet    16,384 samples   34 s, no           2^20 samples     30 min, no
                          engagement, met                     engagement, loss
                                                              0.13 dB over 63 ms,
                                                              met
tone     8,192 samples    54 s, engaged      16 ms per run    17 min, one tone
         per tone run     after sample                        met with a loss of
                          1,023, tone 60.6                    0.01 dB and no peak
                          dB down, zeros                      left with the stage
                          within 0.18 kHz,                    OFF, two tones met
                          met                                 with a loss of 0.22
                                                              dB
blanking 12,288 samples,  46 s, 1.248 times  2^20 samples,    31 min, 1.157 times
         step at f = 6    e^-T (bound        step at f = 8    e^-T, step ratio
                          72.5%), step ratio                  1.000, met
                          1.000, met
pulses   16,384 and 8,192 40 s, 99.999% of   16 ms per run    13 min, 99.999% and
         samples          the energy blanked                  99.998% blanked,
                          in both runs, met                   loss 0.31 and 0.35
                                                              dB, met
agc      4,096 + 20,480   87 s, settled      32,768 + 327,680 21 min, settled
         samples, window  after 4,096        samples          after 73,728
         2^6              samples (bound                      samples after the
                          16,384), met                        fall and after the
                                                              rise, met
======== ================ ================== ================ ===================

Extremes
========

The extremes module runs in ``make test-im`` at its CI size and in
``make test-heavy-im`` (or ``make test-heavy-im-extremes``) at its heavy
size. Its scenes are listed below.

============== ==============================================================
Test           Scene
============== ==============================================================
blanker        noise of 8 LSB per part and a tone 30 dB above it at +1.7 MHz,
               the floor settled at f = 8 with blanking off, then blanking at
               f = 16 and l = 16 (pre 2, post 32, T = 8), and a pulse of
               amplitude 1,800 at -2.9 MHz. Stage 0 is in AUTO at t = 16, the
               AGC counts parts of magnitude 1 or more over windows of 2^16
               against the target 0xFFFF, and the monitor window is 2^12 (CI)
               or 2^16 (heavy), every window read and cleared. At the CI size
               a pulse of 5,000 samples stays under the run limit, then l = 8
               starts a suspension that f = 16 holds for 6,000 samples until
               f = 4 is committed. At the heavy size the pulse lasts 70,000
               samples
monitor        full-scale input with the largest manual gain, every part of
               every window read: -2,048 on both parts, full-scale values of
               alternating sign (CI only), and a clipped tone at +2 MHz
               through four ON stages at b = 2 whose zeros sit opposite the
               tone. Windows of 2^10 (CI) or 2^16 (heavy)
averages       a tone of amplitude 2,047 at +2 MHz raised by three ON stages at
               b = 2 and held by stage 3 at b = 8 with its zero on the tone,
               t = 4 and ratios of 0xFFFF, every stage's snapshot read per
               window of 2^10, 4,096 samples at both sizes
ceiling        noise of 1 LSB per part, AGC windows of 2^6 with step 2^-2,
               level 7, target 0xFFFF and GAIN_MAX at M = 0xFFFF, G = 0
============== ==============================================================

The results of seed 1 at the heavy size are listed below, with the run time of
each test on a machine shared with other runs. The module takes about
14 minutes.

============ ======== =======================================================
Test         Run time Result
============ ======== =======================================================
blanker      10 min   a run of 65,536 samples blanked at entry from the
                      pulse's first sample, the suspension from the next
                      sample for exactly 4 x 2^16 = 262,144 samples, 65,538
                      samples blanked (two by the pre-window) in one pulse,
                      one suspension, the interrupt at O + 1 of its first
                      sample, and stage 0 engaged at the sample that brought
                      its warm count to 4 x 2^16, met
monitor      3.5 min  MON_IN_POWER and MON_RQ_POWER 0x80_0000_0000 (2^39) and
                      MON_OUT_POWER 6,422,528 at -2,048 on both parts, and the
                      stages raising the tone's power 4.46 dB over the first
                      1,024 samples, met
averages     8 s      Aa of stage 3 at 5.2 x 10^11, met
ceiling      12 s     M = 0xFFFF, G = 0 from sample 3,199 and held, no limit
                      reported, met
============ ======== =======================================================

Cover points
============

The cover points are SystemVerilog cover properties in
``dv/coverage/bba_im_cover.sv``, bound into ``bba_im_top`` by
``dv/coverage/bba_im_cover_bind.sv`` and disabled in the internal reset.
``make coverage-im`` builds the harness once under Verilator with line,
branch and user coverage, runs every module of ``make test-im`` but the
target repeats on seed 1, merges the data and fails when the
lines or branches of ``rtl/im/``, the input FIFO and the reset synchronizer
fall below 90%, when a cover point is not hit or when a run fails. Every
exclusion and its reason is kept in ``dv/coverage/im_exclusions.txt``.

Results
-------

The line and branch figures of the run in ``make ci`` on a clean clone are
listed below by unit. No line or branch is excluded.

============================= =================== ===============
Unit                          Lines               Branches
============================= =================== ===============
ingress                       45/45               22/22
pulse blanker                 132/132             57/57
notch bank                    335/335             149/149
requantizer and AGC           175/175             99/99
monitor                       61/61               18/18
control and registers         254/254             66/66
FIFO, reset synchronizer and  30/30               21/21
APB package
total                         1,032/1,032 (100%)  432/432 (100%)
============================= =================== ===============

The run takes every module of ``make test-im`` but the target repeats, the
mutants module included. The mutants module
reaches the two places that the scenario modules leave out: the 27-bit clamp
of fdiv(2g, 2^s) in both directions, which needs a large g while the average
Aa is still small, and an AGC window end with the level count exactly on
target, which leaves the gain unchanged.

Cover points and modules
------------------------

The cover points are listed below with the scenario module that reaches
each, which hit it in the run, and the number of cycles in which the property
held over all modules.

================================================== =================================== ============== =========
Cover point                                        Property                            Module              Hits
================================================== =================================== ============== =========
sample lost with four waiting                      ``cover_sample_lost``               events, random     4,275
burst of four in consecutive cycles, none lost     ``cover_burst_of_four_kept``        events             1,045
empty sweep between two accepted samples           ``cover_empty_sweep_between``       events, random       852
window ended by a lowered W                        ``cover_window_ended_by_lowered_w`` events                13
input clip                                         ``cover_input_clip``                limits             6,262
COMMIT refused 574 cycles after an accepted        ``cover_commit_refused_574``        events                43
COMMIT refused 575 cycles after an accepted        ``cover_commit_refused_575``        events                30
COMMIT accepted exactly 576 cycles after           ``cover_commit_accepted_576``       events                45
sample arriving in the access cycle of a COMMIT    ``cover_sample_at_commit``          events                38
commit with a stage restart                        ``cover_commit_restart_stage``      lockout              201
commit with an AGC restart                         ``cover_commit_restart_agc``        agc                  107
unmapped transfer refused                          ``cover_refused_unmapped``          regs                 909
write to a read-only register refused              ``cover_refused_read_only``         regs                 173
staging write out of range refused                 ``cover_refused_range``             regs                 473
window published                                   ``cover_window_published``          events                35
window missed                                      ``cover_window_missed``             events                20
WINDOW cleared in the output cycle of a window end ``cover_window_clear_at_end``       events                 3
sticky bit set and cleared in one cycle            ``cover_sticky_set_and_clear``      events                 7
sample exceeding in relative mode                  ``cover_exceed_relative``           blanker           12,206
sample exceeding in absolute mode                  ``cover_exceed_absolute``           blanker            9,359
pre-window marking across an empty sweep           ``cover_pre_mark_across_empty``     random               264
post-window extended by a later exceeding sample   ``cover_post_extended``             pulses            10,580
run limit reached, suspension started              ``cover_suspension_start``          blanker                7
suspension ended after 4 x 2^f samples             ``cover_suspension_end``            blanker                6
sample through a stage in OFF                      ``cover_stage_mode_off``            tone           1,104,005
sample through a stage in ON                       ``cover_stage_mode_on``             tone             130,468
sample through a stage in AUTO                     ``cover_stage_mode_auto``           tone             366,423
blanked sample held in an ON or AUTO stage         ``cover_blank_held_in_stage``       pulses            26,942
zero candidate outside the circle, inward move     ``cover_zero_inward_move``          limits            36,377
engagement in AUTO                                 ``cover_engage_auto``               tone                 133
engagement in ON                                   ``cover_engage_on``                 tone                  44
release in AUTO                                    ``cover_release_auto``              random               112
restart of an engaged stage                        ``cover_restart_engaged``           events                 8
all four stages engaged                            ``cover_four_stages_engaged``       tones            348,945
AGC step up                                        ``cover_agc_step_up``               agc                  204
AGC step down                                      ``cover_agc_step_down``             agc                  392
AGC step held at GAIN_MAX                          ``cover_agc_held_at_max``           agc                   34
AGC step held at GAIN_MIN                          ``cover_agc_held_at_min``           agc                   26
sample in manual gain                              ``cover_agc_manual_sample``         agc               11,501
output clip                                        ``cover_output_clip``               limits           142,293
================================================== =================================== ============== =========

Chain test
==========

The harness ``dv/chain_tb/bba_chain_tb_top.sv`` holds the front end harness
and the acquisition engine ``bba_top``. The front end's ``sample_valid_o``,
``sample_i_o`` and ``sample_q_o`` are wired to the engine's
``sample_valid_i``, ``sample_i_i`` and ``sample_q_i``, and both blocks share
the clock and the reset. The front end keeps its own sample player, APB
master, capture and model comparison. The engine gets a second APB master,
driven by the engine's environment, and a result stream sink that is always
ready. ``make test-chain-tone`` runs the module ``test_chain_tone`` in about
a minute as part of ``make test``, with the front end starting from a
random state drawn from the seed and the engine from unknown values.

The same input is played twice, once with every notch stage in AUTO and once
with every stage OFF, each run after its own reset. The scene and the job
are listed below.

================== =========================================================
Item               Setting
================== =========================================================
noise              8 LSB per part at the 12-bit input
tone               CW 40 dB above the noise at +2.5 MHz
signal             BPSK at 58 dB-Hz with the slot's random code of 255
                   chips, at -3 bins (-95.9 kHz) and a code phase of 37
                   chips at sample 0
front end          reset settings with the four stages in AUTO or OFF and
                   the AGC in automatic mode, its gain loaded at 2.83 / 8 by
                   an AGC restart
job                timed at sample 4,096, M = 32, L = 16, K = 2, threshold
                   for a false-alarm rate of 10^-3, window that puts the
                   signal at hypothesis 100 and so in cell (100, 13)
================== =========================================================

The signal is 13 dB stronger than in the front end's targets because a dwell
of 1,024 samples must find it with margin. Every output sample, read and
interrupt edge of the front end is compared with its model. The engine's
report must equal, bit for bit, the report of the engine's fixed-point model
run on the front end model's output from sample 4,096. The engine's sample
count must equal the number of front end outputs, and the report must
arrive within 14,000 cycles of the job's last sample. With the stages in
AUTO a stage must engage before the job starts and the report must show a
detection with its peak in cell (100, 13). With the stages OFF no stage may
engage and the report must not show a detection in that cell.

The results of seed 1 are listed below. Seed 2 gave the same reports on the
design before the rounded subtracted term of the notch stages. The
value of the signal cell comes from the model's final map, since the report
carries only the peak, the second peak and the peak's neighborhood.

======== ============ ========== ====== ===== ====== ========= ===========
Stages   First        Peak cell  Peak   Floor Detect Crossings Signal cell
         engagement
======== ============ ========== ====== ===== ====== ========= ===========
AUTO     sample 1,023 (100, 13)  2,856  215   1      9         2,856
OFF      none         (305, 10)  2,762  447   1      16        294
======== ============ ========== ====== ===== ====== ========= ===========

With the stages OFF the tone, spread by the code wipe-off, lifts cells far
from the signal over the threshold, while the signal cell stays below the
floor. Both reports arrived 6,641 cycles after the job's last sample.

``make test-heavy-chain``, which ``make test-heavy`` runs, repeats the chained
test on three more scenes with both blocks starting from a random state drawn
from the seed. The tone moves to -3.7 and +1.3 MHz at the same signal level,
and the CI case's tone at +2.5 MHz is played under a signal at 48 dB-Hz, for
which the job takes K = 64 blocks with its threshold for that K. Each scene
runs with the stages in AUTO and OFF. Every front end output, read and
interrupt edge is compared with the front end model, and every report with
the engine's model on the front end model's output, as in the CI case. With
the stages in AUTO a stage must engage before the job, and the job must find
the signal in cell (100, 13) exactly when the two models find it in the same
scene without the tone, which they must. With the stages OFF no stage may
engage and the job must not find the signal in that cell.

The results of seed 1 are listed below. The module took 12 minutes, of which
each 48 dB-Hz run took about 5.

============= ====== ============ ========== ====== ====== ====== ========= ===========
Scene         Stages First        Peak cell  Peak   Floor  Detect Crossings Signal cell
                     engagement
============= ====== ============ ========== ====== ====== ====== ========= ===========
-3.7 MHz,     AUTO   sample 1,023 (100, 13)  9,799  741    1      6         9,799
58 dB-Hz      OFF    none         (155, 5)   4,709  911    1      1         557
+1.3 MHz,     AUTO   sample 1,023 (100, 13)  2,368  189    1      7         2,368
58 dB-Hz      OFF    none         (3, 6)     2,991  457    1      13        391
+2.5 MHz,     AUTO   sample 1,023 (100, 13)  16,302 6,475  1      12        16,302
48 dB-Hz      OFF    none         (249, 10)  40,778 14,184 1      983       10,576
============= ====== ============ ========== ====== ====== ====== ========= ===========

In every AUTO run the models without the tone also peak in cell (100, 13) and
detect. Every report arrived 6,641 cycles after the job's last sample.

Not covered
===========

The false-blanking target is measured over 10^7 samples on the model's
blanker alone, and the design repeats it over 2^20 samples. The
post-correlation losses need whole milliseconds after the engagement, so
they are measured only at the heavy sizes. The run limit of 2^16 and the
suspension of 4 x 2^16 samples at f = 16 are reached at the heavy size of the
extremes module only, and the CI size shows a suspension under f = 16 for
6,345 samples.

``SAMPLE_COUNT`` and ``MISSED_COUNT`` wrap after 2^32 events, about
10^11 cycles, which no simulation reaches. Their wrap and the reads across it
are proved formally (see the front end's formal proofs, Count wrap).

No monitor sum can saturate, since each register is wide enough for the
largest window of 2^24 samples. The figures are listed below.

=================== ===================================== ===============
Register            Largest sum over 2^24 samples         Width
=================== ===================================== ===============
``MON_IN_POWER``    2^24 x 2^23 = 2^47                    48 bits
``MON_RQ_POWER``    2^24 x 2 x (2^17)^2 = 2^59            64 bits
``MON_OUT_POWER``   2^24 x 98 = 1,644,167,168             32 bits
``MON_IN_CLIPS``    2^25 (so ``MON_OUT_CLIPS`` too)       32 bits
``MON_LOST``        24 x 2^24 = 402,653,184               32 bits
=================== ===================================== ===============

The snapshot averages ``MON_AVG_X`` and ``MON_AVG_Y`` saturate at
2^32 - 1, which the sizing bounds of the stages keep out of reach. The input
of stage 3 is below 23,176 and its output below 46,400 in magnitude, so no
integer average exceeds 2.16 x 10^9. The extremes module therefore reads the
sums at full scale with windows of 2^10 and 2^16, where ``MON_IN_POWER``
carries into its upper word, rather than at saturation. A window of 2^24
samples would take about 8 hours on the simulator.

The AGC's lowest gain, where a down step at G = 31 holds M = 0x8000, is not
reached. A down step at G = 31 with M below 43,691 (step 2^-2) needs an
output part of magnitude 1 at least, so a requantizer input part of at least
24,576. That is twelve times the full-scale input, and the largest part seen
through four stages is 4,759. The highest gain, M = 0xFFFF at G = 0, is
reached by the extremes module.
