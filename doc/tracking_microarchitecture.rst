======================================================
Brownbul-ACQ tracking channel bank: microarchitecture
======================================================

.. sectnum::

Units
=====

The tracking bank is built from seven units below ``bba_trk_top``. The
package ``bba_trk_pkg`` holds their widths and the structures that pass
between them. Each unit sits in its own folder under ``rtl/trk/`` with a
synthesis file list and a simulation file list that adds its checkers.

================ ======================== ==========================================
Unit             Module                   Function
================ ======================== ==========================================
Ingress          ``bba_trk_ingress``      input FIFO, sample counter, gap mark,
                                          free-running sweep
Code store       ``bba_trk_code_store``   one 256 x 256 macro, chip fetches, APB
                                          window with read-modify-write
Channel pipeline ``bba_trk_channel``      channel states and commands, carrier and
                                          code NCOs, mix, chip window, epochs and
                                          dumps, pending aiding and loop updates
Correlators      ``bba_trk_correlator``   early, prompt and late accumulators and
                                          the 48-entry dump queue
Loop processor   ``bba_trk_loop``         normalization, CORDIC, discriminators,
                                          loop filters, lock detectors, stages
Record unit      ``bba_trk_record``       record beats, record FIFO, drops,
                                          sequence numbers, AXI4-Stream
Control          ``bba_trk_control``      APB4 slave, registers, profiles, slots,
                                          command checks, status and interrupt
================ ======================== ==========================================

Every unit has ``clk_i`` and the synchronized ``rst_ni`` from the top, which
holds ``bba_reset_sync``. The RAM wrappers ``bba_ram_sp`` and ``bba_ram_2p``
map arrays over 4,096 bits to the ASAP7 macros.

The dump queue and the record FIFO are both ``bba_ram_fifo``, a FIFO in the
one-read one-write RAM wrapper. Because the RAM answers a read one cycle
later, the FIFO keeps a head and a spare register and issues a read whenever
the two, with the read in flight, would otherwise hold fewer than two entries
after this cycle's pop. An entry pushed into an empty FIFO is therefore
offered three cycles later, and the FIFO pops one entry every cycle while it
holds three or more. The record FIFO keeps each beat's last flag in flops of
its own (``FlagWidth``), so the 64-bit beats fill whole macro tiles, and its
head copy of the flag is reset. The checker ``bba_ram_fifo_checker`` is bound
to every instance.

Unit ports
==========

The ports between the units are listed below, with their package types.
Ports named after two units carry data from the first to the second.

Ingress
-------

The ingress ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``sample_*_i``                  in    as the top              port samples
``ingress_channel_sweep_o``     out   ``sweep_t``             sample of the sweep, slot
                                                              0 to 23, registered
``ingress_control_count_o``     out   32 bits                 sample counter C
``ingress_control_lost_o``      out   1                       pulse: a sample was lost
=============================== ===== ======================= ==========================

``slot`` counts 0 to 23 from the first cycle after reset and then every
cycle. ``valid``, ``number``, ``gap`` and the sample change only when
``slot`` is 0, and they hold for the whole sweep. A sweep without a sample
(``valid`` low) carries in ``number`` the sample counter C of its first
cycle, which a stopping channel compares with its stop count.

Code store
----------

The code store ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``channel_store_fetch_i``       in    ``fetch_req_t``         chip fetch
``store_channel_fetch_o``       out   ``fetch_rsp_t``         chip, ``FetchLatency``
                                                              cycles after the fetch
``control_store_access_i``      in    ``code_access_t``       APB access, held until ready
``store_control_ready_o``       out   1                       pulse: access done
``store_control_rdata_o``       out   32 bits                 read data with ready
=============================== ===== ======================= ==========================

Chip k of slot s lies in row 8 s + k / 256, bit k mod 256. Word w of a slot
in the APB window is row 8 s + w / 8, bits 32 (w mod 8) + 31 to 32 (w mod 8).
A fetch has the macro in its cycle, and the APB access takes a cycle without
a fetch. A write reads the row, merges the strobed bytes and writes it back.
The macro address, write data and address select (``select`` of
``fetch_req_t``) come from flops without asynchronous reset, and each enable
term from one flop that the reset clears, so a reset between clock edges can
only drop the enables.

