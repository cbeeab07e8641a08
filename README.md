# Brownbul-ACQ

Brownbul-ACQ is a family of GNSS receiver blocks in SystemVerilog that share
one 392.832 MHz clock and a live 16.368 Msps complex sample stream, so every
input sample gets a 24-cycle sweep. Each block is used alone, with its own
top, registers, specification and tests.

- The acquisition engine (`bba_top`) searches 384 code-phase hypotheses at
  half-chip spacing with a 16- or 32-point FFT Doppler search and noncoherent
  dwells of up to 64 segments, and reports each job on a 64-bit AXI4-Stream.
  The algorithm is the modified parallel frequency acquisition of *Parallel
  Frequency Acquisition Algorithm for BeiDou Software Receiver Based on
  Coherent Downsampling* (section 3). It is release 1.0: every feature is
  built, the ID register reports version 0x10, and both builds are placed and
  routed on ASAP7 at 392.832 MHz with their routed netlists proved equal to
  the RTL.
- The tracking channel bank (`bba_trk_top`) tracks up to 24 signals, each
  with its own carrier and code NCOs, early, prompt and late correlators and
  an FLL-assisted PLL and a DLL closed in hardware, with vector-tracking
  aiding and open-loop measurement. It is release 1.0: the ID register
  reports version 0x10, it is tested bit-exact against its model, and it is
  placed and routed on ASAP7 at 392.832 MHz with its routed netlist proved
  equal to the RTL.
- The interference-mitigation front end (`bba_im_top`) sits between the
  ADC and either of the other blocks. It blanks strong pulses, cancels up to
  four narrowband tones with adaptive notch filters and requantizes the
  12-bit input to the 4-bit I and Q that the other blocks take. It is
  release 1.0: the ID register reports version 0x10, it is tested bit-exact
  against its model and connected to the acquisition engine in a chained
  test, its performance targets are met, and it is placed and routed on
  ASAP7 at 392.832 MHz with both netlists proved equal to the RTL unit by
  unit.

# Acquisition engine

## Acquisition block diagram

```
 samples  +-----------+ 6b cplx +------------+ 16 x 24b/cyc +-------------+ 1 pt/cyc +---------+
 -------->| ingress   |-------->| correlator |------------->| corner turn |--------->| FFT     |
 4b I/Q   | FIFO, NCO |         | 16 x 24    |    dumps     | 2 buffers   |  frames  | R2^2SDF |
          | mixer     |         +------------+              +-------------+          +---------+
          +-----------+               ^ 16 chips/cycle                                    |
               ^ start rule     +-------------+                                           v
 APB4 ----> job sequencer ----> | code window |                        +--------------------------+
 AXI4-S <-- result FIFO  <----- | replica RAM |   report register <----| power, noncoherent map,  |
 irq    <-- registers           +-------------+                        | detector sweep           |
                                                                       +--------------------------+
```

## Acquisition features

- Code wipe-off against eight software-loaded replica codes of 127 to 2,046
  chips, with a 32-bit fractional code NCO and a window that wraps across the
  end of the code.
- Complex down-conversion by a 32-bit carrier NCO with Doppler-rate aiding and
  a quarter-wave sine table, mixed to 6-bit I and Q.
- Coherent downsampling by M = 32 to 511 in a 16 x 24 correlator bank, with
  secondary-code wipe-off at the dump.
- Ping-pong corner-turn memory with a block exponent per hypothesis.
- Radix-2^2 single-path delay feedback FFT of 16 or 32 points at one point
  per cycle.
- Noncoherent accumulation over K = 1 to 64 segments with per-row exponent
  alignment, a peak, a second peak outside the peak's 3 x 3 neighborhood, the
  cell mean as floor, an exact threshold test and the 3 x 3 neighborhood.
- An 8-entry job queue with timestamped or immediate starts, back-to-back
  dwells with no lost sample, abort by tag, OVERRUN recovery and one
  self-framing report per job in submission order.
- Three parameters of `bba_top` leave out secondary wipe-off
  (`SecondaryEnable`), Doppler-rate aiding (`DopplerRateEnable`) and the
  neighborhood report (`NeighborhoodEnable`). The default build has all three,
  and the stripped build with none is linted, elaborated and tested as well.

