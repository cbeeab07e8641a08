================================================
Brownbul-ACQ tracking channel bank: test plan
================================================

.. sectnum::

Testbench
=========

The tracking bank is verified at the top level by one cocotb testbench, and
its loop processor also by a unit testbench of its own. The harness
``bba_trk_tb_top`` instantiates ``bba_trk_top`` and drives its ports from an
APB4 queue, a sample player in which every sample has its own port cycle, and
a record sink with a cyclic TREADY pattern. Every expected value comes from
the models of section 2 or from the specification's rules, never from the
design.

The simulator of the tool flow runs ``make test`` with every bound checker on
and every register of ``bba_trk_top`` starting from a random state drawn from
the seed. The checkers include the three proof properties of the formal set,
written as concurrent assertions. Verilator runs the same harness and tests
for line, branch and cover point coverage.

The parts of the testbench are listed below.

==================================== ==========================================
Part                                 Function
==================================== ==========================================
``dv/trk_tb/bba_trk_tb_top.sv``      harness: clock, reset at programmed
                                     cycles, sample player, APB queue with
                                     completion cycles, record sink, port
                                     assertions
``dv/trk_tb/bba_trk_ingress.py``     the input FIFO and sweep rules of the
                                     specification: number, loss and gap mark
                                     of every port sample
``dv/trk_tb/bba_trk_bench.py``       harness access, and the model fed with
                                     every kept and lost sample and every APB
                                     write with its sample count
``dv/trk_tb/bba_trk_scoreboard.py``  framing checks and a per-channel,
                                     bit-exact comparison by sequence number,
                                     with drops accounted by the DROPS field
``dv/trk_tb/bba_trk_openloop.py``    open-loop NCO prediction for vector mode
``dv/trk_tb/bba_trk_timing.py``      the loop processor's schedule of the
                                     specification: the cycle in which
                                     ``CH_STATUS`` and ``CHANGE`` show each
                                     dump's update, from the port timing and
                                     the model's records
``dv/trk_unit/loop/``                unit testbench of the loop processor
``dv/trk_unit/corr/``                unit testbench of the correlators
==================================== ==========================================

Models
======