Channel pipeline
----------------

The channel pipeline ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``ingress_channel_sweep_i``     in    ``sweep_t``             sweep sample
``control_channel_command_i``   in    ``command_t``           start, stop or aiding
``control_channel_cfg_i``       in    ``chan_cfg_t`` [24]     start fields
``control_channel_run_i``       in    ``run_cfg_t`` [24]      run-time fields
``control_channel_slots_i``     in    ``slot_cfg_t`` [32]     slot lengths and codes
``control_channel_if_word_i``   in    32 bits                 ``IF_WORD``
``channel_store_fetch_o``       out   ``fetch_req_t``         chip fetch
``store_channel_fetch_i``       in    ``fetch_rsp_t``         fetched chip
``channel_corr_op_o``           out   ``corr_op_t``           one correlator step a cycle
``loop_channel_update_i``       in    ``update_t``            loop words and their sample
``record_channel_stopped_i``    in    1                       pulse: STOPPED record done
``record_channel_stopped_ch*``  in    5 bits                  its channel
``channel_control_state_o``     out   ``chan_state_e`` [24]   channel states
``channel_control_gen*_o``      out   8 bits [24]             generations
``channel_control_error_o``     out   1                       pulse: update missed
=============================== ===== ======================= ==========================

The command is valid for one cycle, and the pipeline takes it in that cycle.
The channel state changes in the cycle after a command, so the next APB
access sees it.

Correlators
-----------

The correlator ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``channel_corr_op_i``           in    ``corr_op_t``           correlator step
``corr_loop_valid_o``           out   1                       queue not empty
``corr_loop_entry_o``           out   ``queue_entry_t``       oldest queue entry
``loop_corr_ready_i``           in    1                       pop the oldest entry
=============================== ===== ======================= ==========================

The queue holds 48 entries and never fills, because each channel has at most
one dump and one STOPPED entry outstanding.

Loop processor
--------------

The loop processor ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``corr_loop_valid_i``           in    1                       queue entry present
``corr_loop_entry_i``           in    ``queue_entry_t``       queue entry
``loop_corr_ready_o``           out   1                       pop
``control_loop_profiles_i``     in    ``profile_t`` [4]       loop profiles
``loop_channel_update_o``       out   ``update_t``            update, one cycle
``loop_record_valid_o``         out   1                       record present
``loop_record_record_o``        out   ``record_t``            record fields
``record_loop_ready_i``         in    1                       record taken
``loop_control_status_o``       out   ``lock_status_t`` [24]  status after the last update
``loop_control_change_o``       out   24 bits                 pulse: stage or lost change
=============================== ===== ======================= ==========================

The processor accepts a dump at least every 64 cycles and sends its update
within 512 cycles of the pop. A STOPPED entry passes to the record port in
order behind the channel's dumps, without an update.

Record unit
-----------

The record unit ports are listed below.

=============================== ===== ======================= ==========================
Port                            Dir   Type                    Meaning
=============================== ===== ======================= ==========================
``loop_record_valid_i``         in    1                       record present
``loop_record_record_i``        in    ``record_t``            record fields
``record_loop_ready_o``         out   1                       record taken
``control_record_tags_i``       in    16 bits [24]            channel tags
``record_channel_stopped_o``    out   1                       pulse: STOPPED written or
                                                              dropped
``record_channel_stopped_ch*``  out   5 bits                  its channel
``m_axis_*``                    --    as the top              record stream
``record_control_beats_o``      out   9 bits                  beats in the FIFO
``record_control_dropped_o``    out   1                       pulse: a record was dropped
=============================== ===== ======================= ==========================

Control
-------

The control unit holds the APB4 ports and ``irq_o`` of the top and the
counterparts of every port above that names ``control``.

Schedule
========

In cycle c of a sweep, the channel pipeline reads channel c's state and
the sweep's sample, and it writes the state back before cycle c of the next
sweep. Its depth is below 24 cycles, and it never stalls. The correlators
take channel c's step a fixed number of cycles later, so the accumulators of a
channel are read and written once per sweep. The fetch of channel c is issued
in its own cycle, and its chip returns ``FetchLatency`` cycles later, well
before the chip is needed four samples on.
