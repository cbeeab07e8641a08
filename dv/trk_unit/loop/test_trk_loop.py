# =============================================================================
# test_trk_loop.py : loop processor unit tests against the fixed-point model
# =============================================================================

import copy
import os
from collections import deque
from dataclasses import dataclass, field, replace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.types import LogicArray
from cocotb.utils import get_sim_time

import bba_trk_model as model

CLOCK_PERIOD_PS = 2546
CHANNELS = 24
UPDATE_DELAY = 128
UPDATE_LATENCY_MAX = 512
UPDATE_INTERVAL = 64
RECORD_TAKE_MAX = 10
SUM_MIN = -(1 << 25)
SUM_MAX = (1 << 25) - 1
WORD = (1 << 32) - 1
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

ENTRY_FIELDS = {
    "channel": 5, "ie": 26, "qe": 26, "ip": 26, "qp": 26, "il": 26, "ql": 26, "saturated": 3,
    "generation": 8, "first": 1, "pilot": 1, "sample_lost": 1, "sample": 32, "epoch": 32,
    "sec_index": 5, "phase": 32, "cycles": 32, "frac": 32,
}
RUN_FIELDS = {
    "n": 5, "pull_profile": 2, "lock_profile": 2, "auto_stage": 1, "force_stage": 1,
    "carrier_open": 1, "code_open": 1, "filter_shift": 4, "phase_fraction": 8, "promote": 8,
    "demote": 8, "freq_level": 16, "signal_level": 32,
}
RECORD_SIGNED = ("ie", "qe", "ip", "qp", "il", "ql", "pll", "fll", "dll", "lock_diff",
                 "code_loop", "carrier_loop")
RECORD_UNSIGNED = ("kind", "channel", "generation", "sample", "epoch", "saturated",
                   "sample_lost", "stage", "phase_lock", "freq_lock", "signal_lost", "fll_valid",
                   "carrier_open", "code_open", "n", "lock_power", "lock_freq", "sec_index",
                   "phase", "cycles", "frac")
STOPPED_KEYS = ("kind", "channel", "generation", "sample")

# Fields of the harness words, most significant first
ENTRY_WORD_FIELDS = (("kind", 1),) + tuple(ENTRY_FIELDS.items()) + tuple(
    (f"run_{name}", width) for name, width in RUN_FIELDS.items())
UPDATE_WORD_FIELDS = ("channel", "generation", "carrier_loop", "code_loop", "effective")
RECORD_WORD_FIELDS = (
    "kind", "channel", "generation", "sample", "epoch", "ie", "qe", "ip", "qp", "il", "ql", "pll",
    "fll", "dll", "saturated", "sample_lost", "stage", "phase_lock", "freq_lock", "signal_lost",
    "fll_valid", "carrier_open", "code_open", "n", "lock_diff", "lock_power", "lock_freq",
    "sec_index", "code_loop", "phase", "cycles", "frac", "carrier_loop")


# =============================================================================
# Stimulus
# =============================================================================
@dataclass
class Stopped:
    channel: int
    generation: int
    sample: int


@dataclass
class Pending:
    """A popped dump waiting for its update and record."""
    entry: model.DumpEntry
    pop_cycle: int
    profiles: list
    matches: list = field(default_factory=list)


def pick(rng, options):
    """rng.choice(options) of a short list, drawn the same way at a fraction of the cost."""
    return options[int(rng.integers(0, len(options)))]


def random_profiles(rng, strong=False):
    table = []
    for _ in range(model.PROFILE_COUNT):
        coeffs = []
        for _ in range(model.COEFF_COUNT):
            if strong:
                shift = int(rng.integers(16, 24))
            else:
                shift = pick(rng, [16, 31, 32, 33, 63, int(rng.integers(16, 64))])
            mantissa = pick(rng, [0, 1, 0xFFFF, int(rng.integers(0, 1 << 16))])
            coeffs.append(model.Coeff(mantissa=mantissa, shift=shift))
        table.append(coeffs)
    return table


def random_sum(rng):
    kind = int(rng.integers(0, 8))
    if kind == 0:
        return int(rng.choice([0, SUM_MIN, SUM_MAX, -1, 1]))
    bits = int(rng.integers(0, 27))
    value = int(rng.integers(0, 1 << bits)) if bits else 0
    value = -value if rng.integers(0, 2) else value
    return max(SUM_MIN, min(SUM_MAX, value))


