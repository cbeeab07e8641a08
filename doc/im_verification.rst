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
============ ================================================================ ==========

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
tone         4     90 s     engaged after sample 1,023, the tone 61 dB down,
                            zero within 25 Hz, no engagement with no tone
tones        2     66 s     all stages engaged after sample 1,023, zeros
                            within 2.1 kHz, tones 29 to 54 dB down and within
                            0.1 dB of the notch responses
pulses       3     68 s     tone at least 44 dB down after every run (float
                            stage 42 dB, 12 dB if fed zeros), 100.00% of the
                            pulse energy blanked
blanker      6     82 s     3.6% exceeding at T = 4 and f = 4 (float blanker
                            the same), suspension of 256 samples, MON_FLOOR
                            130 for a noise power of 128
limits       5     37 s     largest stage output part 2,650, inward moves on
                            every stage
agc          4     126 s    settled after 78,848 samples (76,624 by the step
                            size), steady output 11.9 dB (12.1 dB expected)
events       5     40 s     all rules met
random       3     49 s     about 6,900 outputs and 1,260 transfers per seed
============ ===== ======== ==================================================

The heavy sizes were run on the model alone, with the same checks, and give
the figures below. The heavy sizes of the tone module (its first three
tests), the tones module and the pulses module were also run on the design,
in 16, 14 and 11 minutes, bit-exact with the model and so with the same
figures.

============================================== ==============================
Figure                                         Heavy-size result
============================================== ==============================
one tone, loss against no tone (16 ms)         0.25 dB and 0.20 dB
one tone, loss with the stages OFF             no correlation peak left
no interference, loss against unquantized      0.12 dB, 1.25% blanked, no
input (2^20 samples)                           engagement
false blanking at f = 8 (2^20 samples)         1.11 times e^-T at T = 6, 1.01
                                               at T = 8
two tones, loss against no tones (16 ms)       2.86 dB, bound 3 dB
DME pairs at 2,700 per second, energy blanked  99.999%
DME pairs, loss against no pulses (16 ms)      0.44 dB
exceeding at T = 4 and f = 4 (2^20 samples)    3.69%, float blanker the same
noise step, exceeding after recovery           870 of 261,376, float blanker
                                               the same
AGC, settling after a 20 dB fall               152,576 samples, bound 2^18
============================================== ==============================

Cover points
============

The cover points the block needs are listed below with the scenario module
that reaches each, as seen on the model's records of its run. They are not yet
written as cover properties.

===================================================== ===============
Cover point                                           Module
===================================================== ===============
sample lost with four waiting                         events, random
burst of four in consecutive cycles, none lost        events
empty sweep between two accepted samples              events, random
COMMIT refused 574 and 575 cycles after an accepted   events
COMMIT accepted exactly 576 cycles after              events
sample arriving in the access cycle of a COMMIT       events
window published, window missed                       events
WINDOW cleared in the output cycle of a window end    events
sticky bit set and cleared in one cycle               events
window ended by a lowered W                           events
sample exceeding in relative and in absolute mode     blanker
pre-window marking across an empty sweep              random
post-window extended by a later exceeding sample      pulses
run limit reached, suspension started                 blanker
suspension ended after 4 x 2^f samples                blanker
blanked sample held in an ON or AUTO stage            pulses
zero candidate outside the circle, inward move        limits
engagement in AUTO and in ON                          tone
release in AUTO                                       random
restart of an engaged stage                           events
AGC step up and step down                             agc
AGC step held at GAIN_MAX and at GAIN_MIN             agc
output clip, input clip                               limits
===================================================== ===============

Not covered
===========

The false-blanking target is stated over 10^7 samples, and the heavy size
runs 2^20, so it is checked at a tenth of its length. The post-correlation
losses need whole milliseconds after the engagement, so they are measured
only at the heavy size, which has been run on the model alone for every
module and on the design for the tone, tones and pulses modules. A run
limit of 2^16 and a floor time constant of 2^16, whose suspension lasts
4 x 2^16 samples, are not reached by any test. The chained test with the
acquisition engine and the synthesized netlist are not yet run.