The bit-exact model ``dv/model/bba_trk_model.py`` is written from the
interface specification alone. It takes the same register writes, each with
its sample count, and the same samples as the block, and produces every record
bit for bit. The float model ``dv/model/bba_trk_float_model.py`` runs the
loops in double precision on the same correlator sums, and the signal
generator ``dv/model/bba_trk_stimulus.py`` makes 4-bit samples of a
code-modulated carrier with noise at a stated C/N0, Doppler, Doppler rate,
steps, data bits and secondary codes, with the true code and carrier phase at
every sample. ``make model-test`` runs the model's own checks against
independent computations (closed forms, exact rationals, math.atan2, the
acquisition engine's mixer) and the loop targets of section 4 at reduced size.

Top-level tests
===============

The top-level test modules are listed below. Each runs on the simulator as
``make test-trk-<module>``, and every record of every test is compared bit for
bit with the model.

============ =================================================================
Module       Content
============ =================================================================
regs         reset values, ID, masks and strobes, unmapped and unaligned
             offsets, every PSLVERR case of the specification, W1C with an event
             in the same cycle, the interrupt, the sample count in every
             cycle, the code store window while channels fetch and writes
             placed between fetches, CHANGE set and cleared, and
             ``CH_STATUS`` and ``CHANGE`` on the cycle of each update and on
             the cycle before for four channels whose dumps meet in the
             queue; also run on a five-channel build (``test-trk-regs-small``)
track        noiseless pull-in from 0.2/T at 45 degrees to the lock stage and
             tracking with closed loops, one data and one pilot channel
many         24 channels on one slot at the largest code word dumping on one
             sample while APB loads another slot, stops of four channels in
             that sweep and an immediate restart
aid          aiding commits on running and pending channels, one already due
             at the start, and vector mode with both loops open against the
             open-loop NCO prediction
runtime      N changed from 1 to 20 at run time with a stage force and a profile
             commit in the same dump period, and demotion from the lock stage
             by run-time lock levels
lost         an input overflow that loses a start sample, an aiding sample and
             an update's effective sample, then normal records
corners      code wrap, secondary transitions, epoch counter near its wrap,
             STOPPED records, a late aiding commit, stops placed after the
             start sample is taken but before it is processed, an input
             of zeros (DLL denominator of 0), stops during an empty sweep,
             the largest lead behind lost samples and a loss in the first
             cycle of a sweep
stream       the record FIFO full with TREADY low, drops counted, channels
             undisturbed, and backpressure patterns
reset        reset alone in mid-traffic and with a full input FIFO and a
             stopping channel, an APB access and a sample in the first cycle
             after reset, and a burst of register reads from that cycle on
random       random APB, backpressure and traffic on three fixed seeds, with
             ``CH_STATUS`` and ``CHANGE`` read on the cycle of a coming
             update, or on the cycle before, after every third command
loops        PLL and DLL jitter of 8 channels handed over in lock at 40 dB-Hz
             and T = 1 ms, and the code and carrier phase of 4 noiseless
             channels in lock against the signal generator's truth
pull         FLL pull-in of 8 channels from 0.2/T at 40 dB-Hz and T = 1 ms,
             against a run of the model alone on the same samples
aiding       a 5 Hz PLL through a 4 g step at 40 dB-Hz and T = 1 ms with and
             without aiding commits every 20 ms, and a vector-mode channel
             against the open-loop NCO prediction and a replay of the update
============ =================================================================

The synthesized netlist runs ``test_trk_gl``, two channels with closed loops,
stops and register reads, in ``make gl-trk-test``, and a reset testbench in
``make gl-trk-reset``.

The loop processor's unit test (``make test-trk-unit-loop``) drives random
and directed dump entries, STOPPED entries, profile changes during updates,
record backpressure and a reset in mid-update, and compares every update,
record, status and change output with the model's ``loop_update``. The
correlators' unit test (``make test-trk-unit-corr``) plays one op per cycle
from its harness and clips each of the six sums both ways, which takes over a
million cycles, and checks every queue entry against a saturating reference
written from the specification.

Loop targets
============

The targets of the loops are measured on the bit-exact model by
``dv/model/test_trk_targets.py``, at reduced size in ``make model-test`` and at
full size in ``make model-targets``. The modules ``loops``, ``pull`` and
``aiding`` repeat them on the RTL at a reduced length, with every record equal
to the model's. Their CI size runs a few dumps in about 6 minutes each, and
``make test-heavy-trk`` runs them at 24, 40 and 60 dumps in about 40 minutes
each. Only the heavy size of ``aiding`` reaches the slip of the unaided
channel, 54 dumps after the step. They are the PLL phase and DLL code
jitter at 40 dB-Hz and T = 1 ms against linear theory at the input C/N0 less
the quantization loss of the specification, FLL pull-in from 0.2/T in 20
seeds, a 5 Hz PLL through a 4 g step with and without aiding, vector mode
against the aiding, and the code and carrier phase of the records on a
noiseless signal against the signal generator's truth.

Status timing
=============

``CH_STATUS`` and ``CHANGE`` are checked on the cycles of the specification's
status timing. For each dump in the model's records, the testbench takes the
cycle in which the channel processes the dump's last sample from the sweep
rules, and runs the loop processor's schedule over all dumps in that order to
find the cycle q + 42 of the update. The channel's ``CHANGE`` bit is cleared
first, and then each check reads two registers in consecutive transfers,
whose access phases lie two cycles apart, by one of three plans that the
tests take in turn:

- ``CH_STATUS`` in cycle q + 41, with the channel's earlier update bits, and
  ``CHANGE`` in cycle q + 43, set if the update changes the stage or the
  lost flag;
- ``CH_STATUS`` in cycle q + 42, with the update's bits, and ``CHANGE`` in
  cycle q + 44;
- ``CHANGE`` in cycle q + 42, still clear, and ``CH_STATUS`` in cycle q + 44.

The update bits and the change come from the model's dump records. Each read
must complete in its planned cycle. The schedule leaves out STOPPED entries,
so the random test checks only an update at least 2,500 cycles after its
last stop command, when no STOPPED entry can still wait in the queue, and
only when the channel has no other update between the clearing write and the
checked one.

Not covered
===========

The counter wrap of the timestamps is not reached in simulation, because the
sample counter counts only samples and reaching 2^32 takes days of simulated
time, so it is checked on the model alone. Accumulator saturation is not
reached by a top-level test, because clipping a 26-bit sum needs about 1.2
million coherent samples in one integration, so it is covered by the
correlators' unit test and the model.