def tone_sums(rng, amplitude, angle):
    """Early, prompt and late of a signal at the given phase, with a little noise."""
    ratio = float(rng.uniform(0.3, 0.9)), float(rng.uniform(0.3, 0.9))
    noise = amplitude * 0.02 + 1

    def pair(scale):
        i = scale * amplitude * np.cos(angle) + rng.normal(0, noise)
        q = scale * amplitude * np.sin(angle) + rng.normal(0, noise)
        return (int(max(SUM_MIN, min(SUM_MAX, round(i)))),
                int(max(SUM_MIN, min(SUM_MAX, round(q)))))

    early, prompt, late = pair(ratio[0]), pair(1.0), pair(ratio[1])
    return early + prompt + late


def random_run(rng, n):
    return model.RunCfg(
        n=n,
        pull_profile=int(rng.integers(0, 4)),
        lock_profile=int(rng.integers(0, 4)),
        auto=int(rng.random() < 0.8),
        force_stage=int(rng.integers(0, 2)),
        carrier_open=int(rng.random() < 0.1),
        code_open=int(rng.random() < 0.1),
        filter_shift=int(rng.choice([0, 1, 2, 4, 15, int(rng.integers(0, 16))])),
        phase_fraction=int(rng.integers(0, 256)),
        promote=int(rng.integers(0, 4)),
        demote=int(rng.integers(0, 4)),
        freq_level=int(rng.choice([0, 0xFFFF, int(rng.integers(0, 1 << 16))])),
        signal_level=int(rng.choice([0, WORD, int(rng.integers(0, 1 << 32)),
                                     int(rng.integers(0, 1 << 20))])),
    )


class Channels:
    """Runs of the channels as the correlators would dump them."""

    def __init__(self, rng):
        self.rng = rng
        self.generation = [int(rng.integers(0, 256)) for _ in range(CHANNELS)]
        self.running = [False] * CHANNELS
        self.sample = [int(rng.integers(0, 1 << 32)) for _ in range(CHANNELS)]
        self.epoch = [0] * CHANNELS
        self.n = [1] * CHANNELS
        self.angle = [0.0] * CHANNELS
        self.spin = [0.0] * CHANNELS
        self.amplitude = [0.0] * CHANNELS

    def start(self, channel):
        rng = self.rng
        self.generation[channel] = (self.generation[channel] + 1) & 0xFF
        self.running[channel] = True
        self.epoch[channel] = int(rng.integers(0, 1 << 32))
        self.n[channel] = int(rng.integers(1, 21))
        self.angle[channel] = float(rng.uniform(-np.pi, np.pi))
        self.spin[channel] = float(rng.choice([0.0, rng.normal(0, 0.3)]))
        self.amplitude[channel] = float(2.0 ** rng.uniform(4, 25.5))

    def dump(self, channel, sums=None, run=None, **overrides):
        rng = self.rng
        first = not self.running[channel]
        if first:
            self.start(channel)
        if rng.random() < 0.1:
            self.n[channel] = int(rng.integers(1, 21))
        n = self.n[channel]
        self.sample[channel] = (self.sample[channel] + int(rng.integers(1000, 40000))) & WORD
        self.epoch[channel] = (self.epoch[channel] + n) & WORD
        self.angle[channel] += self.spin[channel]
        if sums is None:
            if rng.random() < 0.6:
                sums = tone_sums(rng, self.amplitude[channel], self.angle[channel])
            else:
                sums = tuple(random_sum(rng) for _ in range(6))
        entry = model.DumpEntry(
            channel=channel,
            generation=self.generation[channel],
            first=first,
            pilot=int(rng.integers(0, 2)),
            sample_lost=bool(rng.random() < 0.05),
            sample=self.sample[channel],
            epoch=self.epoch[channel],
            sec_index=int(rng.integers(0, 32)),
            phase=int(rng.integers(0, 1 << 32)),
            cycles=int(rng.integers(0, 1 << 32)),
            frac=int(rng.integers(0, 1 << 32)),
            run=run if run is not None else random_run(rng, n),
            sums=tuple(sums),
            saturated=tuple(int(v) for v in rng.integers(0, 2, size=3)),
        )
        return replace(entry, **overrides)

    def stop(self, channel):
        self.running[channel] = False
        sample = (self.sample[channel] + int(self.rng.integers(1, 1000))) & WORD
        return Stopped(channel=channel, generation=self.generation[channel], sample=sample)

    def restart(self, channel):
        self.running[channel] = False