The ports, registers, report format and the bit-exact processing are
specified in `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, the design review in `doc/design_review.rst` and
the C register header is `include/bba_regs.h`.

## Acquisition measured results

Each figure names the target that measured it.

| Figure | Target | Result |
|---|---|---|
| report latency, L = 16 (bound 14,000 cycles) | `make test-top-jobs` | 6,641 cycles, 6,710 with bunched input |
| report latency, L = 32 | `make test-top-jobs` | 13,169 cycles, 13,238 with the last sample behind a full input FIFO |
| latency of an L = 16 job right after an L = 32 job, M = 32 | `make test-top-stream` | 7,475 cycles |
| cell powers and reports against the fixed-point model | `make test` | bit-exact in every job of every test |
| detected peaks against the float model (budget 0.3 dB) | `make test` | within 0.3 dB in every job |
| false-alarm rate at a programmed 10^-2, K = 1 (within 20%) | `make test-top-false_alarm` | 378 of 36,864 cells (1.03 x 10^-2) |
| false-alarm rate at a programmed 10^-2, K = 4 | `make test-top-false_alarm` | 184 of 18,432 cells (0.998 x 10^-2) |
| RTL line and branch coverage, default build (target 90%) | `make coverage` | 99.7% of lines, 96.6% of branches, 20 of 20 cover points |
| formal properties | `make formal` | all three proved, see `doc/formal.rst` for depths |
| synthesis, default build | `make synth` | 142,259 cells, 34,623 flops, 19 macros, worst slack +464.1 ps at 2,545.6 ps |
| synthesis, stripped build | `make synth` | 135,690 cells, 32,901 flops, 19 macros, worst slack +489.9 ps |
| gate-level job, synthesized default netlist from an unknown state | `make gl` | report bit-exact with the model, latency 6,641 cycles |
| gate-level reset, synthesized default netlist from an unknown state | `make gl` | the five control outputs known on every cycle, low in reset, ID read in the first cycle after reset |
| equivalence of the routed netlists with the RTL, macros at their pins | `make eq` | both builds proved (157,410 and 150,716 cells, 143 and 104 s) |

The layout figures of both builds at 2,545.6 ps, measured by `make pnr` on the
whole block, are given below. Cell area counts the 19 macros
(50,976 um^2) and the standard cells. The pass limits are those of the
requirements: every net routed, no router DRC violation and no negative setup
or hold slack at either corner.

| Figure (`make pnr`) | Default build | Stripped build |
|---|---|---|
| standard cells after layout | 165,081 | 158,167 |
| macros | 19 | 19 |
| die area | 106,848 um^2 | 104,922 um^2 |
| cell area | 74,480.5 um^2 | 73,166.5 um^2 |
| utilization of the core | 71.5% | 71.6% |
| worst setup slack, WC / BC | +188.7 / +593.4 ps | +108.9 / +554.9 ps |
| worst hold slack, WC / BC | +42.0 / +6.0 ps | +38.9 / +11.8 ps |
| router DRC violations | 0 | 0 |
| unrouted nets | 0 of 164,234 | 0 of 157,280 |

The gain over 20 seeds (`make test-heavy`, run on the release RTL) was 29.75
dB against an expected 30.10 dB at zero offset, 28.83 against 29.19 dB at a
quarter bin, 26.48 against 26.18 dB at half a bin and 28.47 against 28.62 dB
at -3.3 bins, all within the 1 dB budget. The same target found 60 of 60 weak
peaks at half a bin from a zero carrier word within 0.3 dB of the float model.

# Tracking channel bank

## Tracking block diagram

```
 samples  +---------+ sample  +-----------------------+ E,P,L  +----------------+ records +--------+
 -------->| ingress |-------->| channel pipeline      |------->| loop processor |-------->| record |--> AXI4-S
 4b I/Q   | FIFO,   | held 24 | carrier NCO, mix,     | dumps  | CORDIC, loop   |         | FIFO   |
          | counter | cycles  | code NCO, E/P/L, acc  |        | filters, locks |         +--------+
          +---------+         +-----------------------+        +----------------+
                                 ^ chips      ^ loop words and their sample |
 APB4 ---> registers ---->+-------------+     +-----------------------------'
 irq  <--- channel table  | code store  |
                          +-------------+
