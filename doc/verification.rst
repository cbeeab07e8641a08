==========================================
Brownbul-ACQ acquisition engine: test plan
==========================================

.. sectnum::

Testbench
=========

The engine is verified at the top level by one cocotb testbench. The harness
``bba_tb_top`` instantiates ``bba_top`` and drives its ports from three
sources: an APB4 master, a sample player and a result stream sink. The tests
are written in Python and talk to the harness through the testbench classes.
Every expected value comes from the models of section 2, never from the
design.

The same harness and tests run in two simulators. The simulator of the tool
flow runs ``make test`` with every bound checker on and every register of
``bba_top`` starting from a random state drawn from the seed. Verilator runs
``make coverage`` for line, branch and cover point coverage (section 6), also
with assertions on and every register starting random.

The parts of the testbench are listed below.

==================================== ==========================================
Part                                 Function
==================================== ==========================================
``dv/tb/bba_tb_top.sv``              harness: clock, reset, sample player with
                                     a cyclic gap pattern, result sink with a
                                     cyclic TREADY pattern, check point capture
                                     to files, port assertions
``dv/tb/bba_env.py`` (``BbaEnv``)    APB transfers with wait state checks, slot
                                     and job programming, sample loading,
                                     report collection, check point readers
``dv/tb/bba_flow.py`` (``Bench``)    job scenarios, one checked job
                                     (``run_job``) and chains of jobs on one
                                     continuous stream (``run_chain``)
``dv/tb/bba_scoreboard.py``          comparisons against the models, every
                                     mismatch collected and the test failed once
                                     at its end
