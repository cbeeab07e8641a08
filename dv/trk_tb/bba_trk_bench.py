# =============================================================================
# bba_trk_bench.py : model-checked test sequences on the tracking bank
# =============================================================================

import cocotb
from cocotb.triggers import Timer

from common.bba_harness import CLOCK_PERIOD_NS
from model import bba_trk_model

import bba_trk_regs as regs
import bba_trk_timing as timing
from bba_trk_env import Access, TestbenchError, TrkEnv
from bba_trk_ingress import Ingress
from bba_trk_scoreboard import KIND_DUMP, Scoreboard, parse_record

# APB limits of the specification
CODE_STORE_WAIT_LIMIT = 128
REFILL_CYCLES = 50000

# Cycles the loop updates and the record FIFO need after a channel's last
# dump before its record is surely out: the updates of 24 dumps and a
# STOPPED entry each, plus the stream at full rate
RECORD_SETTLE_CYCLES = 4000


class Epoch:
    """What the block sees between two resets."""

    def __init__(self, first_cycle: int):
        self.first_cycle = first_cycle
        self.end_cycle = None
        self.ingress = Ingress(first_cycle)
        self.samples = []
        self.fed = 0
        self.beats = []
        self.records = None

    def add(self, cycle: int, i: int, q: int):
        number, lost = self.ingress.take(cycle)
        self.samples.append((cycle, number, i, q, lost))

    def add_many(self, cycles, i_values, q_values):
        numbers, losses = self.ingress.take_many(cycles)
        self.samples.extend(zip(cycles, numbers, i_values, q_values, losses))

    def feed(self, model, count: int):
        """Give the model every sample numbered below count, in order.

        Runs of kept samples go to the model in one call each.
        """
        end = min(count, len(self.samples))
        while self.fed < end:
            _, number, i, q, lost = self.samples[self.fed]
            if lost:
                model.port_lost(number)
                self.fed += 1
                continue
            stop = self.fed + 1
            while stop < end and not self.samples[stop][4]:
                stop += 1
            _, _, i_values, q_values, _ = zip(*self.samples[self.fed:stop])
            model.port_samples(number, i_values, q_values)
            self.fed = stop

    def cut(self, cycle: int):
        """Forget samples at and after cycle, which a reset keeps from the port."""
        keep = self.ingress.count_before(cycle)
        if keep < self.fed:
            raise TestbenchError("reset programmed behind samples the model already took")
        removed = self.samples[keep:]
        self.samples = self.samples[:keep]
        self.ingress = Ingress(self.first_cycle)
        self.ingress.take_many([sample[0] for sample in self.samples])
        self.end_cycle = cycle
        return [(sample_cycle, i, q) for sample_cycle, _, i, q, _ in removed]

    def count_before(self, cycle: int) -> int:
        return self.ingress.count_before(cycle)

    def lost_numbers(self):
        return [number for _, number, _, _, lost in self.samples if lost]