```

## Tracking features

- 24 channels on one 24-cycle sweep per sample, each with a 32-bit carrier
  NCO ramped by a Doppler-rate word, a 32-bit cycle count, the acquisition
  engine's quarter-wave table and 6-bit mix, and a code NCO with a chip index,
  a 32-bit fraction and carrier aiding through a code-to-carrier ratio.
- 32 code slots of up to 2,048 chips in one 256 x 256 macro with per-slot
  code length (127 to 2,046) and secondary code (1 to 32 chips), a four-chip
  window per channel and one fetch per channel in its own cycle.
- Early, prompt and late complex accumulators of 26 bits that saturate and
  flag it, dumps every N = 1 to 20 code periods on epoch counts that are
  multiples of N, and a 48-entry dump queue.
- A loop processor with a pipelined 16-step CORDIC, two- and four-quadrant
  PLL and FLL discriminators, a normalized early-minus-late DLL, a third-order
  PLL with second-order FLL assist and a second-order DLL, four loop profiles
  committed in one write, phase, frequency and signal lock detectors, and a
  pull-in and lock stage machine with a forced stage.
- Aiding commits with a timestamp and vector mode with either loop open.
  Updates, starts, stops and aiding all take effect on stated sample numbers,
  so every record is predictable from the port.
- Self-framing records of 10 beats (2 for STOPPED) in a 256-beat record FIFO,
  with per-channel sequence numbers, generations and drop counts. The
  channels never wait for the stream.

The ports, registers, record format and the bit-exact processing are
specified in `doc/tracking_interface.rst`. The unit contracts are in
`doc/tracking_microarchitecture.rst`, the proofs in `doc/tracking_formal.rst`,
the test plan in `doc/tracking_verification.rst` and the C register header is
`include/bba_trk_regs.h`.

## Tracking measured results

Each figure names the target that measured it. The loop targets are those of
the tracking plan. Their long runs are made on the bit-exact model and
repeated on the RTL at a reduced length, and the RTL's records equal the
model's bit for bit in every top-level test. For release 1.0 every target
below was run again except `make model-targets` and `make test-heavy-trk`.
Their figures are from the RTL before the dump queue and the record FIFO
became one shared FIFO, a change that left every record and its cycle at the
ports unchanged, and the model changed only in its ID value.

| Figure | Target | Result |
|---|---|---|
| records against the fixed-point model | `make test-trk-<module>` (`make test`) | bit-exact in every record of the thirteen top-level modules and of the five-channel build |
| 24 channels dumping on one sample at a code word of 2^30, APB load of another slot | `make test-trk-many` | bit-exact, no lost sample, code store access waited at most 29 cycles (bound 128) |
| noiseless pull-in from 0.2/T at 45 degrees | `make test-trk-track` | lock stage from dump 142 (data) and 143 (pilot), held to the end |
| loop update, pop to update in effect (limit 512 cycles, one per 64) | `make test-trk-unit-loop` | 42 cycles, an entry waits at most 51 cycles |
| `CH_STATUS` and `CHANGE` on the cycle of the specification's status timing and on the cycle before | `make test-trk-regs`, `make test-trk-regs-small`, `make test-trk-random` | 12 updates on each build, four channels meeting in the queue, and 46 updates in the three random seeds, every read completed in its planned cycle with the predicted value |
| PLL phase jitter at 40 dB-Hz, T = 1 ms, against theory (within 25%) | `make model-targets` | 0.00542 against 0.00527 cycles (ratio 1.028), 16 seeds x 5,800 dumps |
| DLL code jitter at 40 dB-Hz, T = 1 ms (within 25%) | `make model-targets` | 0.01046 against 0.01113 chips (ratio 0.939) |
| quantization loss, measured against the stated 0.104 dB | `make model-targets` | 0.112 dB |
| FLL pull-in from 0.2/T at 40 dB-Hz, 20 seeds (within 300 dumps) | `make model-targets` | lock stage with phase lock after 128 to 267 dumps |
| 5 Hz PLL through a 4 g step at 40 dB-Hz with aiding every 20 ms | `make model-targets` | lock stage held, largest phase excursion 0.041 cycle in 6 runs; every unaided run lost the stage |
| vector mode: NCO words equal to the aiding, discriminators bit-exact | `make model-targets` | 0 mismatches in 2,000 dumps |
| measurements on a noiseless signal in lock (0.01 chip, 0.02 cycle) | `make model-targets` | code 0.00793 chip, carrier 0.00384 cycle, 6 seeds |
| jitter on the RTL, 8 channels in lock at 40 dB-Hz, T = 1 ms, 24 dumps | `make test-heavy-trk-loops` | bit-exact, lock stage held, PLL 0.00294 cycle and DLL 0.00239 chip against 0.00327 and 0.00312 from theory over the same dumps after handover |
| measurements on the RTL, 4 noiseless channels in lock, 10 dumps (0.01 chip, 0.02 cycle) | `make test-heavy-trk-loops` | bit-exact, code 0.00006 chip, carrier 0.00023 cycle |
| FLL pull-in on the RTL from 0.2/T at 40 dB-Hz, 8 channels, 40 dumps | `make test-heavy-trk-pull` | bit-exact with the model, whose run alone on the same samples reached the lock stage with phase lock at dumps 138 to 240 in every channel |
| 4 g step on the RTL with and without aiding, 60 dumps, and vector mode | `make test-heavy-trk-aiding` | bit-exact, aided channel held within 0.036 cycle, unaided channel passed a quarter cycle 54 dumps after the step, 0 vector-mode mismatches in 61 dumps |
| RTL line and branch coverage (target 90%) and the test plan's cover points | `make coverage-trk` (`make coverage`) | 99.3% of lines, 99.2% of branches, 47 of 47 cover points |
| deliberate one-line faults, 15 in control and 15 in datapath lines | `make mutants-trk` (`make mutants`) | 30 rows: 25 killed, 4 proved equivalent, 1 waived with its reason; 2 drawn rows that did not build and 1 whose file the shared FIFO replaced were redrawn |
| formal properties at three channels | `make formal-trk` | sample order, record order, one outcome per record, update latency and queue wait all proved unbounded (`doc/tracking_formal.rst`) |
| synthesis | `make synth-trk` | 187,053 cells, 45,020 flops, 16 macros, worst slack +403.2 ps at 2,545.6 ps |
| cells per unit, from a run that keeps the unit borders (187,576 cells) | `make synth-trk` | channel 86,878, control 48,407, loop 23,729, correlator 15,653, record 5,904, code store 1,241, ingress 868, top 4,896 |
| layout at 2,545.6 ps, WC and BC | `make pnr-trk` | 218,509 standard cells and 16 macros, die 73,898 um^2, utilization 52.9%, setup slack +136.8 / +558.0 ps, hold slack +52.9 / +10.6 ps, 0 router DRC violations, 0 of 213,040 nets unrouted |
| equivalence with the RTL, macros at their pins | `make eq-synth-trk`, `make eq-trk` | synthesized and routed netlists proved (187,053 and 210,033 cells, 111 and 128 s) |
| gate-level test, synthesized netlist from a random start state | `make gl-trk-test` | two channels with closed loops, 3 dumps each, stops and 78 register reads, every record and read bit-exact with the model |
| gate-level reset, synthesized netlist from an unknown state | `make gl-trk-reset` | the control outputs known on every cycle and low in reset, ID read in the first cycle after each of two resets |

# Interference-mitigation front end

## Front end block diagram

```
 ADC       +---------+ 12b    +-----------------+ 12b,   +--------------------+ 18b   +-------------+ 4b I/Q
 12b I/Q ->| ingress |------->| pulse blanker   |------->| notch bank         |------>| requantizer |-------->
 valid     | FIFO,   | sample | power, floor,   | blank  | 4 adaptive notches | blank | gain, AGC,  | valid
           | counter | + bank | threshold,      | flag   | one shared complex |       | 4-bit round |
           +---------+  tag   | 16-sweep delay  |        | multiplier         |       +-------------+
                              +-----------------+        +--------------------+              |
 APB4 ---> control: staging registers, two setting banks, status     <--- monitor: window sums
 irq  <---                                                                and snapshots  <---'