# =============================================================================
# Bench
# =============================================================================
class LoopBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.states = [model.LoopState() for _ in range(CHANNELS)]
        self.status = [(0, 0, 0, 0)] * CHANNELS
        self.status_word = 0
        self.profiles = random_profiles(self.rng)
        self.profile_changes = {}
        self.stimulus = deque()
        self.presented = None
        self.presented_since = 0
        self.gap = 0
        self.idle_gap_max = 0
        self.pending = deque()
        self.expected_records = deque()
        self.record_ready_chance = 1.0
        self.record_wait = 0
        self.errors = []
        self.latency_max = 0
        self.wait_max = 0
        self.pop_cycles = []
        self.updates = 0
        self.records = 0
        self.in_reset = False
        self.cover = dict.fromkeys(
            ("fll_valid", "fll_nonzero", "dll_nonzero", "stage", "phase_lock", "freq_lock",
             "signal_lost", "change", "carrier_clamp", "code_nonzero"), 0)

        # Port values as last written, None where never written (the port floats)
        self.entry_values = dict.fromkeys(name for name, _ in ENTRY_WORD_FIELDS)
        self.entry_written = None
        self.valid_written = None
        self.ready_written = None
        self.observe_due = None
        self.falling = FallingEdge(dut.clk_i)
        self.entry_valid = dut.entry_valid_i
        self.entry_word = dut.entry_word_i
        self.record_ready = dut.record_ready_i
        self.monitor_word = dut.monitor_word_o
        self.update_word = dut.update_word_o
        self.record_word = dut.record_word_o
        self.status_width = len(dut.status_o)
        self.change_width = len(dut.change_o)
        self.update_layout = word_layout(
            [(name, len(getattr(dut, f"update_{name}_o"))) for name in UPDATE_WORD_FIELDS],
            ("carrier_loop", "code_loop"))
        self.record_layout = word_layout(
            [(name, len(getattr(dut, f"record_{name}_o"))) for name in RECORD_WORD_FIELDS],
            RECORD_SIGNED)
        width = sum(width for _, width in ENTRY_WORD_FIELDS)
        assert len(dut.entry_word_i) == width, f"entry word is {len(dut.entry_word_i)} bits"

    # -------------------------------------------------------------------------
    # Clock, reset and drive
    # -------------------------------------------------------------------------
    async def start(self):
        # The clock toggles in the simulator, not in a Python task
        Clock(self.dut.clk_i, CLOCK_PERIOD_PS, unit="ps", impl="gpi").start()
        self.drive_idle()
        self.write_record_ready(0)
        self.drive_profiles()
        self.dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self.run())

    def drive_idle(self):
        # contents of an idle port are random and must be ignored
        values = self.entry_values
        values["kind"] = int(self.rng.integers(0, 2))
        values["channel"] = int(self.rng.integers(0, CHANNELS))
        values["ip"] = int(self.rng.integers(0, 1 << 26))
        values["first"] = int(self.rng.integers(0, 2))
        self.write_entry(0)

    def write_entry(self, valid):
        """Entry port as one word, each write skipped where the port already holds it."""
        if valid != self.valid_written:
            self.entry_valid.value = valid
            self.valid_written = valid
        values = self.entry_values
        if None in values.values():
            word = LogicArray("".join(
                "Z" * width if values[name] is None else format(values[name], f"0{width}b")
                for name, width in ENTRY_WORD_FIELDS))
        else:
            word = 0
            for name, width in ENTRY_WORD_FIELDS:
                value = values[name]
                if value >> width:
                    raise OverflowError(f"entry field {name} = {value} exceeds {width} bits")
                word = (word << width) | value
        if word != self.entry_written:
            self.entry_word.value = word
            self.entry_written = word

    def write_record_ready(self, ready):
        if ready != self.ready_written:
            self.record_ready.value = ready
            self.ready_written = ready

    def set_profiles(self, table):
        self.profiles = table
        self.drive_profiles()

    def drive_profiles(self):
        mantissa = 0
        shift = 0
        for profile in range(model.PROFILE_COUNT):
            for coeff in range(model.COEFF_COUNT):
                index = profile * model.COEFF_COUNT + coeff
                mantissa |= self.profiles[profile][coeff].mantissa << (16 * index)
                shift |= self.profiles[profile][coeff].shift << (6 * index)
        self.dut.profile_mantissa_i.value = mantissa
        self.dut.profile_shift_i.value = shift

    def drive_entry(self, item):
        entry_values = self.entry_values
        if isinstance(item, Stopped):
            entry_values["kind"] = model.KIND_STOPPED
            entry_values["channel"] = item.channel
            entry_values["generation"] = item.generation
            entry_values["sample"] = item.sample
            for name in ("ie", "qe", "ip", "qp", "il", "ql", "epoch", "phase", "frac"):
                entry_values[name] = int(self.rng.integers(0, 1 << ENTRY_FIELDS[name]))
            self.write_entry(1)
            return
        values = {
            "channel": item.channel, "saturated": sum(v << i for i, v in enumerate(item.saturated)),
            "generation": item.generation, "first": int(item.first), "pilot": item.pilot,
            "sample_lost": int(item.sample_lost), "sample": item.sample, "epoch": item.epoch,
            "sec_index": item.sec_index, "phase": item.phase, "cycles": item.cycles,
            "frac": item.frac,
        }
        for name, value in zip(("ie", "qe", "ip", "qp", "il", "ql"), item.sums):
            values[name] = value
        entry_values["kind"] = model.KIND_DUMP
        for name, width in ENTRY_FIELDS.items():
            entry_values[name] = values[name] & ((1 << width) - 1)
        run = item.run
        run_values = {
            "n": run.n, "pull_profile": run.pull_profile, "lock_profile": run.lock_profile,
            "auto_stage": run.auto, "force_stage": run.force_stage,
            "carrier_open": run.carrier_open, "code_open": run.code_open,
            "filter_shift": run.filter_shift, "phase_fraction": run.phase_fraction,
            "promote": run.promote, "demote": run.demote, "freq_level": run.freq_level,
            "signal_level": run.signal_level,
        }
        for name, width in RUN_FIELDS.items():
            entry_values[f"run_{name}"] = run_values[name] & ((1 << width) - 1)
        self.write_entry(1)

    def drive_record_ready(self):
        ready = self.record_wait >= RECORD_TAKE_MAX - 1 or self.rng.random() < self.record_ready_chance
        self.write_record_ready(int(ready))

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def edge(self):
        """The next falling edge, with the cycle before it observed."""
        await self.falling
        self.catch_up()

    def catch_up(self):
        """Observe a cycle driven at an earlier falling edge.

        The harness words hold what the read-only phase of that cycle showed,
        until the next rising edge, so whichever task reaches the falling
        edge first observes the cycle.
        """
        if self.observe_due is not None and self.observe_due < get_sim_time():
            self.observe_due = None
            self.observe()

    async def run(self):
        while True:
            await self.falling
            self.catch_up()
            self.cycle += 1
            if self.in_reset:
                continue
            if self.cycle in self.profile_changes:
                self.set_profiles(self.profile_changes.pop(self.cycle))
            if self.presented is None:
                if self.gap > 0:
                    self.gap -= 1
                    self.drive_idle()
                elif self.stimulus:
                    self.presented = self.stimulus.popleft()
                    self.presented_since = self.cycle
                    self.drive_entry(self.presented)
                    if self.idle_gap_max:
                        self.gap = int(self.rng.integers(0, self.idle_gap_max + 1))
                else:
                    self.drive_idle()
            self.drive_record_ready()
            self.observe_due = get_sim_time()

    def observe(self):
        for item in self.pending:
            if item.profiles[-1] is not self.profiles:
                item.profiles.append(self.profiles)

        # entry ready, record valid, update valid, change and status in one word
        monitor = int(self.monitor_word.value)
        status = monitor & ((1 << self.status_width) - 1)
        monitor >>= self.status_width
        change = monitor & ((1 << self.change_width) - 1)
        monitor >>= self.change_width
        update_valid, record_valid, entry_ready = monitor & 1, monitor >> 1 & 1, monitor >> 2 & 1

        # update, status and change leave together
        if update_valid:
            self.check_update(change)
        elif change:
            self.error(f"change pulse {change:#x} without an update")
        self.check_status(status)

        # record port
        if record_valid:
            if self.ready_written:
                self.check_record()
                self.record_wait = 0
            else:
                self.record_wait += 1

        # queue port, popped on the next edge
        if self.presented is not None and entry_ready:
            wait = self.cycle - self.presented_since
            self.wait_max = max(self.wait_max, wait)
            self.pop_cycles.append(self.cycle)
            if isinstance(self.presented, Stopped):
                self.expected_records.append(self.presented)
            else:
                item = Pending(entry=self.presented, pop_cycle=self.cycle, profiles=[self.profiles])
                self.pending.append(item)
                self.expected_records.append(item)
            self.presented = None

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def observed_update(self, change):
        update = split_word(int(self.update_word.value), self.update_layout)
        update["change"] = change
        return update

    @staticmethod
    def expected_update(entry, result):
        return {
            "channel": entry.channel,
            "generation": entry.generation,
            "carrier_loop": result["carrier_loop"],
            "code_loop": result["code_loop"],
            "effective": (entry.sample + UPDATE_DELAY) & WORD,
            "change": (1 << entry.channel) if result["change"] else 0,
        }

    def check_update(self, change):
        self.updates += 1
        seen = self.observed_update(change)
        if not self.pending:
            self.error(f"update {seen} without a popped dump")
            return
        item = self.pending.popleft()
        entry = item.entry
        latency = self.cycle - item.pop_cycle
        self.latency_max = max(self.latency_max, latency)
        if latency > UPDATE_LATENCY_MAX:
            self.error(f"update of channel {entry.channel} {latency} cycles after its pop")

        # every profile table present from the pop to the update may be the one read
        candidates = []
        for table in item.profiles:
            state = copy.copy(self.states[entry.channel])
            result = model.loop_update(state, entry, table)
            candidates.append((state, result))
        item.matches = [(state, result) for state, result in candidates
                        if self.expected_update(entry, result) == seen]
        if not item.matches:
            self.error(f"update differs: entry {entry}, expected "
                       f"{self.expected_update(entry, candidates[0][1])}, seen {seen}")
            item.matches = candidates[:1]
        state, result = item.matches[0]
        self.states[entry.channel] = state
        self.count_cover(result)
        self.set_status(entry.channel, (int(result["stage"]), int(result["phase_lock"]),
                                        int(result["freq_lock"]), int(result["signal_lost"])))

    def count_cover(self, result):
        cover = self.cover
        cover["fll_valid"] += int(result["fll_valid"])
        cover["fll_nonzero"] += int(result["fll"] != 0)
        cover["dll_nonzero"] += int(result["dll"] != 0)
        cover["code_nonzero"] += int(result["code_loop"] != 0)
        cover["carrier_clamp"] += int(abs(result["carrier_loop"]) >= (1 << 31) - 1)
        for key in ("stage", "phase_lock", "freq_lock", "signal_lost", "change"):
            cover[key] += int(bool(result[key]))

    def set_status(self, channel, flags):
        self.status[channel] = flags
        stage, phase_lock, freq_lock, signal_lost = flags
        bits = stage << 3 | phase_lock << 2 | freq_lock << 1 | signal_lost
        self.status_word = self.status_word & ~(0xF << (4 * channel)) | bits << (4 * channel)

    def clear_status(self):
        self.status = [(0, 0, 0, 0)] * CHANNELS
        self.status_word = 0

    def check_status(self, value):
        if value == self.status_word:
            return
        for channel in range(CHANNELS):
            bits = value >> (4 * channel) & 0xF
            seen = (bits >> 3 & 1, bits >> 2 & 1, bits >> 1 & 1, bits & 1)
            if seen != self.status[channel]:
                self.error(f"channel {channel} status {seen}, expected {self.status[channel]}")
                self.set_status(channel, seen)

    def observed_record(self):
        record = split_word(int(self.record_word.value), self.record_layout)
        return {name: record[name] for name in RECORD_SIGNED + RECORD_UNSIGNED}

    @staticmethod
    def expected_record(entry, result):
        ie, qe, ip, qp, il, ql = entry.sums
        run = entry.run
        return {
            "kind": model.KIND_DUMP, "channel": entry.channel, "generation": entry.generation,
            "sample": entry.sample, "epoch": entry.epoch, "ie": ie, "qe": qe, "ip": ip,
            "qp": qp, "il": il, "ql": ql, "pll": result["pll"], "fll": result["fll"],
            "dll": result["dll"],
            "saturated": sum(int(v) << i for i, v in enumerate(entry.saturated)),
            "sample_lost": int(entry.sample_lost), "stage": int(result["stage"]),
            "phase_lock": int(result["phase_lock"]), "freq_lock": int(result["freq_lock"]),
            "signal_lost": int(result["signal_lost"]), "fll_valid": int(result["fll_valid"]),
            "carrier_open": run.carrier_open, "code_open": run.code_open, "n": run.n,
            "lock_diff": result["lock_diff"], "lock_power": result["lock_power"],
            "lock_freq": result["lock_freq"], "sec_index": entry.sec_index,
            "code_loop": result["code_loop"], "phase": entry.phase, "cycles": entry.cycles,
            "frac": entry.frac, "carrier_loop": result["carrier_loop"],
        }

    def check_record(self):
        self.records += 1
        seen = self.observed_record()
        if not self.expected_records:
            self.error(f"record {seen} without a popped entry")
            return
        item = self.expected_records.popleft()
        if isinstance(item, Stopped):
            want = {"kind": model.KIND_STOPPED, "channel": item.channel,
                    "generation": item.generation, "sample": item.sample}
            got = {key: seen[key] for key in STOPPED_KEYS}
            if got != want:
                self.error(f"STOPPED record {got}, expected {want}")
            return
        if not item.matches:
            self.error(f"record of channel {item.entry.channel} before its update")
            return
        wants = [self.expected_record(item.entry, result) for _, result in item.matches]
        if seen not in wants:
            want = wants[0]
            diff = {key: (want[key], seen[key]) for key in want if want[key] != seen[key]}
            self.error(f"record of channel {item.entry.channel} differs (expected, seen): "
                       f"{diff}, entry {item.entry}")
            return
        index = wants.index(seen)
        if index:
            # a later profile table fits the record better than the first match
            self.states[item.entry.channel] = item.matches[index][0]

    def checker_failures(self):
        return int(self.dut.u_loop.u_loop_checker.failure_count.value)

    # -------------------------------------------------------------------------
    # Runs
    # -------------------------------------------------------------------------
    async def drain(self, limit=20000):
        for _ in range(limit):
            await self.edge()
            if (not self.stimulus and self.presented is None and not self.pending
                    and not self.expected_records):
                break
        for _ in range(UPDATE_INTERVAL):
            await self.edge()

    def finish(self, name):
        self.dut._log.info(
            f"{name}: {self.updates} updates, {self.records} records, pop to update at most "
            f"{self.latency_max} cycles, entry wait at most {self.wait_max} cycles, "
            f"cover {self.cover}")
        assert not self.stimulus and self.presented is None, "stimulus left over"
        assert not self.pending, f"{len(self.pending)} dumps without an update"
        assert not self.expected_records, f"{len(self.expected_records)} records missing"
        assert self.checker_failures() == 0, "bound checker assertions failed"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def word_layout(fields, signed_names):
    """(name, low bit, width, signed) of fields listed most significant first."""
    layout = []
    low = sum(width for _, width in fields)
    for name, width in fields:
        low -= width
        layout.append((name, low, width, name in signed_names))
    return layout