class TrkBench:
    """Harness, ingress rules, model and scoreboard of one test."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.env = TrkEnv(dut)
        self.board = Scoreboard(self.log)
        self.channel_count = int(dut.channel_count.value)
        self.epochs = []
        self.model = bba_trk_model.TrkModel(channel_count=self.channel_count)
        self.model_epoch = 0
        self.max_code_waits = 0
        self._refill_task = None

    @property
    def epoch(self) -> Epoch:
        return self.epochs[-1]

    def model_in(self, epoch: Epoch):
        """The model, with every epoch before this one closed and the model reset."""
        index = self.epochs.index(epoch)
        while self.model_epoch < index:
            done = self.epochs[self.model_epoch]
            done.feed(self.model, len(done.samples))
            done.records = list(self.model.records(clear=True))
            self.model.reset()
            self.model_epoch += 1
        if index < self.model_epoch:
            raise TestbenchError("an access of an epoch the model has closed")
        return self.model

    def cycle(self) -> int:
        return self.env.cycle()

    # =========================================================================
    # Reset
    # =========================================================================
    async def start(self, reset_cycles: int = 6):
        """Reset the block and wait until it leaves reset.

        A test that follows another in the same run finds the block running,
        so every test starts with a reset of its own.
        """
        now = self.cycle()
        if self.env.in_reset():
            first = self.env.program_release(now + reset_cycles)
        else:
            first = self.env.program_reset(now + 2, now + 2 + reset_cycles)
        self.epochs.append(Epoch(first))
        if self._refill_task is None:
            self._refill_task = cocotb.start_soon(self._refill())
        self.log.info(f"ChannelCount {self.channel_count}, out of reset in cycle {first}")
        await self.env.wait_until(first)
        return first

    def program_reset(self, assert_cycle: int, release_cycle: int) -> int:
        """Reset in the future, with samples already queued re-numbered.

        Samples on the port from assert_cycle until the block leaves reset are
        not taken. Returns the first cycle after the reset.
        """
        if assert_cycle <= self.cycle():
            raise TestbenchError("reset programmed in the past")
        first = self.env.program_reset(assert_cycle, release_cycle)
        removed = self.epoch.cut(assert_cycle)
        self.epochs.append(Epoch(first))
        for cycle, i, q in removed:
            if cycle >= first:
                self.epoch.add(cycle, i, q)
        return first

    async def _refill(self):
        while True:
            await Timer(REFILL_CYCLES * CLOCK_PERIOD_NS, unit="ns")
            self.env.refill()

    # =========================================================================
    # Samples
    # =========================================================================
    def play(self, cycles, i_values, q_values):
        """Put samples on the port, each in its own cycle (increasing)."""
        cycles = [int(cycle) for cycle in cycles]
        if cycles and cycles[0] <= self.cycle() + 1:
            raise TestbenchError(f"sample cycle {cycles[0]} is not ahead of cycle {self.cycle()}")
        count = min(len(cycles), len(i_values), len(q_values))
        cycles = cycles[:count]
        i_values = [int(i) for i in i_values[:count]]
        q_values = [int(q) for q in q_values[:count]]
        self.epoch.add_many(cycles, i_values, q_values)
        self.env.queue_samples(cycles, i_values, q_values)

    def play_regular(self, i_values, q_values, start_cycle: int = None, spacing: int = 24):
        """Samples at a fixed spacing from start_cycle; returns the cycle after the last."""
        if start_cycle is None:
            start_cycle = self.next_free_cycle()
        cycles = [start_cycle + spacing * index for index in range(len(i_values))]
        self.play(cycles, i_values, q_values)
        return start_cycle + spacing * len(i_values)

    def next_free_cycle(self, margin: int = 40) -> int:
        """A cycle after every queued sample and at least margin ahead of now."""
        last = self.epoch.samples[-1][0] if self.epoch.samples else 0
        return max(last + 24, self.cycle() + margin)

    def last_sample_cycle(self) -> int:
        return self.epoch.samples[-1][0] if self.epoch.samples else self.epoch.first_cycle

    def samples_taken(self) -> int:
        """Samples numbered so far in this epoch, played or queued."""
        return len(self.epoch.samples)

    def number_at(self, cycle: int) -> int:
        """SAMPLE_COUNT of an access phase in cycle."""
        return self.epoch.count_before(cycle)

    async def wait_played(self, extra: int = 0):
        await self.env.wait_until(self.last_sample_cycle() + 1 + extra)

    # =========================================================================
    # APB
    # =========================================================================
    async def apb(self, accesses):
        """Run accesses and check each against the specification and the model.

        Every access may carry: expect_error (True or False, from the
        specification), model (a write goes to the model, default True) and
        check (a read compared with the model: "value", "error" or None).
        """
        await self.env.transfer(accesses)
        for access in accesses:
            self._after_access(access)
        return accesses

    def _after_access(self, access: Access):
        epoch = self.epoch_of(access.done_cycle)
        count = epoch.count_before(access.done_cycle)
        access.count = count
        kind = "write" if access.write else "read"
        label = f"{kind} 0x{access.address:04x}"
        if access.write:
            label += f" <- 0x{access.data:08x}/{access.strobe:x}"
        label += f" at cycle {access.done_cycle}, C {count}"
        if access.address >= regs.CODE_BASE:
            self.max_code_waits = max(self.max_code_waits, access.waits)
            self.board.expect(access.waits < CODE_STORE_WAIT_LIMIT,
                              f"{label}: code store access took {access.waits + 1} cycles")
        else:
            self.board.expect(access.waits == 0, f"{label}: {access.waits} wait states")
        if access.expect_error is not None:
            self.board.expect(access.error == access.expect_error, f"{label}: PSLVERR "
                              f"{int(access.error)}, {int(access.expect_error)} expected")
        if access.error and not access.write:
            self.board.expect(access.read_data == 0,
                              f"{label}: read data 0x{access.read_data:08x} with PSLVERR")
        if (access.write and access.model) or (not access.write and access.check):
            model = self.model_in(epoch)
            epoch.feed(model, count)
        if access.write and access.model:
            refused = bool(model.apb_write(access.address, access.data, access.strobe,
                                           count=count))
            self.board.expect(access.error == refused,
                              f"{label}: PSLVERR {int(access.error)}, model {int(refused)}")
        check = access.check
        if not access.write and check:
            value, error = model.apb_read(access.address, count=count)
            self.board.expect(access.error == bool(error),
                              f"{label}: PSLVERR {int(access.error)}, model {int(bool(error))}")
            if check == "value" and value is not None and not error:
                self.board.expect(access.read_data == value, f"{label}: read 0x"
                                  f"{access.read_data:08x}, model 0x{value:08x}")

    def epoch_of(self, cycle: int) -> Epoch:
        for epoch in reversed(self.epochs):
            if cycle >= epoch.first_cycle:
                return epoch
        return self.epochs[0]

    async def write(self, address: int, data: int, strobe: int = 0xF, setup_cycle: int = 0,
                    expect_error=False, model: bool = True) -> Access:
        access = make_access(address, True, data, strobe, setup_cycle, expect_error, model)
        await self.apb([access])
        return access

    async def read(self, address: int, check="value", expect_error=False,
                   setup_cycle: int = 0) -> int:
        access = make_access(address, False, setup_cycle=setup_cycle, expect_error=expect_error,
                             check=check)
        await self.apb([access])
        return access.read_data

    async def read_access(self, address: int, check=None, setup_cycle: int = 0) -> Access:
        access = make_access(address, False, setup_cycle=setup_cycle, check=check)
        await self.apb([access])
        return access

    # =========================================================================
    # Configuration
    # =========================================================================
    async def load_slot(self, slot: int, config: "bba_trk_model.SlotCfg"):
        for index, value in enumerate(regs.code_words(config.chips[:config.length])):
            await self.write(regs.code_address(slot, index), value)
        await self.write(regs.slot_register(slot, regs.SLOT_CFG),
                         regs.slot_cfg_word(config.length, config.sec_length))
        await self.write(regs.slot_register(slot, regs.SLOT_SEC_CODE), config.sec_code)

    async def load_profile(self, profile: int, coefficients):
        for index, coefficient in enumerate(coefficients):
            await self.write(regs.profile_stage(index),
                             regs.coefficient_word(coefficient.mantissa, coefficient.shift))
        await self.write(regs.PROFILE_COMMIT, profile)

    async def setup_channel(self, channel: int, config: "bba_trk_model.ChanCfg",
                            run: "bba_trk_model.RunCfg" = None):
        for offset, value in channel_words(config):
            await self.write(regs.channel_register(channel, offset), value)
        if run is not None:
            await self.set_run(channel, run)

    async def set_run(self, channel: int, run: "bba_trk_model.RunCfg", setup_cycle: int = 0):
        accesses = [make_access(regs.channel_register(channel, offset), True, value,
                                setup_cycle=setup_cycle if index == 0 else 0)
                    for index, (offset, value) in enumerate(run_words(run))]
        return await self.apb(accesses)

    async def command(self, channel: int, bits: int, setup_cycle: int = 0, expect_error=False,
                      model: bool = True) -> Access:
        return await self.write(regs.channel_register(channel, regs.CH_COMMAND), bits,
                                setup_cycle=setup_cycle, expect_error=expect_error, model=model)

    async def start_channel(self, channel: int, timed: bool = False, setup_cycle: int = 0,
                            expect_error=False) -> Access:
        bits = regs.COMMAND_START | (regs.COMMAND_TIMED if timed else 0)
        return await self.command(channel, bits, setup_cycle, expect_error)

    async def stop_channel(self, channel: int, setup_cycle: int = 0, expect_error=False):
        return await self.command(channel, regs.COMMAND_STOP, setup_cycle, expect_error)

    async def channel_state(self, channel: int) -> int:
        access = await self.read_access(regs.channel_register(channel, regs.CH_STATUS))
        return access.read_data & 3

    async def wait_idle(self, channels, timeout: int = 40000):
        """Poll CH_STATUS until every channel is IDLE."""
        deadline = self.cycle() + timeout
        pending = list(channels)
        while pending:
            if self.cycle() > deadline:
                raise TestbenchError(f"channels {pending} not IDLE after {timeout} cycles")
            still = []
            for channel in pending:
                if await self.channel_state(channel) != regs.STATE_IDLE:
                    still.append(channel)
            pending = still
            if pending:
                await self.env.wait_cycles(24)

    # =========================================================================
    # Records
    # =========================================================================
    def collect(self):
        for beat in self.env.read_beats():
            epoch = self.epoch_of(beat.cycle)
            self.board.expect(epoch.end_cycle is None or beat.cycle < epoch.end_cycle,
                              f"beat taken in reset at cycle {beat.cycle}")
            epoch.beats.append(beat)

    def seen_records(self, epoch: Epoch = None):
        """Framed records of an epoch so far, without checks."""
        epoch = epoch or self.epoch
        records = []
        current = []
        for beat in epoch.beats:
            current.append(beat.data)
            if beat.last:
                records.append(current)
                current = []
        return records

    def model_records(self, count: int = None):
        """Fields of the model's records, with every sample below count given.

        count defaults to the samples taken by now. Later accesses have a
        count at least as large, so feeding ahead of them is safe.
        """
        epoch = self.epoch
        model = self.model_in(epoch)
        epoch.feed(model, epoch.count_before(self.cycle()) if count is None else count)
        return [parse_record(record["beats"]) for record in model.records()]

    def dumps_between(self, low: int, high: int, channel: int = None):
        """The model's dump samples d with low <= d <= high."""
        return [fields["dump_sample"] for fields in self.model_records(high + 1)
                if fields["kind"] == KIND_DUMP and low <= fields["dump_sample"] <= high
                and (channel is None or fields["channel"] == channel)]

    # =========================================================================
    # Status timing
    # =========================================================================
    def status_events(self, horizon: int) -> list:
        """Status events of every dump of this epoch on a sample taken before the
        horizon cycle. The model takes those samples now, so every later access
        must come after the horizon."""
        epoch = self.epoch
        model = self.model_in(epoch)
        count = epoch.count_before(horizon)
        epoch.feed(model, count)
        return timing.status_events(epoch, model.records(count=count))

    async def check_status_cycles(self, events, event, plan: int):
        """Read CH_STATUS and CHANGE of the event's channel on the cycles of one
        plan around its update, and check the update bits and the CHANGE bit.

        The channel's CHANGE bit must be clear before the update. APB reads
        complete every other cycle, so each plan reads twice:
        0. CH_STATUS in the cycle before the update, CHANGE in the cycle it is set
        1. CH_STATUS in the cycle of the update, CHANGE two cycles later
        2. CHANGE in the cycle before it is set, CH_STATUS two cycles later
        """
        status = regs.channel_register(event.channel, regs.CH_STATUS)
        plans = (((status, -1), (regs.CHANGE, 1)), ((status, 0), (regs.CHANGE, 2)),
                 ((regs.CHANGE, 0), (status, 2)))
        reads = plans[plan % len(plans)]
        before = timing.status_before(events, event)
        accesses = [make_access(reads[0][0], False, setup_cycle=event.cycle + reads[0][1] - 1),
                    make_access(reads[1][0], False)]
        if accesses[0].setup_cycle <= self.cycle() + 2:
            raise TestbenchError(f"status update in cycle {event.cycle} is too close")
        await self.apb(accesses)
        label = f"channel {event.channel} dump {event.sample}, update in cycle {event.cycle}"
        self.log.info(f"{label}: " + ", ".join(
            f"{'CHANGE' if address == regs.CHANGE else 'CH_STATUS'} 0x{access.read_data:08x} "
            f"in cycle {access.done_cycle}" for access, (address, _) in zip(accesses, reads)))
        for access, (address, offset) in zip(accesses, reads):
            cycle = event.cycle + offset
            self.board.expect(access.done_cycle == cycle, f"{label}: read in cycle "
                              f"{access.done_cycle}, {cycle} planned")
            if address == regs.CHANGE:
                bit = (access.read_data >> event.channel) & 1
                expected = int(event.change and cycle >= event.change_cycle)
                self.board.expect(bit == expected, f"{label}: CHANGE bit {bit} in cycle "
                                  f"{cycle}, {expected} expected")
            else:
                bits = access.read_data & timing.STATUS_UPDATE_MASK
                expected = event.status if cycle >= event.cycle else before
                self.board.expect(bits == expected, f"{label}: CH_STATUS update bits "
                                  f"0x{bits:02x} in cycle {cycle}, 0x{expected:02x} expected")

    async def settle(self, cycles: int = RECORD_SETTLE_CYCLES):
        """Wait until the last sample is played and every record is out.

        Every update was ready before its sample, so INTERNAL_ERROR stays clear.
        """
        await self.wait_played(cycles)
        status = await self.read(regs.STATUS, check=None)
        self.board.expect(not status & regs.STATUS_INTERNAL_ERROR,
                          f"INTERNAL_ERROR set, STATUS 0x{status:02x}")
        self.collect()

    def check_records(self, complete: bool = True):
        """Match every epoch's records with the model's.

        An epoch ended by a reset may lack the records that were in flight.
        """
        self.collect()
        last = self.epochs[-1]
        model = self.model_in(last)
        last.feed(model, last.count_before(self.cycle()))
        summaries = []
        for index, epoch in enumerate(self.epochs):
            records, _ = self.board.frame(epoch.beats, self.channel_count, f"epoch {index}",
                                          cut_allowed=epoch is not last)
            expected = epoch.records if epoch is not last else list(model.records())
            summary = self.board.match(records, expected, complete=complete and epoch is last,
                                       name=f"epoch {index}")
            self.log.info(f"epoch {index}: {len(records)} records, {summary}")
            summaries.append(summary)
        return summaries

    def finish(self):
        played = self.cycle() > self.last_sample_cycle()
        self.board.expect(played, "the test ends with samples still to play")
        late = self.env.late_samples()
        self.board.expect(late == 0, f"{late} samples reached the player after their cycle")
        self.board.finish()


