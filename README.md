# Brownbul-ACQ

Brownbul-ACQ is a frequency-parallel GNSS acquisition engine in SystemVerilog.
It searches 384 code-phase hypotheses at half-chip spacing on a live
16.368 Msps complex sample stream, with a 16- or 32-point FFT Doppler search
and noncoherent dwells of up to 64 segments, and reports each job on a 64-bit
AXI4-Stream. It runs on one 392.832 MHz clock, so every input sample gets a
24-cycle sweep over the 384 hypotheses. The algorithm is the modified parallel
frequency acquisition of *Parallel Frequency Acquisition Algorithm for BeiDou
Software Receiver Based on Coherent Downsampling* (section 3).

This is release 1.0. Every feature is built, the ID register reports version
0x10, and both builds are placed and routed on ASAP7 at 392.832 MHz with their
routed netlists proved equal to the RTL.

## Block diagram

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

## Features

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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, with `.f` file lists (`bba_rtl.f` for synthesis, `bba_sim.f` with checkers and macro models) |
| `dv/model/` | bit-exact fixed-point model, NumPy float model and stimulus generators |
| `dv/tb/`, `dv/tests/` | cocotb testbench and top-level tests |
| `dv/unit/` | unit testbenches of the FFT and the detector sweep |
| `dv/gl/` | reset testbench of the synthesized netlist |
| `doc/` | specification, microarchitecture and design review |
| `syn/` | constraints and the synthesis summary script |
| `pnr/` | layout settings of both builds for the stock OpenROAD flow, its hooks and the layout report reader |
| `scripts/` | generators of the two constant tables |
| `tools/` | everything that names the team's synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

## Building and testing

The test command is:

```
make ci
```

It runs these targets:

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds, every waiver in `rtl/lint/verilator.vlt` with its reason |
| `elab` | the synthesis tool's elaboration checks on both builds, refusing latches, loops, undriven and multiply driven nets |
| `test` | the model's own checks, the FFT and detector-sweep unit testbenches, and eleven top-level test modules on both builds, every run from a random initial state with assertions on |
| `coverage` | the top-level modules under Verilator, failing below 90% of RTL lines or branches or on a cover point not hit (exclusions with reasons in `dv/coverage/exclusions.txt`) |
| `formal` | SymbiYosys proofs of exclusive buffer ownership, one report per job and the start bound (`doc/formal.rst`) |
| `mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.csv`, each on its own copy against its test |

The testbench needs the Python packages of `dv/requirements.txt`. `.ci/run`
installs them, runs `make -j ci` and closes with the total of the cocotb
tests. The test plan is `doc/verification.rst`.

Targets outside CI:

| Target | What it runs |
|---|---|
| `make test-heavy` | peak-to-floor gain over 20 seeds, weak peaks at a zero carrier word and the full-size latency set (M = 32 and 511, L = 16 and 32, K = 1 and 64), over an hour |
| `make synth` | synthesis of both builds for ASAP7 at the slow corner, about 3 minutes |
| `make pnr` | layout of both builds under the stock OpenROAD flow on ASAP7 at the WC and BC corners, failing on any unrouted net, router DRC violation or negative slack, about 5 minutes each |
| `make eq` | equivalence of each routed netlist with its RTL, the macros compared at their pins, about a minute each (`make eq-synth` for the synthesized netlists) |
| `make gl` | the synthesized default netlist from an unknown start state: one L = 16, K = 1 job checked against the model (`gl-test`, about 25 minutes) and the control outputs through reset (`gl-reset`) |
| `make test-top-<module>`, `make test-stripped-<module>` | one top-level test module |

## Measured results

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
| RTL line and branch coverage, default build (target 90%) | `make coverage` | 99.7% of lines, 96.5% of branches, 20 of 20 cover points |
| formal properties | `make formal` | all three proved, see `doc/formal.rst` for depths |
| synthesis, default build | `make synth` | 139,871 cells, 34,550 flops, 19 macros, worst slack +519.0 ps at 2,546 ps |
| synthesis, stripped build | `make synth` | 132,763 cells, 32,828 flops, 19 macros, worst slack +577.2 ps |
| gate-level job, synthesized default netlist from an unknown state | `make gl` | report bit-exact with the model, latency 6,641 cycles |
| gate-level reset, synthesized default netlist from an unknown state | `make gl` | the five control outputs known on every cycle, low in reset, ID read in the first cycle after reset |
| equivalence of the routed netlists with the RTL, macros at their pins | `make eq` | both builds proved (156,759 and 146,105 cells, about a minute each) |

The layout figures of both builds at 2,546 ps, measured by `make pnr` on the
whole block, are given below. Cell area counts the 19 macros
(50,976 um^2) and the standard cells. The pass limits are those of the
requirements: every net routed, no router DRC violation and no negative setup
or hold slack at either corner.

| Figure (`make pnr`) | Default build | Stripped build |
|---|---|---|
| standard cells after layout | 165,732 | 154,644 |
| macros | 19 | 19 |
| die area | 106,719 um^2 | 104,581 um^2 |
| cell area | 74,573.5 um^2 | 72,854.7 um^2 |
| utilization of the core | 71.7% | 71.5% |
| worst setup slack, WC / BC | +171.3 / +585.7 ps | +172.9 / +602.1 ps |
| worst hold slack, WC / BC | +43.0 / +16.4 ps | +43.5 / +14.8 ps |
| router DRC violations | 0 | 0 |
| unrouted nets | 0 of 163,778 | 0 of 153,007 |

The gain over 20 seeds (`make test-heavy`, run on the release RTL) was 29.75
dB against an expected 30.10 dB at zero offset, 28.83 against 29.19 dB at a
quarter bin, 26.48 against 26.18 dB at half a bin and 28.47 against 28.62 dB
at -3.3 bins, all within the 1 dB budget. The same target found 60 of 60 weak
peaks at half a bin from a zero carrier word within 0.3 dB of the float model.

## Known issues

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