def split_word(word, layout):
    values = {}
    for name, low, width, is_signed in layout:
        value = word >> low & ((1 << width) - 1)
        if is_signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return values


async def new_bench(dut, salt):
    bench = LoopBench(dut, SEED * 1000 + salt)
    await bench.start()
    return bench


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_directed(dut):
    """Zeros, full scale, -2^25, both modes, open loops, forced stages, N and lost."""
    bench = await new_bench(dut, 1)
    channels = Channels(bench.rng)
    rng = bench.rng
    full = (SUM_MAX, SUM_MAX, SUM_MAX, SUM_MAX, SUM_MAX, SUM_MAX)
    low = (SUM_MIN,) * 6
    shapes = [
        (0, 0, 0, 0, 0, 0), full, low, (SUM_MIN, SUM_MAX, SUM_MAX, SUM_MIN, 0, SUM_MIN),
        (0, 0, SUM_MIN, 0, 0, 0), (0, 0, 0, SUM_MIN, 0, 0), (1, 0, 0, 1, 0, 1),
        (-1, -1, -1, -1, -1, -1), (0, 0, -16384, 0, 0, 0), (SUM_MAX, 0, 0, 0, 0, SUM_MAX),
        (5, 5, 0, 0, 5, 5), (0, 0, 3, -4, 0, 0),
    ]
    for pilot in (0, 1):
        for shape in shapes:
            for _ in range(2):
                run = random_run(rng, channels.n[0] if channels.running[0] else 4)
                bench.stimulus.append(channels.dump(0, sums=shape, run=run, pilot=pilot))

    # open loops and forced stages on one channel
    for carrier_open in (0, 1):
        for code_open in (0, 1):
            for auto, force in ((1, 0), (0, 0), (0, 1), (1, 1)):
                run = replace(random_run(rng, 3), carrier_open=carrier_open, code_open=code_open,
                              auto=auto, force_stage=force)
                bench.stimulus.append(channels.dump(1, run=run))

    # N changes and lost samples with a tone, so the FLL runs between them
    channels.restart(2)
    for index in range(24):
        n = 5 if index % 6 else 7
        run = replace(random_run(rng, n), carrier_open=0, code_open=0)
        bench.stimulus.append(channels.dump(2, run=run, sample_lost=(index % 9 == 4)))

    # first dumps in the middle of a run and STOPPED entries between dumps
    for index in range(12):
        if index % 4 == 3:
            bench.stimulus.append(channels.stop(3))
        elif index % 5 == 2:
            channels.restart(3)
            bench.stimulus.append(channels.dump(3))
        else:
            bench.stimulus.append(channels.dump(3))
    bench.stimulus.append(channels.stop(3))

    await bench.drain()
    bench.finish("directed")