```

## Front end features

- A 4-sample input FIFO and one sample per 24-cycle sweep, with every port
  sample numbered (lost ones too) and tagged with its setting bank, so that
  each sample is processed with one bank in every unit.
- A pulse blanker with a floor averaged over 2^4 to 2^16 samples, relative
  (factor 4 to 256) and absolute thresholds, pre-blanking of up to 15 sweeps
  through a 16-sweep delay line, post-blanking of up to 1,023 sweeps, and a
  run limit of 2^8 to 2^16 samples that suspends blanking for at least four
  floor time constants.
- Four cascaded first-order complex adaptive notch stages with normalized
  LMS adaptation, a zero held inside the unit circle, OFF, ON and AUTO modes
  with engage and release ratios, seeded zeros and restarts. An engaged
  stage adapts on the bank's output, so a second tone does not pull its
  zero off its own tone. A blanked sample
  enters each stage as its own prediction, so a cancelled tone stays
  cancelled across a pulse. All four stages share one pipelined complex
  multiplier on a fixed schedule.
- A requantizer to -7 to +7 with symmetric rounding, manual gain or a
  count-based AGC with a limit status, and a blanked sample leaving as zero.
- A monitor with windows of 2^10 to 2^24 samples of power sums and event
  counts and a snapshot of every stage, published only when software has
  read the previous one.
- Staging registers applied by a commit to exactly the samples that arrive
  after it, with a 576-cycle lockout, and a fixed latency of 416 cycles from
  the sample's sweep to the output port. The output port has the form of
  the other blocks' sample input.

The ports, registers and the bit-exact processing are specified in
`doc/im_interface.rst`. The unit contracts and the notch schedule are in
`doc/im_microarchitecture.rst`, the proofs in `doc/im_formal.rst`, the test
plan in `doc/im_verification.rst` and the C register header is
`include/bba_im_regs.h`.

## Front end measured results

Each figure names the target that measured it. The statistical targets are
those of the front end's plan, measured at full length on the bit-exact model
and repeated on the RTL at a reduced length. In every top-level test every
output sample, register read and interrupt edge of the RTL equals the
model's.

| Figure | Target | Result |
|---|---|---|
| outputs, reads and interrupt edges against the fixed-point model | `make test-im-<module>` (`make test`) | bit-exact in all twenty-two top-level modules and the chained test |
| latency from the sample's sweep to the output port | `make test-im-pass`, `make formal-im` | 416 cycles for every sample, proved for every sample |
| commit lockout with a standing FIFO backlog | `make test-im-lockout`, `make test-im-events` | commits at 574 and 575 cycles refused, at 576 and 577 accepted |
| one tone 40 dB above the noise from z = 0, AUTO (within 4,096 samples, at least 30 dB down) | `make test-im-tone` | engaged at sample 1,023, tone 60.6 to 61.4 dB down at the stage |
| four tones on four stages | `make test-im-tones` | every stage engaged at sample 1,023, zeros within 81 Hz of their tones, tones 50.3 to 57.7 dB down at the port |
| DME pulse pairs over an engaged notch | `make test-im-pulses` | every pulse sample blanked, tone at least 41.7 dB down after every blanking run (the float stage 41.8 dB) |
| lowest threshold and floor shift (T = 4, f = 4) | `make test-im-blanker` | 3.6% of samples exceed, the same count as the float blanker |
| 20 dB noise step | `make test-im-blanker` | suspension at exactly 2^l blanked samples, lasting 4 x 2^f samples |
| chain with the acquisition engine under a tone 40 dB above the noise | `make test-chain-tone` | stages AUTO: detection at the signal cell (peak 2,856, floor 215); stages OFF: the signal cell (294) stays below the floor (447) and the peak is elsewhere |
| stream at full size (one output per accepted sample, fixed latency, no loss with input bunched up to the FIFO depth) | `make model-targets-im` | 262,144 outputs for 262,144 samples in bursts of four, none lost, every output 416 cycles after its sweep; met on the RTL over 65,536 samples (`make test-heavy-im-stream`) |
| no interference, every function in AUTO (no engagement in 2^20 samples, SNR loss at most 0.2 dB) | `make model-targets-im` | no engagement in 4 x 2^20 samples, loss 0.11 dB; on the RTL no engagement in 2^20 samples and a loss of 0.13 dB (`make test-heavy-im-quiet`) |
| one tone 40 dB above the noise at 1 to 6 MHz on either side (engaged within 4,096 samples, 30 dB down, loss at most 2 dB, above 8 dB with the stages OFF) | `make model-targets-im` | engaged after sample 1,023, 60.7 to 60.8 dB down, zeros within 49 Hz, loss -0.07 to 0.23 dB, with the stage OFF a loss of 13.9 to 24.2 dB or no peak left; on the RTL a loss of 0.01 dB (`make test-heavy-im-tone`) |
| two tones 35 dB above the noise (both stages engaged, zeros within 10 kHz, loss at most 3 dB) | `make model-targets-im` | both engaged by sample 3,092 and zeros within 0.07 kHz in every pair, loss 0.11 to 0.29 dB; on the RTL the pair at -2.5 and +1.25 MHz loses 0.22 dB (`make test-heavy-im-tone`) |
| false blanking with f of at least 8 and T from 6 to 8 (within 20% of e^-T over 10^7 samples) | `make model-targets-im` | 1.10 to 1.15 times e^-T at f = 8 and 1.04 to 1.10 at f = 12, on the model's blanker alone; 1.157 times on the RTL over 2^20 samples (`make test-heavy-im-blanking`) |
| DME pulse pairs 40 dB above the noise (99% of the pulse energy blanked, loss at most 1 dB) | `make model-targets-im` | 99.999% blanked and a loss of 0.31 dB, over an engaged tone 99.997% and 0.28 dB; on the RTL 99.999% and 99.998%, 0.31 and 0.24 dB (`make test-heavy-im-pulses`) |
| 20 dB noise step (blanked fraction back within the run limit plus 8 x 2^f samples) | `make model-targets-im` | one suspension at each setting, then the steady run's blanked fraction (9.445% and 1.152%); met on the RTL (`make test-heavy-im-blanking`) |
| AGC after a 20 dB input step (within 0.5 dB within 2^18 samples) | `make model-targets-im` | within 0.5 dB after 73,728 samples after the fall and after the rise, the same on the RTL (`make test-heavy-im-agc`) |
| RTL line and branch coverage (target 90%) and the test plan's cover points | `make coverage-im` (`make coverage`) | 100% of lines (1,032), 100% of branches (432), 40 of 40 cover points, no exclusion |
| deliberate one-line faults, 15 in control and 15 in datapath lines | `make mutants-im` (`make mutants`) | 30 rows: 27 killed, 1 proved equivalent, 2 waived with their reasons; 3 drawn rows that did not build were replaced |
| formal properties | `make formal-im` | sample order and latency, bank exclusivity, one outcome per window and the counts' wrap from 2^32 - 1 to zero, all proved unbounded (`doc/im_formal.rst`) |
| synthesis, the six units kept as modules | `make synth-im` | 70,163 cells, 10,820 flops, no macro, worst slack +552.2 ps at 2,545.6 ps |
| cells per unit | `make synth-im` | notch 43,162, control 7,972, blanker 7,630, requantizer 5,484, monitor 4,783, ingress 1,109, top 23 |
| layout at 2,545.6 ps, WC and BC, the units kept as modules | `make pnr-im` | 77,691 standard cells, no macro, die 18,817 um^2, cell area 10,250.5 um^2, utilization 58.0%, setup slack +348.6 / +675.4 ps, hold slack +56.3 / +21.3 ps, 0 router DRC violations, 0 of 78,592 nets unrouted |
| equivalence with the RTL, unit by unit | `make eq-synth-im`, `make eq-im` | both netlists equivalent: each of the six units against its RTL module and the top with the units as boxes, every proof exit 0, in 173 s for the synthesized netlist and 95 s for the routed one (see `tools/logs/signoff_summary.txt`) |
| gate-level test, synthesized netlist from a random start state | `make gl-im-test` | a shortened random case of 1,099 samples with a loss, 492 blanked samples, AGC steps, a monitor window and 226 APB transfers (28 refused), every output, read and interrupt edge bit-exact with the model |
| gate-level reset, synthesized netlist from an unknown state | `make gl-im-reset` | the control outputs and the read data known on every cycle and low in reset, ID read in the first cycle after each of two resets, every output 416 cycles after its sweep |

## Connecting the front end to another block

The front end's sample output can drive the sample input of the acquisition
engine or the tracking bank directly, on the same clock. Each block's
constraints give the logic outside it 30% of the period on each side of a
port, so the two layouts together budget a direct connection at 140% of the
period, and their own sign-off does not cover it. The layout report of each
block (`make pnr-im`, `make pnr-default`, `make pnr-trk`) therefore gives the
time window of every port, measured from the clock edge at `clk_i`: the
latest and earliest change of an output, and the latest and earliest arrival
that an input allows. A direct connection closes when the driver's window
lies inside the receiver's, less the wire delay and the clock skew between
the two blocks' `clk_i` pins. The table below takes the worst bit of
`sample_valid`, `sample_i` and `sample_q` on each side, in ps.

| Side of the connection | WC latest | WC earliest | BC latest | BC earliest |
|---|---|---|---|---|
| front end outputs, change | 865.8 | 395.5 | 442.1 | 210.5 |
| acquisition engine inputs, allowed arrival | 1,568.0 | -105.6 | 2,088.3 | -11.7 |
| tracking bank inputs, allowed arrival | 1,458.9 | -116.1 | 2,017.8 | -27.4 |

Into the acquisition engine the connection has 702.2 ps of setup and
501.1 ps of hold margin at WC (1,646.2 and 222.2 ps at BC). Into the
tracking bank it has 593.1 and 511.6 ps at WC (1,575.7 and 237.9 ps at BC).
The wire and the skew between the two clock pins must fit inside these
margins.

# Building, testing and known issues

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the acquisition engine, one folder per unit, with `.f` file lists (`bba_rtl.f` for synthesis, `bba_sim.f` with checkers and macro models) |
| `rtl/trk/` | the tracking bank, one folder per unit, with `bba_trk_rtl.f` and `bba_trk_sim.f` |
| `rtl/im/` | the front end, one folder per unit, with `bba_im_rtl.f` and `bba_im_sim.f` |
| `dv/model/` | bit-exact fixed-point models, float models and stimulus generators of the three blocks, with their own checks and the tracking and front end targets |
| `dv/tb/`, `dv/trk_tb/`, `dv/im_tb/`, `dv/chain_tb/`, `dv/tests/` | cocotb testbenches and top-level tests (`test_bba_*`, `test_trk_*`, `test_im_*`, `test_chain_*`) |
| `dv/unit/`, `dv/trk_unit/` | unit testbenches of the FFT, the detector sweep, the tracking loop processor and the tracking correlators |
| `dv/gl/` | reset testbenches of the synthesized netlists |
| `doc/` | specifications, microarchitecture, proofs, test plans and the design review of the three blocks |
| `syn/` | constraints and the synthesis summary script |
| `pnr/` | layout settings of both builds for the stock OpenROAD flow, the tracking bank's macro places, its hooks and the layout report reader |
| `formal/` | SymbiYosys proofs of the three blocks |
| `scripts/` | generators of the two constant tables, the mutant draw and run, the test summary |
| `tools/` | everything that names the team's synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

## Building and testing

The test command is:

```
make ci
```

It runs these targets:

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on both acquisition builds, the tracking bank and the front end, every waiver in `rtl/lint/` with its reason, and a structural check in Yosys (`rtl/lint/kept_ram_pins.tcl`) that no asynchronously reset flop and no path from `rst_ni` reaches the address or write data pins of the replica RAM in both acquisition builds or of the code store, whose contents a reset keeps |
| `elab` | the synthesis tool's elaboration checks on the four builds, refusing latches, loops, undriven and multiply driven nets |
| `test` | the models' own checks with the tracking and front end targets at reduced size, the unit testbenches, eleven acquisition test modules on both builds, thirteen tracking test modules (one also on a five-channel build), twenty-two front end test modules (six of them the targets' RTL repeats and one the extremes of the settings, at their CI size) and the chained test of the front end and the acquisition engine, every run from a random initial state with assertions on |
| `coverage` | the top-level modules of the three blocks and the correlator unit testbench under Verilator, failing below 90% of RTL lines or branches or on a cover point not hit (exclusions with reasons in `dv/coverage/exclusions.txt`, `dv/coverage/trk_exclusions.txt` and `dv/coverage/im_exclusions.txt`) |
| `formal` | SymbiYosys proofs of exclusive buffer ownership, one report per job and the start bound (`doc/formal.rst`), the five tracking proofs (`doc/tracking_formal.rst`) and the four front end proofs (`doc/im_formal.rst`) |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.csv`, `dv/mutants/trk_mutants.csv` and `dv/mutants/im_mutants.csv`, 30 of each block, each on its own copy against its test, in one pool that starts the longest rows first and stops a run at its first failed case |

