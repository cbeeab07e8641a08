==============================================
Brownbul-ACQ: design review
==============================================

.. sectnum::

Acquisition engine
==================

The acquisition engine's plan was reviewed before design work by reviewers
who had only the requirements and the plan, and a second reading of the plan
added four more cases. Later changes are entered the same way: one of the
fixed-point definition found by the tests, and rows 16 and 17, found in the
released design. Each finding below gives the failing case, its severity,
the fix that is now part of the specification and the test that covers it.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 38 10 26 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - A job timed inside the previous dwell is switched in too early, or
       waits 2^32 samples for the counter to come round, and an unsigned
       passed-test fails across the counter wrap.
     - hang or corruption
     - The start rule is applied on every sample with a signed 32-bit
       difference, a job that cannot start on its sample is LATE, and
       timestamps are at most 2^31 - 8 samples ahead.
     - ``test_bba_control.timestamp_inside_previous_dwell``,
       ``test_bba_jobctl`` (counter wrap)
   * - 2
     - An OVERRUN job left a buffer in WRITE and its map hold was never
       released, so every later job overran. Five jobs could need four
       contexts.
     - hang, lost report
     - OVERRUN is cleaned up like abort, a map token replaces the sweep gate,
       a report register decouples the map from the result FIFO, and job
       records replace the context limit.
     - ``test_bba_stream.ready_low_across_jobs``,
       ``test_bba_control.input_overflow``
   * - 3
     - An abort meant for one job lands a cycle after its last sample and
       aborts the next job.
     - wrong job aborted
     - Abort names a job tag, an abort that finds no abortable job sets
       ``ABORT_MISSED``, and an abort-all bit is provided.
     - ``test_bba_abort``, ``test_bba_jobctl`` (abort swept over the cycles
       around a job boundary and around a head job's start)
   * - 4
     - A reset in the middle of a report leaves a fragment that a consumer
       outside the reset joins to the next report.
     - corrupted report
     - Every report starts with a start code, its beat count and a
       sequence number.
     - ``test_bba_control.reset_in_mid_report``
   * - 5
     - The secondary chip stepped once per code period instead of once per
       millisecond, 4 to 16 times too fast for the test codes.
     - missed requirement
     - A per-slot secondary chip length S and a position counter modulo S
       beside the chip index.
     - ``test_bba_corners.secondary_transition_in_segment``
   * - 6
     - Halving every FFT stage bounds the magnitude but not the components,
       so a stepped-phase full-scale frame wraps the 18-bit word.
     - data corruption
     - One guard bit above the normalized input and saturation at the
       twiddle outputs, the same in the model.
     - ``test_fft`` (unit) with full-scale diagonal and stepped-phase
       frames, ``test_bba_corners.strong_signal_block_exponent``
   * - 7
     - A 256 x 32 replica macro holds only four of the eight slots.
     - missed requirement
     - One 256 x 64 macro with 64 chips per word.
     - ``test_bba_corners.eight_slots_job_on_slot_7``
   * - 8
     - The job-boundary hold of the map applies up to M x L = 548 at L = 16,
       not only at 512 samples.
     - lesser
     - Condition restated; the worst single-segment report comes within
       7,584 cycles.
     - ``test_bba_stream.l32_then_l16_no_sample_lost``,
       ``test_bba_jobctl``
   * - 9
     - A full input FIFO adds up to 72 cycles to the report latency.
     - lesser
     - Budget row annotated; 13,308 cycles worst case at L = 32.
     - ``test_bba_jobs.job_l32_k1`` (last sample behind a full input FIFO)
   * - 10
     - Codes shorter than 192 chips appear more than once in the window, so
       the second peak is an alias of the peak.
     - lesser
     - Stated in the specification, and the tests expect it.
     - ``test_bba_corners.short_code_alias``
   * - 11
     - LATE and aborted jobs have nowhere to wait for their turn to report,
       so a LATE job at the queue head makes a correctly timed job behind
       it LATE too, and waiting records have no bound.
     - lost report
     - Sixteen job records in submission order, taken at submit and freed
       when the report enters the result FIFO. LATE and aborted jobs leave
       the queue at once, and a submit is refused when every record is in
       use.
     - ``test_bba_control.timestamp_inside_previous_dwell``
   * - 12
     - A code slot rewritten while a queued or running job uses it gives a
       wrong peak with no error.
     - data corruption
     - Writes to the slot registers and replica RAM of a slot in use are
       refused with ``pslverr_o``, and a submit checks the window start
       against the slot's lengths.
     - ``test_bba_regs.submit_refusals``, ``test_bba_regs2``
   * - 13
     - The asynchronous reset release was not synchronized, so flops could
       leave reset on different edges.
     - corrupted state
     - A wrapped two-stage reset synchronizer releases every flop on the
       same edge, and no port accepts a transfer while it holds reset.
     - ``test_bba_control.reset_in_mid_job``
   * - 14
     - The direction of the code window was open, and the preload text
       contradicted the shift rule.
     - wrong code phase
     - Hypothesis n is n half-chips earlier than the window start, and the
       preload fills the window walking back from the window start.
     - ``test_bba_jobs``: single jobs with the signal placed at a chosen
       hypothesis

   * - 15
     - A carrier word of zero holds the mixer's phase where 40 x / 16 ties
       for every odd input, so a fixed tie direction moves weak peaks by up
       to 0.4 dB against the float model, ties up through a steady offset
       and ties to even through a 20% gain loss on inputs of +/-1.
     - missed requirement
     - Ties round up on even job samples and down on odd ones.
     - ``test_bba_corners.weak_half_bin_zero_carrier``,
       ``test_bba_gain.weak_peaks_static_carrier``
   * - 16
     - A reset asserted while a replica write waits behind the fetches clears
       the fetch request before the write state, so the macro enable rises
       while its address moves toward slot 0, row 0. The merge word can land
       in a row of another slot, and a later job correlates against a wrong
       code with no status to show it.
     - data corruption
     - The macro's address and write data come only from flops without an
       asynchronous reset, and both enables are gated by one flop that the
       reset clears, so a reset assertion can change only the enables.
     - ``make lint-ram-pins`` (fails on any asynchronously reset flop or
       reset path in the cone of the address or write data)
   * - 17
     - After a long hold of TREADY both corner-turn buffers hold a finished
       segment that needs a whole pass once the map is released, so the
       checker's report bound of 14,064 idle cycles fires although every
       report is right.
     - false failure
     - The report bound applies while no beat has waited since the last
       time every job had reported. After a wait the bound adds the map's
       sweep and one report bound per buffer.
     - ``test_bba_stream.long_hold_seven_jobs``

Checks that held
----------------

The reviewers recomputed the accumulator and dump widths, 24-bit accumulation
over 64 segments, the 38-bit sum, the port schedules of the corner-turn and
map macros, the sweep rate, the ping-pong turnaround for chains of L = 32 and
L = 16 jobs and the report budget of 13,236 cycles at L = 32, and found them
sound. The 6-bit mix costs about 0.12 dB rms on a peak at threshold.

Tracking channel bank
=====================

The plan of the tracking channel bank was reviewed before design work by a
reviewer who had only the requirements and the plan. Findings TR-1 to TR-5
below come from that review. The rows after them are changes of the
specification that the model, the proofs and the tests found while the block
was built, and TR-12, found in the released design, entered the same way.

.. list-table:: Tracking bank findings
   :header-rows: 1
   :widths: 6 38 10 26 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - TR-1
     - 24 channels on one slot with one code word advance on the same sample
       and need 24 chip fetches in one sweep. A port sized for the average
       rate serves the last of them two sweeps late, when the early replica
       already needs the chip.
     - data corruption
     - Each channel fetches in its own cycle of the sweep, so the port sees at
       most one fetch per cycle. An APB access to the code store waits with
       PREADY low for a cycle without a fetch.
     - ``test_trk_many.all_channels_dump_on_one_sample`` (24 channels at
       2^30 on one slot while APB loads another slot, bit-exact)
   * - TR-2
     - A 24-entry dump queue has no room for STOPPED entries when all 24
       channels dump on one sample and two of them are stopped in that
       sweep. A lost STOPPED entry leaves its channel out of IDLE for good.
     - hang, lost record
     - The queue holds 48 entries, a channel returns to IDLE only once its
       STOPPED record is written or dropped, and STOPPED entries pass the
       loop processor in one cycle.
     - ``test_trk_many.all_channels_dump_on_one_sample`` (stops of four
       channels in the sweep of the simultaneous dumps, immediate restart);
       ``make formal-trk-outcome``
   * - TR-3
     - Promotion from pull-in on phase lock never happens with an FLL alone,
       which leaves the carrier phase wherever it settles.
     - missed requirement
     - Promotion on frequency lock for P updates, demotion after F updates
       with neither lock, phase lock reported as its own flag.
     - ``test_trk_track.pull_in_data_and_pilot`` (noiseless, 0.2/T, 45
       degrees, data and pilot)
   * - TR-4
     - Starts, aiding commits and updates that fire on equality with a sample
       number hang for 2^32 samples when that sample is lost.
     - hang, wrong result
     - Every port sample is numbered, a lost one too, and each trigger fires
       on the first processed sample with a signed n - T >= 0.
     - ``test_trk_lost.overflow_loses_start_aiding_and_update_samples``
   * - TR-5
     - Run-time changes such as N after bit synchronization conflict with
       fields writable only while IDLE, and a write can be lost against the
       loop processor's write-back.
     - missed requirement, wrong result
     - Start fields split from run-time fields, which are shadowed, latched
       at the next dump and carried in the dump's queue entry. The FLL output
       is zero on the first dump after a change of N.
     - ``test_trk_runtime.n_1_to_20_with_stage_force_and_profile``
   * - TR-6
     - A stop that takes effect from the channel's next sample, and an
       immediate start from the first sample after the chip load, depend on
       internal timing, so the records of a run cannot be predicted from the
       port.
     - untestable behaviour
     - A stop carries the sample count of its access and the channel
       processes every sample below it. An immediate start is timed at the
       count plus 8. The STOPPED record carries the stop's count.
     - ``test_trk_many``, ``test_trk_random`` (records bit-exact with the
       model through stops and restarts)
   * - TR-7
     - A timed start with the plan's minimum lead of 4 samples can meet its
       sample before the four chips are loaded, one fetch per sweep, behind a
       full input FIFO.
     - wrong result
     - The minimum lead of starts and aiding commits is 8 samples.
     - ``test_trk_regs.command_refusals`` (leads of 7 and 8)
   * - TR-8
     - A timed start with a lead near 2^31 can begin on a sample that is still
       in the input FIFO, because that sample lies more than 2^31 behind T.
       Found by the sample-order proof.
     - wrong result
     - Leads above 2^31 - 8 are refused (lowered further by TR-10).
     - ``make formal-trk-samples``
   * - TR-9
     - The frequency lock filter starts a run at zero, so it reads as lock on
       the first updates, before the FLL has measured anything, and a channel
       with a small P is promoted at once.
     - wrong result
     - Frequency lock needs a valid FLL in the update, and the first valid FLL
       of a run loads the filter directly.
     - ``test_trk_model.test_stage_machine``, ``make test-trk-unit-loop``
   * - TR-10
     - While samples are lost, the sample counter runs ahead of the samples
       still waiting, so a sample can reach a channel up to 120 numbers
       behind C (96 cycles in a full FIFO and 24 in the sweep). A lead just
       under 2^31 then makes such a sample look due. Found by the invariants
       of the sample-order proof.
     - wrong result
     - Leads of starts and aiding commits above 2^31 - 128 are refused.
     - ``test_trk_regs.command_refusals`` (leads of 2^31 - 128 and
       2^31 - 127), ``test_trk_corners.largest_lead_behind_lost_samples``
   * - TR-11
     - A stop accepted while an empty sweep was under way stopped the channel
       on that sweep, so a sample below C that arrived after the sweep started
       was never processed, and a dump due on it gave no record. Found by the
       sample-order proof.
     - wrong result
     - An empty sweep carries the sample count of its first cycle as its
       number, and a stopping channel stops on the first sweep whose number
       n satisfies n - C >= 0, with or without a sample.
     - ``test_trk_corners.stop_during_empty_sweep``,
       ``make formal-trk-samples``
   * - TR-12
     - A reset asserted while a code store write waits for a cycle without a
       fetch clears the fetch valid and the access registers at slightly
       different times, so the macro can write the merge row at a partly
       cleared address, a row of another slot.
     - data corruption
     - The macro's address and write data come only from flops without an
       asynchronous reset, and each term of its enables holds a flop that
       the reset clears, so a reset assertion can only take the enables low.
     - ``make lint-ram-pins``

Checks that held
----------------

The review recomputed the budgets of the plan and found them sound: one wide
add per stage at 2,546 ps, a channel pipeline of about 18 stages under the
24-cycle sweep, the 32 x 24 ratio product in three stages, one pending update
per channel because an epoch lasts at least 508 samples, 24 updates inside the
3,072-cycle deadline, 240 record beats per 508 samples against 12,192 cycles,
26-bit accumulators for 20 ms of a 2,046-chip code, one 256 x 256 macro for 32
slots of 2,048 chips, and a counter wrap of 262 s against a timestamp window
of 131 s. The block as built takes 42 cycles per update and 8 pipeline stages
per channel.

Interference-mitigation front end
=================================

The plan of the front end was reviewed before design work by a reviewer who
had only the requirements and the plan. Findings IM-1 to IM-5 and the two
lesser findings L-1 and L-2 come from that review. The rows after them are
changes of the specification that the model found while the block was
built, entered the same way.

.. list-table:: Front end findings
   :header-rows: 1
   :widths: 6 38 10 26 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - IM-1
     - Blanked samples entered the notch stages as zero. With a tone 40 dB
       above the noise, the zero on the tone and b = 8, a 128-sample blank
       lets the filter state decay to 0.61, so after each DME pulse the tone
       leaks at about -8 dB for a few hundred samples.
     - wrong result
     - A blanked sample enters a stage as its own prediction (a = p), with no
       adaptation and no power update, and leaves as zero.
     - ``test_im_pulses.pulses_over_engaged_notch``
   * - IM-2
     - The delay line advanced per accepted sample, so when the input stops
       after a dwell's last sample, the last 16 samples stay inside, and a
       commit during the stop locks out every later commit.
     - hang
     - The delay line advances every sweep with empty entries, and the
       latency is fixed at 416 cycles from the sweep start.
     - ``test_im_stream.input_stops``,
       ``test_im_events.stopped_and_bunched_input``
   * - IM-3
     - A commit rule built from arrived samples accepts a second commit up to
       72 cycles early under a standing FIFO backlog and overwrites the bank
       that the waiting samples still use.
     - wrong result
     - Samples live at most 512 cycles from arrival to output, and a commit
       within 576 cycles of the previous accepted one is refused.
     - ``test_im_lockout.lockout_bounds``,
       ``test_im_events.lockout_at_its_bound``
   * - IM-4
     - The floor averages only unblanked samples and settles low. Below a
       threshold factor of 4 it collapses until nearly every sample is
       blanked.
     - unmeetable target, hang
     - The threshold factor is at least 4 (0x0400), and the false-blanking
       target is stated for f of at least 8 and T from 6 to 8.
     - ``test_im_blanker.lowest_threshold_and_floor``,
       ``test_im_regs`` (range refusals)
   * - IM-5
     - A suspension that ends at the first non-exceeding sample lasts about
       10 samples after a 20 dB noise step and moves the floor about 1%, so
       recovery takes seconds at the largest settings.
     - hang
     - A suspension lasts at least 4 x 2^f samples before a non-exceeding
       sample can end it.
     - ``test_im_blanker.noise_step_suspension``
   * - L-1
     - Averages cleared at a stage start compare 0 with 0, which would engage
       the stage once.
     - lesser
     - No engagement decision before the warm count reaches 4 x 2^t, and
       both comparisons are strict.
     - ``test_im_tone``, ``test_im_events.commit_when_a_stage_engages``
   * - L-2
     - A stage's output can reach twice its input, so a cascade sized by the
       input overflows.
     - lesser
     - Widths sized from \|a| <= max|x| / (1 - beta) and \|y| <= 2 max|x| per
       stage, checked by the model on every value.
     - ``test_im_limits``
   * - IM-6
     - A zero that leaves the unit circle was moved inward by 2^-8 of itself.
       On a tone the zero runs out to the circle every few tens of samples,
       so the notch saw-tooths and its depth at the reset settings was about
       19 dB, short of the 30 dB target. Found by the model.
     - missed requirement
     - The inward move is 2^-16 of the zero, which keeps \|z| <= 1 and gives
       over 50 dB on the model.
     - ``test_im_tone``, ``test_im_limits.zero_limit_inward_move``
   * - IM-7
     - With an engage ratio of 4, a stage that cancels one of two equal
       tones sees a ratio of 2 and never engages, so no stage engages on two
       comparable tones. Found by the model.
     - missed requirement
     - The engage and release ratios reset to 1.5 and 1.25.
     - ``test_im_tones.two_tones_two_stages``,
       ``test_im_tones.four_tones_four_stages``
   * - IM-8
     - Every stage adapted on its own output, which still holds the tones
       that the later stages cancel. With two tones 35 dB above the noise,
       the other tone moved the zero of stage 0 off its tone and drove it
       against the unit circle, so the tone was left only 25 to 33 dB down.
       The loss reached 10.0 dB on the design (tones at -2.5 and +1.25 MHz)
       and 15.4 dB on the model (+3 and +2 MHz, one of six seeds), against a
       bound of 3 dB. Found by the model.
     - missed requirement
     - An engaged stage adapts on the bank's output, which the design forms
       from the stage's own y less what the later stages take. Both tones
       are then about 56 dB down, and the loss is at most 1.11 dB over
       six seeds and both orders of every pair.
     - ``make model-targets-im``, ``test_im_heavy_tone.two_tones``,
       ``test_im_tones.four_tones_four_stages``
   * - IM-9
     - Each stage subtracted fdiv(p, 2^b), which rounds down, so every
       engaged stage added about 0.5 LSB of DC to each part of its output.
       Once the carrier is removed the offset falls on the strongest lines
       of the code's spectrum. With two tones at -2.5 and +1.25 MHz (seed 8,
       16 ms) the loss was 0.97 dB on the model, 0.19 dB with the offset
       taken out of the bank's output and 0.14 dB on the float model.
     - lesser
     - The subtracted term is rnd(p, b), rounded to nearest, in a, in y and
       in the take that each stage exports for the bank's output.
       The two-tone loss is then -0.02 to 0.34 dB over six seeds and both
       orders of every pair, the one-tone loss at most 0.23 dB on the model,
       and the run above loses 0.12 dB.
     - ``make model-targets-im``, ``test_im_heavy_tone.two_tones``,
       ``test_im_model.test_stage_first_samples_by_hand``

Checks that held
----------------

The review found 16 of the 24 multiplier slots of a sweep used, a stage loop
of about 15 cycles with products of about 3 cycles, inside the 24-cycle
sweep, and one addition per stage on the chain between stages.