``dv/tb/bba_regs.py``                register offsets and field encodings
Bound checkers in ``rtl/*/*_sim.f``  concurrent assertions on handshakes,
                                     FIFOs, buffer ownership and job order
``dv/gl/bba_gl_reset_tb.sv``         reset check of the synthesized netlist
                                     from an unknown start state, on the
                                     monitor and APB tasks of
                                     ``dv/gl/bba_gl_reset_bench.sv``
==================================== ==========================================

The harness asserts the port rules in every run. A beat held with TVALID high
and TREADY low must stay unchanged until it is taken. ``pready_o``,
``pslverr_o``, ``m_axis_tvalid_o`` and ``irq_o`` must be low in reset, and the
control outputs, the held beat, the APB error and read data and both check
points must be known whenever they are used.

Models
======

Two models are written from the interface specification. The fixed-point
model (``dv/model/bba_model.py``) follows the bit-exact processing definition
step by step: carrier NCO and mix, code positions and window, dump rounding
and wipe-off, block exponent, FFT, power, noncoherent accumulation, detector
and report beats. The float model (``dv/model/bba_float_model.py``) runs the
same job in double precision with NumPy and gives the reference power of the
detected peak. The stimulus module (``dv/model/bba_stimulus.py``) makes the
team's random codes, the quantized samples of a code signal with Doppler and
noise, the register words, the threshold multiplier from SciPy's chi-square
distribution and the expected gain with both sinc losses.

The models have their own tests (``make model-test``, 45 test functions in
``dv/model/test_model.py``), which check the fixed-point steps against hand
worked values, the FFT against NumPy, the threshold against simulated noise
cells and the float gain against the expected gain.

Checks of a job
===============

Most tests run jobs through ``Bench.run_job`` or ``Bench.run_chain``. The
checks made on each job are listed below.

========================= ======================================================
Check                     Rule
========================= ======================================================
Input                     the harness presented exactly the samples loaded, in
                          order
Status and start          status DONE and ``START`` equal to the index of the
                          first sample played
Report                    every beat bit-exact with the fixed-point model,
                          with the differing fields named
Power check point         every contribution in order, with its hypothesis,
                          FFT position, block exponent and markers
Final check point         every final value of the final segment, once per
                          cell
Latency                   last beat taken within 14,000 cycles of the cycle
                          the dwell's last sample was accepted
Peak against float        the reported peak power within 0.3 dB of the float
                          model's power of the same cell
========================= ======================================================

Tests
=====

Registers and jobs
------------------

The tests of ``test_bba_regs`` and ``test_bba_jobs`` are listed below.

=================================== ============================================
Test                                What it checks
=================================== ============================================
``identity_and_reset_values``       ID fields and built options, reset values,
                                    read-write masks, strobed writes, writes to
                                    read-only registers, PSLVERR and zero data
                                    on unmapped and unaligned offsets
``slots_and_replica``               slot registers and the replica window read
                                    back, including strobed replica writes
``submit_refusals``                 out-of-range fields and unprogrammed slots
                                    refused with nothing queued, legal submits
                                    queued, slot and replica writes to a slot in
                                    use refused, reads allowed, a ninth submit
                                    refused with eight jobs queued
``late_job_and_interrupt``          a passed timestamp gives a bit-exact LATE
                                    report, STATUS bits and ``irq_o`` follow
                                    their enables and W1C clears
``job_l16_k1``                      one checked job at M = 32, L = 16, K = 1
``job_l32_k1``                      M = 48, L = 32, K = 1, 511-chip code, the
                                    last sample behind a full input FIFO
``job_l16_k3_jitter``               L = 16, K = 3 with bunched input samples
``job_l32_k3``                      L = 32, K = 3 with samples after the dwell
``job_timed_start``                 a timed job starts on its timestamp, with
                                    filler samples before it
=================================== ============================================

Corner cases and streams
------------------------

The tests of ``test_bba_corners`` and ``test_bba_stream`` are listed below.
Each runs checked jobs and adds the check named.

=========================================== ====================================
Test                                        Added check
=========================================== ====================================
``doppler_half_bin``                        peak in one of the two bins at half
                                            a bin
``window_wraps_code_end``                   window across the end of the code,
                                            peak on the right hypothesis
``secondary_transition_in_segment``         511-chip code, S = 2,046, a
                                            secondary transition inside a
                                            segment with wipe-off
``strong_signal_block_exponent``            smallest block exponent 0 and a
                                            spread of exponents
``eight_slots_job_on_slot_7``               all slots loaded, job on slot 7,
                                            replica words read back
``short_code_alias``                        127-chip code, second peak is the
                                            alias 254 hypotheses away
``weak_half_bin_zero_carrier``              weak peak at half a bin with a zero
                                            carrier word, K = 8
``l32_then_l16_no_sample_lost``             L = 32 then L = 16 at M = 32, 33 and
                                            34 on one stream, back to back
``l16_then_l32_other_slot_backpressure``    L = 16 then L = 32 on another slot,
                                            TREADY high one cycle in three
``ready_low_across_jobs``                   TREADY low over eight jobs: one
                                            report each in order, OVERRUN
                                            reports empty, a later job DONE
``long_hold_seven_jobs``                    TREADY low from reset over seven
                                            jobs until both buffers hold an
                                            L = 32 segment: DONE reports in
                                            order, no assertion fired
=========================================== ====================================

Control, abort and statistics
-----------------------------

The tests of ``test_bba_control``, ``test_bba_abort``, ``test_bba_false_alarm``
and ``test_bba_random`` are listed below.

======================================= ============================================
Test                                    What it checks
======================================= ============================================
``timestamp_inside_previous_dwell``     a job timed inside the running dwell is
                                        LATE, a job timed for the next sample runs
                                        with no sample lost, reports in order
``reset_in_mid_job``                    reset in a K = 2 job: no report, APB access
                                        and samples in the first cycle after the
                                        internal reset, slots cleared, a new job
                                        clean
``input_overflow``                      six samples in six cycles: INPUT_OVERFLOW
                                        set and cleared, the sample count kept, the
                                        next job clean
``reset_in_mid_report``                 reset while a report leaves: the fragment
                                        has no TLAST and the next report starts
                                        with sequence 0
``replica_access_during_job``           replica reads and writes of an idle slot
                                        while a job fetches chips
``abort_queued_jobs``                   queued jobs aborted by tag and by abort-all
                                        give bit-exact ABORTED reports, and
                                        ABORT_MISSED is set only by a tag that
                                        matches nothing
``abort_running_while_fft_drains``      the running job aborted in its second
                                        segment, a later job clean
``abort_all_running_and_queued``        abort-all ends the running job and two
                                        queued jobs, each with its report
``noise_k1``, ``noise_k4``              fraction of cells over the threshold for a
                                        false-alarm rate of 10^-2 within 20% of the
                                        chi-square rate, over at least 10,000 cells
``random_jobs_a``, ``random_jobs_b``    sixteen random jobs on fixed seeds: M at
                                        and around each shift change, both L, K up
                                        to 4, any slot, carrier, Doppler rate,
                                        secondary code and input jitter
======================================= ============================================

Heavy and unit tests
--------------------

``test_bba_gain`` (``make test-heavy``, about 25 minutes) measures the mean
peak-to-floor gain over 20 seeds at four Doppler offsets against 10 log10(ML)
and both sinc losses within 1 dB. It is not part of ``make test`` or
``make coverage``. The FFT and the detector sweep have unit testbenches of
their own (``make test-unit``). The FFT tests send random frames, length
changes, gaps, lone frames, full-scale and stepped-phase frames, inputs beyond
the normalized range and resets in traffic. The sweep tests cover noise with a
peak, neighborhood edges, ties, extreme thresholds, second peak order and a
full report register.

Cover points
============

The cover points of the test plan are concurrent cover properties in
``dv/coverage/bba_cover.sv``, bound into ``bba_top`` by
``dv/coverage/bba_cover_bind.sv``. They are compiled in the coverage build
only. The cover points and their counts in the run of section 6 are listed
below.

=============================== =================================================== =======
Cover point                     Event                                               Count
=============================== =================================================== =======
``cover_report_done``           first beat of a report with status DONE             181
``cover_report_aborted``        first beat of a report with status ABORTED          72
``cover_report_late``           first beat of a report with status LATE             28
``cover_report_overrun``        first beat of a report with status OVERRUN          5
``cover_job_l16``               a job starts with L = 16                            214
``cover_job_l32``               a job starts with L = 32                            25
``cover_job_k1``                a job starts with K = 1                             214
``cover_job_k_many``            a job starts with K > 1                             25
``cover_segment_later``         first dump of a segment other than the first        758
``cover_start_after_last``      a job starts on the sample after the previous
                                job's last one                                      51
``cover_back_to_back_l_change`` the same, with L different from the previous job    6
``cover_window_wrap_preload``   the window preload steps back across chip 0         286
``cover_window_wrap_running``   the running window moves forward across the end
                                of the code                                         65
``cover_secondary_change``      the running window enters a secondary chip of the
                                other sign                                          13
``cover_input_fifo_full``       the input FIFO is full                              229
``cover_result_held_long``      TVALID high and TREADY low for more than 100 cycles 474,794
``cover_abort_running``         a job taking samples ends ABORTED                   52
``cover_late_decision``         the ingress decides LATE                            28
``cover_apb_error``             an APB transfer ends with PSLVERR                   110
``cover_irq_rise``              ``irq_o`` rises                                     29
=============================== =================================================== =======

``cover_result_held_long`` counts every cycle past the hundredth of a hold.

Coverage
========

Method
------

``make coverage`` builds the harness, the RTL with its bound checkers and the
cover module once under Verilator, with line and user coverage and assertions
on. It runs the ten default test modules (regs, regs2, jobs, corners,
stream, control, abort, jobctl, false_alarm and random) in parallel on that
build, each from
seed 1 with every register starting random, and merges their coverage data.
The merged data is written as lcov info and read by
``dv/coverage/coverage_check.py``. The target fails when a run fails or leaves
no data, when a line of the info file is not understood, when an exclusion has
no reason or covers a line or branch that was hit, when line or branch
coverage of the RTL is below 90%, or when a cover point has a zero count.

The figures count the sources under ``rtl/`` and leave out the bound
checkers, the bind files and the macro models. Verilator counts the statements
of procedural blocks and functions. Continuous assignments are not counted,
so files that hold only assignments and instances (``bba_top.sv``,
``bba_sequencer.sv``, the RAM wrapper, the twiddle ROM and two packages) do
not appear. A line is covered when any of its points was hit. The branch
figure counts every branch entry of the info file, one for each arm of an
``if``, ``case`` or conditional operator in each module instance, and one for
each point of a line that holds more than one. Arms of a module that is
instantiated several times are therefore counted per instance.

Results
-------

The figures measured by ``make coverage`` on the default build are given
below. The whole target took 405 seconds inside ``make ci`` on a shared
8-core machine. Every test of the ten modules passed.

========================= ================ ================
Measure                   Covered          Figure
========================= ================ ================
Lines                     2,093 of 2,099   99.7%
Branches                  993 of 1,028     96.6%
Cover points              20 of 20         100%
========================= ================ ================

Exclusions
----------

Every exclusion is listed in ``dv/coverage/exclusions.txt`` with its reason on
the same line. Fifteen lines and branches in 14 entries are excluded, in
four groups:

- the mix clamp at -32 and 31, because a 4-bit sample times a sine table entry
  of at most 40 gives a mixed value of at most 29 in magnitude;
- the dump clamp at +/-2,047, because a dump after its shift is at most 1,856
  in magnitude at every M;
- the power input clamp, because a normalized FFT input is below 2^16 per
  component and the FFT keeps every value below about 92,700, while the clamp
  needs 131,070, and the lower clamp equals the rounded value of the most
  negative input;
- default arms of state and decode cases that no encoding reaches, and the
  branches that clear features only in the stripped build.

The mix and power clamps sit in function arms that Verilator does not count
(section 6.4), so their inputs were also watched by a monitor in a separate run
of the eight modules then in the suite, which never saw a value beyond either clamp.

Not covered
-----------

The misses that remain in the figures are listed below.

=========================================== ====================================
Where                                       Reason
=========================================== ====================================
``bba_pkg.sv`` (``dump_shift``),            Verilator places the counter of an
``bba_detector_sweep.sv`` (``pick``),       ``if`` arm or ``case`` arm that ends
``bba_nc_accum.sv`` (``row_exponent``)      in ``return`` after the return, so
                                            it reads zero although the arm runs
                                            (M above 256 is used by the random
                                            jobs and checked bit for bit)
``bba_fft_rotator.sv``, twiddle             the same counting fault hides the
saturation                                  arm, and a monitor saw saturating
                                            products on pipeline contents that
                                            carry no valid point, so the lines
                                            are not excluded
``bba_fft_butterfly.sv``, ``-j`` rotation   three stages are built without the
and ``bba_fft_delay.sv``, loop body         ``-j`` rotation, and one delay line
                                            has a single stage, so these points
                                            cannot be hit in those instances
``bba_replica_port.sv``, waiting arms       no replica access had to wait for
                                            the macro while a job fetched chips
``bba_window_preload.sv``, claim with swap  a window claim and swap in the same
                                            cycle did not occur
=========================================== ====================================

A hit of a saturation line does not show that a valid point reached it,
because the counters also count evaluations on pipeline contents without a
valid point. The contribution clamp is counted as hit for this reason.

The stripped build is tested by ``make test-stripped`` but its coverage is not
measured, and ``test_bba_gain`` and the unit testbenches are not part of the
coverage run.

Gate-level runs
===============

``make gl`` runs the synthesized netlist of the default build in the
simulator with the kit's cell models and no timing, every register starting
unknown. It is not part of ``make ci``. Two checks are made.

``gl-test`` runs ``bba_tb_top`` with ``BBA_NETLIST`` defined, which drops the
parameters of ``bba_top`` and the internal check points, and the test module
``test_bba_gl``. One job with M = 32, L = 16, K = 1, a 311-chip code and a
window that wraps across the end of the code is run against a signal at
hypothesis 200 and -3.4 bins. Every report beat is compared with the
fixed-point model, the peak with the float model, and the report latency with
the 14,000-cycle bound.

``gl-reset`` runs ``bba_gl_reset_tb``. Reset is held for 8 cycles from time 0
with the inputs idle. ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``,
``m_axis_tlast_o`` and ``irq_o`` must be known on every cycle from the first
edge on and low while the internal reset is asserted. The ID register is read
in the first cycle after the internal reset ends and must give the value of
the default build. The outputs are then watched for 16,384 idle cycles, in
which the stream and the interrupt must stay low.

The routed netlists are not simulated. They are covered by the equivalence
proofs of ``make eq``.