The testbench needs the Python packages of `dv/requirements.txt`. `.ci/run`
installs them, runs `make -j ci` and closes with the total of the cocotb
tests. Under `make -j` the coverage runs and the mutant runs take their slots
from make's job server, so the whole run never holds more jobs than `-j`
allows, and a run's time limit starts only when it holds a slot. The test
plans are `doc/verification.rst`,
`doc/tracking_verification.rst` and `doc/im_verification.rst`.

Targets outside CI:

| Target | What it runs |
|---|---|
| `make test-heavy` | peak-to-floor gain over 20 seeds, weak peaks at a zero carrier word and the full-size latency set (M = 32 and 511, L = 16 and 32, K = 1 and 64), over an hour, the tracking loop repeats on the RTL at 24, 40 and 60 dumps (`test-heavy-trk`, about 40 minutes each), the front end's target repeats on the RTL at 16 ms or 2^20 samples and its extremes module at f = 16 and a run limit of 2^16 (`test-heavy-im`, 2 to 31 minutes each), and the chained test at two more tone offsets and a 10 dB weaker signal (`test-heavy-chain`, about 12 minutes) |
| `make synth` | synthesis of both acquisition builds, the tracking bank (`synth-trk`) and the front end (`synth-im`) for ASAP7 at the slow corner, about 8 minutes |
| `make model-targets` | the tracking loop and measurement targets at full size on the bit-exact model, about 10 minutes on 8 cores |
| `make model-targets-im` | the front end's performance targets at full size on the bit-exact model, about 15 minutes |
| `make pnr` | layout of both acquisition builds, the tracking bank (`pnr-trk`) and the front end (`pnr-im`) under the stock OpenROAD flow on ASAP7 at the WC and BC corners, failing on any unrouted net, router DRC violation or negative slack, about 5 minutes for each acquisition build, 7 to 17 for the tracking bank and 7 for the front end |
| `make eq` | equivalence of each routed netlist with its RTL, the macros compared at their pins, about a minute for each acquisition build, 2 to 3 for the tracking bank and 2 for the front end unit by unit (`make eq-synth` for the synthesized netlists) |
| `make gl` | the synthesized default netlist from an unknown start state: one L = 16, K = 1 job checked against the model (`gl-test`, about 25 minutes) and the control outputs through reset (`gl-reset`); the synthesized tracking netlist: a two-channel test from a random start state (`gl-trk-test`, about 17 minutes) and its reset run from an unknown state (`gl-trk-reset`); the synthesized front end netlist: a shortened random case from a random start state (`gl-im-test`, about 10 minutes) and its reset run from an unknown state (`gl-im-reset`) |
| `make test-top-<module>`, `make test-stripped-<module>`, `make test-trk-<module>`, `make test-im-<module>` | one top-level test module |