# =============================================================================
# Words and accesses
# =============================================================================
def make_access(address: int, write: bool, data: int = 0, strobe: int = 0xF,
                setup_cycle: int = 0, expect_error=None, model: bool = True, check=None) -> Access:
    return Access(address, write, data, strobe, setup_cycle, expect_error=expect_error, model=model,
                  check=check)


def channel_words(config: "bba_trk_model.ChanCfg"):
    return [
        (regs.CH_SETUP, regs.setup_word(config.tag, config.slot, config.pilot)),
        (regs.CH_CODE_START, regs.code_start_word(config.chip, config.sec_index)),
        (regs.CH_CODE_FRAC, regs.word(config.frac)),
        (regs.CH_CODE_WORD, regs.word(config.code_word)),
        (regs.CH_RATIO, regs.word(config.ratio, 24)),
        (regs.CH_SPACING, regs.word(config.spacing)),
        (regs.CH_EPOCH, regs.word(config.epoch)),
        (regs.CH_CARRIER, regs.word(config.carrier)),
        (regs.CH_RATE, regs.word(config.rate, 24)),
        (regs.CH_START_TIME, regs.word(config.start_time)),
    ]


def run_words(run: "bba_trk_model.RunCfg"):
    return [
        (regs.CH_LOOP, regs.loop_word(run.n, run.pull_profile, run.lock_profile, run.auto,
                                      run.force_stage, run.carrier_open, run.code_open,
                                      run.filter_shift)),
        (regs.CH_LOCK, regs.lock_word(run.phase_fraction, run.promote, run.demote)),
        (regs.CH_FREQ_LEVEL, regs.word(run.freq_level, 16)),
        (regs.CH_SIGNAL_LEVEL, regs.word(run.signal_level)),
    ]