@cocotb.test()
async def test_random(dut):
    """Random entries on every channel with record backpressure."""
    bench = await new_bench(dut, 2)
    channels = Channels(bench.rng)
    rng = bench.rng
    bench.record_ready_chance = 0.4
    bench.idle_gap_max = 3
    for _ in range(700):
        channel = int(rng.integers(0, CHANNELS))
        if channels.running[channel] and rng.random() < 0.08:
            bench.stimulus.append(channels.stop(channel))
        else:
            bench.stimulus.append(channels.dump(channel))
    # a few profile tables change in flight
    for _ in range(40):
        bench.profile_changes[int(rng.integers(10, 30000))] = random_profiles(rng)
    await bench.drain(limit=80000)
    missed = [key for key, count in bench.cover.items() if not count and key != "carrier_clamp"]
    assert not missed, f"cover points never hit: {missed}"
    bench.finish("random")


@cocotb.test()
async def test_back_to_back(dut):
    """All 24 channels dump on one sample, twice, with the queue never empty."""
    bench = await new_bench(dut, 3)
    channels = Channels(bench.rng)
    for _ in range(3):
        for channel in range(CHANNELS):
            bench.stimulus.append(channels.dump(channel))
    for channel in range(0, CHANNELS, 3):
        bench.stimulus.append(channels.stop(channel))
    first_pop = None
    await bench.drain()
    intervals = np.diff(bench.pop_cycles)
    first_pop = bench.pop_cycles[0]
    last = bench.pop_cycles[CHANNELS - 1] - first_pop
    dut._log.info(f"pop interval at most {int(intervals.max())} cycles, 24 dumps popped in "
                  f"{last} cycles")
    assert intervals.max() <= UPDATE_INTERVAL, "a dump waited more than 64 cycles for its pop"
    bench.finish("back to back")