## Known issues

Acquisition engine:

- The equivalence proofs run with the checker's control rule off, because
  the library models every flip-flop as storing its complement and the rule
  then leaves the reset synchronizer undecided. Glitches on the clock and
  clear nets are therefore not checked by `make eq` (see `tools/README.rst`).
- Only the synthesized netlist of the default build is simulated, and without
  timing. The routed netlists and the stripped build are covered by the
  equivalence proofs alone.
- The full-size latency set runs only under `make test-heavy`. Its run on
  the release RTL measured 6,641 cycles at L = 16 and 13,169 at L = 32 for
  M = 32 and 511 and K = 1 and 64.
- The one-report proof covers the result FIFO at depths 5 and 8, not at its
  real depth of 32, and the stream itself only to a depth of 22 cycles.
- Coverage is measured on the default build only. Verilator 5.052 counts an
  `if` or `case` arm that ends in `return` as never hit, so a few arms that
  the tests do reach show as misses.
- The reset race into the replica RAM cannot be simulated. `make lint-ram-pins`
  checks structurally that no asynchronously reset flop reaches the macro's
  address or write data. That the enables can only fall at a reset
  assertion is by construction and read, not checked, and bound assertions
  check in simulation that each copy without reset equals its original. A
  reset inside the macro's setup window can still leave the word pair being
  written undefined, as the specification states.
- After a held result stream the top checker allows 28,928 idle cycles for
  the last report: the result FIFO, the map's sweep and one report bound of
  14,064 cycles for each corner-turn buffer. That one buffer's pass fits the
  report bound is measured (13,169 cycles at L = 32), not proved, and the
  proofs leave report time to simulation.
- In the stripped build the result FIFO takes six five-beat reports, so in
  `test_bba_stream.long_hold_seven_jobs` the first L = 32 job is mapped
  before the release and the case holds one corner-turn buffer, not two.

Tracking channel bank:

- The gate-level test of the tracking netlist (`make gl-trk-test`) runs in
  the simulator's Verilator-compatible build from a random start state,
  because the event-driven run from X managed only 5 to 8 cycles a second
  with the testbench attached. The start from X is covered by the reset run
  alone. No gate-level run has timing, and the equivalence proofs run with
  the control rule off, as for the acquisition engine.
- The proofs run at three channels. The queue wait bound is scaled to 24
  channels by the arithmetic of `doc/tracking_formal.rst`, and the
  simulations check it at the build's channel count.
- The statistical loop targets are met on the bit-exact model over their
  stated lengths. The RTL repeats them at a reduced length: CI runs a few
  dumps of each, and the lengths that reach the pull-in and the unaided slip
  run only under `make test-heavy-trk`. The RTL's 40 dumps of pull-in equal
  the model's first 40, and the lock stage with phase lock (from dump 138 to
  240) is reached by the model alone on the same samples.