@cocotb.test()
async def test_backpressure(dut):
    """Back-to-back entries while the record port waits the longest allowed."""
    bench = await new_bench(dut, 4)
    channels = Channels(bench.rng)
    bench.record_ready_chance = 0.0
    for index in range(120):
        channel = index % 5
        if index % 7 == 6:
            bench.stimulus.append(channels.stop(channel))
        else:
            bench.stimulus.append(channels.dump(channel))
    await bench.drain()
    assert np.diff(bench.pop_cycles).max() <= UPDATE_INTERVAL + RECORD_TAKE_MAX
    bench.finish("backpressure")


@cocotb.test()
async def test_saturation(dut):
    """A constant error with the largest gains drives v and the carrier word to their limits."""
    bench = await new_bench(dut, 5)
    channels = Channels(bench.rng)
    rng = bench.rng
    strong = [model.Coeff(mantissa=0xFFFF, shift=16) for _ in range(model.COEFF_COUNT)]
    bench.set_profiles([strong] * model.PROFILE_COUNT)
    for channel, sign in ((0, 1), (1, -1)):
        for _ in range(380):
            run = replace(random_run(rng, 2), carrier_open=0, code_open=0, auto=1,
                          filter_shift=3)
            # a prompt near half a cycle gives a PLL error near full scale
            sums = (100000, 0, SUM_MIN // 2, sign * (1 << 20), 0, 0)
            bench.stimulus.append(channels.dump(channel, sums=sums, run=run, pilot=1,
                                                sample_lost=False))
    await bench.drain(limit=60000)
    for channel in (0, 1):
        state = bench.states[channel]
        dut._log.info(f"channel {channel}: v = {state.v:#x}")
    assert bench.states[0].v == (1 << 63) - 1 and bench.states[1].v == -(1 << 63), \
        "the run did not reach saturation"
    assert bench.cover["carrier_clamp"] > 0, "the carrier word never reached its limit"
    bench.finish("saturation")


@cocotb.test()
async def test_profile_in_flight(dut):
    """Profiles rewritten in every cycle of an update: exactly one table is used."""
    bench = await new_bench(dut, 6)
    channels = Channels(bench.rng)
    rng = bench.rng
    for _ in range(40):
        bench.stimulus.append(channels.dump(int(rng.integers(0, 4))))
    for cycle in range(5, 3000):
        bench.profile_changes[cycle] = random_profiles(rng, strong=True)
    await bench.drain()
    bench.finish("profile in flight")


@cocotb.test()
async def test_reset_mid_update(dut):
    """A reset in the middle of an update drops it, and new runs start clean."""
    bench = await new_bench(dut, 7)
    channels = Channels(bench.rng)
    for channel in range(4):
        bench.stimulus.append(channels.dump(channel))
    for _ in range(int(bench.rng.integers(60, 80))):
        await bench.edge()

    bench.in_reset = True
    dut.rst_ni.value = 0
    bench.write_entry(0)
    for _ in range(4):
        await bench.edge()
        await ReadOnly()
        assert int(dut.update_valid_o.value) == 0 and int(dut.record_valid_o.value) == 0
        assert int(dut.change_o.value) == 0 and int(dut.status_o.value) == 0
    await bench.edge()
    dut.rst_ni.value = 1
    bench.stimulus.clear()
    bench.presented = None
    bench.pending.clear()
    bench.expected_records.clear()
    bench.states = [model.LoopState() for _ in range(CHANNELS)]
    bench.clear_status()
    bench.record_wait = 0
    for channel in range(CHANNELS):
        channels.restart(channel)
    bench.in_reset = False

    # the first entry arrives in the first cycle after the reset
    for channel in range(6):
        bench.stimulus.append(channels.dump(channel))
        bench.stimulus.append(channels.dump(channel))
    await bench.drain()
    bench.finish("reset mid update")


@cocotb.test()
async def test_closing_starts_from_zero(dut):
    """Integrators of an opened carrier loop restart from exactly zero.

    The closing update carries only K1p, chosen so that the word sits on a
    rounding boundary: (v + term + 2^31) is a multiple of 2^32 when v is 0, so
    a residue of one LSB left in v by the open update moves the word.
    """
    bench = await new_bench(dut, 8)
    channels = Channels(bench.rng)
    zero = model.Coeff(mantissa=0, shift=63)
    prompt_angles = (0.3, 1.1, -2.0, 2.9)
    for index, angle in enumerate(prompt_angles):
        channel = 4 + index
        sums = tone_sums(bench.rng, 1 << 20, angle)
        opened = replace(random_run(bench.rng, 2), carrier_open=1, code_open=1, auto=0,
                         force_stage=0, pull_profile=0)
        closed = replace(opened, carrier_open=0)
        first = channels.dump(channel, sums=sums, run=opened, sample_lost=False)
        second = channels.dump(channel, sums=sums, run=closed, sample_lost=False)

        # PLL error of the closing update from the model, then K1p = 2^-(t+1)
        # with t its trailing zeros, which puts the word on the boundary
        state = model.LoopState()
        model.loop_update(state, first, [zero] * model.COEFF_COUNT)
        error = model.loop_update(copy.deepcopy(state), second, [zero] * model.COEFF_COUNT)["pll"]
        assert error != 0, f"angle {angle} gives a zero PLL error"
        trailing = (error & -error).bit_length() - 1
        coeffs = [zero] * model.COEFF_COUNT
        coeffs[0] = model.Coeff(mantissa=1, shift=trailing + 1)
        bench.set_profiles([coeffs] * model.PROFILE_COUNT)
        bench.stimulus.append(first)
        bench.stimulus.append(second)
        await bench.drain()
    bench.finish("closing")