- The status timing is checked for dumps only. The testbench's schedule
  leaves out STOPPED entries, so the tests check no update that a STOPPED
  entry delays, and the specification's rule for STOPPED entries is
  unchecked.
- Timestamps across the wrap of the sample counter are checked on the model
  only, because the counter counts samples and the block would need 2^32 of
  them.
- The tests' loop profiles use no coefficient shift below 16, so their
  largest loop gain is one word per discriminator step, and an FLL pull in
  from 0.2/T at the tests' 31 us integrations takes about 140 dumps. Shifts
  0 to 15 are accepted by the block but covered by no test.
- The reset race into the code store is covered as for the acquisition
  engine: `make lint-ram-pins` checks the address and write data pins, the
  enables are read, not checked, and a reset inside the macro's setup window
  can leave the row being written undefined.

Interference-mitigation front end:

- The equivalence proofs take the netlists unit by unit: each of the six
  units against its RTL module and the top with the units as boxes compared
  at their pins. Synthesis therefore keeps the units as modules with no
  logic across their borders, and the layout keeps them too, which costs
  about 1% in cells and 115 ps of WC setup slack against a flat run of the
  same RTL. The proofs run with the control rule off, as for the other
  blocks, so glitches on the clock and reset nets are not checked.
- The gate-level test runs in the simulator's Verilator-compatible build
  from a random start state, because the event-driven run managed about 15
  cycles a second. The reset run covers the start from X. Neither has
  timing. Since the rounded subtracted term, no stage of the gate-level
  case engages, so the engaged notch path of the netlist is covered by the
  equivalence proofs alone.
- The statistical figures measured inside the block (engagement, zeros,
  stage outputs, blank flags) are the model's for the same input. The RTL
  equals the model at the output port, the registers and the interrupt in
  every test, and the port figures of the RTL repeats are the RTL's own.
- The false-blanking target runs over 10^7 samples on the model's blanker
  alone, because the whole model takes about five minutes per 10^7 samples,
  and over 2^20 samples on the RTL. The RTL repeats run 16 ms or 2^20
  samples, one seed each, and CI runs them at a reduced size that holds no
  SNR-loss figure. The two-tone target holds over six seeds and both orders
  of every pair on the model (-0.02 to 0.34 dB), and over one seed on the
  RTL.
- The heavy repeats of the no-interference, stream, blanking and AGC
  targets on the RTL, the heavy size of the extremes module and
  `make test-heavy-chain` were run before the notch stages took the bank's
  output and the rounded subtracted term, and were not run again. No stage
  engaged in the target scenes, and a stage that is not engaged passes its
  input. The one- and two-tone and DME repeats were run on the release RTL. The
  model-only heavy-size table of `doc/im_verification.rst` dates from the
  same earlier RTL.
- Two mutant rows are waived with their reasons in
  `dv/mutants/im_mutants.csv`: an enable of a register that is read only at
  steps where its inputs have not changed, and a carry bit of a partial
  product that is always zero. Neither of the script's proofs can show it.
- The proofs cut the notch, blanker and requantizer arithmetic, so the
  output values and the published snapshot values are covered by the
  simulations alone. The sample-order reachability cover runs outside CI
  (`make formal-im-reach`, about 8 minutes).
- The run limit of 2^16 and the suspension of 4 x 2^16 samples at a floor
  time constant of 2^16 are reached only at the heavy size of the extremes
  module (`make test-heavy-im-extremes`, about 14 minutes). CI reaches a
  suspension under f = 16 of 6,345 samples. The 32-bit wrap of
  `SAMPLE_COUNT` and `MISSED_COUNT` is proved (`make formal-im-counts`),
  not simulated. No monitor sum can saturate, because each register holds
  the sum of the largest window, and the snapshot averages stay below their
  saturation by the stages' sizing, so neither saturation is exercised. The
  AGC's lowest-gain rule at a shift of 31 needs a requantizer input twelve
  times full scale and is never reached.
- The chained test in CI runs one tone offset and one signal level
  (58 dB-Hz, 13 dB above the front end's targets) with only the front end
  from a random state. `make test-heavy-chain` adds tones at -3.7 and
  +1.3 MHz and a 48 dB-Hz signal with K = 64, with both blocks from a random
  state (about 12 minutes).
- The floor is zero after reset, so software must leave blanking off until
  the floor has settled, as the specification says.
- The front end's ingress FIFO and sweep logic repeat the tracking bank's,
  except that the front end does not count a sweep's own sample as held in
  the sweep's first cycle, so a sample arriving then with three waiting is
  kept. They were left apart because mutant rows of both blocks and the
  tracking bank's released netlist point at those lines. The APB protocol
  checker, the register helpers, the harness clock and reset and the
  gate-level reset bench are shared.
- Review findings left as they are: the notch stage's pipeline registers
  keep `_q` names rather than step suffixes (the step numbers are derived in
  the package and some of those lines carry mutant rows), and the
  requantizer and status outputs are still gated by the reset.
