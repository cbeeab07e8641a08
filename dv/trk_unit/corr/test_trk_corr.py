# =============================================================================
# test_trk_corr.py : correlator unit tests, sums, saturation and queue entries
# =============================================================================

import os
import random
import time
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, Timer

CLOCK_PERIOD_PS = 2546
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

CORR_COUNT = 3
ACC_WIDTH = 26
SUM_MIN = -(1 << (ACC_WIDTH - 1))
SUM_MAX = (1 << (ACC_WIDTH - 1)) - 1
MIX_MIN = -32
MIX_MAX = 31
SCRIPT_DEPTH = 4096
POP_DEPTH = 4096

KIND_DUMP = 0
KIND_STOPPED = 1

READY_ALWAYS = 0
READY_RANDOM = 1
READY_PERIODIC = 2

# dump_info_t, most significant field first
RUN_WIDTH = 5 + 2 + 2 + 1 + 1 + 1 + 1 + 4 + 8 + 8 + 8 + 16 + 32
INFO_FIELDS = (("generation", 8), ("first", 1), ("pilot", 1), ("sample_lost", 1),
               ("sample", 32), ("epoch", 32), ("sec_index", 5), ("phase", 32), ("cycles", 32),
               ("frac", 32), ("run", RUN_WIDTH))
INFO_WIDTH = sum(width for _, width in INFO_FIELDS)

# Script step of the harness, most significant field first
STEP_FIELDS = (("block_repeat", 16), ("block_length", 8), ("count", 21), ("accumulate", 1),
               ("first", 1), ("dump", 1), ("stop", 1), ("channel", 5), ("yi", 6), ("yq", 6),
               ("early_neg", 1), ("prompt_neg", 1), ("late_neg", 1), ("info", INFO_WIDTH))
STEP_WIDTH = sum(width for _, width in STEP_FIELDS)

# queue_entry_t: kind, channel, sums[2..0] as {i, q}, saturated[2:0], info
ENTRY_WIDTH = 1 + 5 + 2 * CORR_COUNT * ACC_WIDTH + CORR_COUNT + INFO_WIDTH
CORR_NAMES = ("early", "prompt", "late")


# =============================================================================
# Fields
# =============================================================================
def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def info_field(info, name):
    return unpack(INFO_FIELDS, info)[name]


def decode_entry(word):
    info = word & ((1 << INFO_WIDTH) - 1)
    word >>= INFO_WIDTH
    saturated = word & ((1 << CORR_COUNT) - 1)
    word >>= CORR_COUNT
    sums = [None] * CORR_COUNT
    for corr in range(CORR_COUNT):
        q = signed(word & ((1 << ACC_WIDTH) - 1), ACC_WIDTH)
        word >>= ACC_WIDTH
        i = signed(word & ((1 << ACC_WIDTH) - 1), ACC_WIDTH)
        word >>= ACC_WIDTH
        sums[corr] = (i, q)
    channel = word & 0x1F
    kind = (word >> 5) & 1
    return Entry(kind, channel, [value for pair in sums for value in pair], saturated, info)


# =============================================================================
# Script steps
# =============================================================================
@dataclass
class Step:
    channel: int
    count: int = 1
    accumulate: bool = False
    first: bool = False
    dump: bool = False
    stop: bool = False
    yi: int = 0
    yq: int = 0
    negs: tuple = (False, False, False)
    info: int = 0
    block_repeat: int = 0
    block_length: int = 0

    def word(self):
        return pack(STEP_FIELDS, {
            "block_repeat": self.block_repeat, "block_length": self.block_length,
            "count": self.count, "accumulate": int(self.accumulate), "first": int(self.first),
            "dump": int(self.dump), "stop": int(self.stop), "channel": self.channel,
            "yi": self.yi, "yq": self.yq, "early_neg": int(self.negs[0]),
            "prompt_neg": int(self.negs[1]), "late_neg": int(self.negs[2]), "info": self.info})


def random_info(rng, generation=None, sample=None):
    info = rng.getrandbits(INFO_WIDTH)
    values = unpack(INFO_FIELDS, info)
    if generation is not None:
        values["generation"] = generation
    if sample is not None:
        values["sample"] = sample
    return pack(INFO_FIELDS, values)


# =============================================================================
# Reference accumulators
# =============================================================================
@dataclass
class Entry:
    kind: int
    channel: int
    sums: list
    saturated: int
    info: int

    def describe(self):
        if self.kind == KIND_STOPPED:
            return (f"STOPPED ch {self.channel} generation {info_field(self.info, 'generation')}"
                    f" sample {info_field(self.info, 'sample')}")
        return (f"DUMP ch {self.channel} sums {self.sums} sat {self.saturated:03b}"
                f" info {self.info:#x}")


@dataclass
class Channel:
    sums: list = field(default_factory=lambda: [0] * (2 * CORR_COUNT))
    saturated: int = 0
    open: bool = False


class Reference:
    """Sums and flags of every channel, one step of the script at a time.

    A step repeats one product, so each sum moves monotonically within it and
    the saturating walk of count ops ends where the clamped total ends. A sum
    clips exactly when the unclamped total leaves the range.
    """

    def __init__(self):
        self.channels = {}
        self.entries = []
        self.ops = 0
        self.clips = set()

    def add(self, state, step, count):
        for corr in range(CORR_COUNT):
            sign = -1 if step.negs[corr] else 1
            for part, value in enumerate((step.yi, step.yq)):
                index = 2 * corr + part
                total = state.sums[index] + count * value * sign
                if total > SUM_MAX:
                    self.clips.add((index, "up"))
                if total < SUM_MIN:
                    self.clips.add((index, "down"))
                if total > SUM_MAX or total < SUM_MIN:
                    state.saturated |= 1 << corr
                state.sums[index] = min(SUM_MAX, max(SUM_MIN, total))

    def step(self, step):
        state = self.channels.setdefault(step.channel, Channel())
        self.ops += step.count
        if step.accumulate:
            if step.first:
                state.sums = [0] * (2 * CORR_COUNT)
                state.saturated = 0
                state.open = True
            assert state.open, f"channel {step.channel} accumulates without first"
            self.add(state, step, step.count)
        if step.dump:
            assert step.accumulate, "a dump step also accumulates"
            self.entries.append(Entry(KIND_DUMP, step.channel, list(state.sums), state.saturated,
                                      step.info))
            state.open = False
        if step.stop:
            assert not step.accumulate and not step.first and not step.dump
            self.entries.append(Entry(KIND_STOPPED, step.channel, None, None, step.info))
            state.open = False

    def play(self, script):
        index = 0
        while index < len(script):
            head = script[index]
            if head.block_repeat > 1:
                block = script[index:index + head.block_length]
                for _ in range(head.block_repeat):
                    for step in block:
                        self.step(step)
                index += head.block_length
            else:
                self.step(head)
                index += 1
        return self.entries


# =============================================================================
# Harness
# =============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log

    async def reset(self):
        dut = self.dut
        assert len(dut.load_step_i) == STEP_WIDTH, f"step is {len(dut.load_step_i)} bits"
        assert len(dut.pop_entry_o) == ENTRY_WIDTH, f"entry is {len(dut.pop_entry_o)} bits"
        dut.load_valid_i.value = 0
        dut.load_index_i.value = 0
        dut.load_step_i.value = 0
        dut.start_i.value = 0
        dut.script_length_i.value = 0
        dut.ready_mode_i.value = READY_ALWAYS
        dut.ready_threshold_i.value = 0
        dut.ready_period_i.value = 1
        dut.ready_hold_i.value = 0
        dut.ready_seed_i.value = 1
        dut.pop_index_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_o)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_o)

    async def load(self, script):
        dut = self.dut
        assert len(script) <= SCRIPT_DEPTH
        for index, step in enumerate(script):
            dut.load_valid_i.value = 1
            dut.load_index_i.value = index
            dut.load_step_i.value = step.word()
            await FallingEdge(dut.clk_o)
        dut.load_valid_i.value = 0
        dut.script_length_i.value = len(script)

    async def run(self, script, mode=READY_ALWAYS, threshold=0, period=1, hold=0, seed=1):
        """Plays the script, checks every popped entry and returns the reference."""
        dut = self.dut
        reference = Reference()
        expected = reference.play(script)
        assert len(expected) <= POP_DEPTH
        await self.load(script)
        dut.ready_mode_i.value = mode
        dut.ready_threshold_i.value = threshold
        dut.ready_period_i.value = period
        dut.ready_hold_i.value = hold
        dut.ready_seed_i.value = seed
        dut.start_i.value = 1
        await FallingEdge(dut.clk_o)
        dut.start_i.value = 0
        await FallingEdge(dut.clk_o)

        # Wait in large slices so that Python stays out of the cycle loop
        limit = 4 * reference.ops + 200 * len(expected) + 10_000
        if mode == READY_PERIODIC:
            limit += 2 * period * (len(expected) + 1)
        slice_cycles = 1000
        waited = 0
        wall = time.monotonic()
        while not int(dut.done_o.value):
            assert waited < limit, f"script not done after {waited} cycles"
            await Timer(slice_cycles * CLOCK_PERIOD_PS, unit="ps")
            waited += slice_cycles
            slice_cycles = min(2 * slice_cycles, 50_000)
        for _ in range(20):
            await FallingEdge(dut.clk_o)
        seconds = time.monotonic() - wall
        cycles = int(dut.cycle_count_o.value)
        self.log.info(f"{int(dut.op_count_o.value)} ops in {cycles} cycles, "
                      f"{int(dut.stall_count_o.value)} stalled, {int(dut.wait_count_o.value)} "
                      f"waiting, {seconds:.1f} s ({cycles / max(seconds, 1e-3):.0f} cycles/s)")
        assert not int(dut.error_o.value), "harness saw an entry with nothing outstanding"
        assert int(dut.done_o.value), "queue presented an entry after the script was done"

        popped = []
        for index in range(int(dut.pop_count_o.value)):
            dut.pop_index_i.value = index
            await Timer(1, unit="ps")
            value = dut.pop_entry_o.value
            assert value.is_resolvable, f"popped entry {index} has X or Z bits"
            popped.append(decode_entry(int(value)))
        check(self.log, expected, popped)
        return reference


def check(log, expected, popped):
    errors = []
    for index, (want, seen) in enumerate(zip(expected, popped)):
        problems = []
        if (want.kind, want.channel) != (seen.kind, seen.channel):
            problems.append("kind or channel")
        elif want.kind == KIND_STOPPED:
            for name in ("generation", "sample"):
                if info_field(want.info, name) != info_field(seen.info, name):
                    problems.append(name)
        else:
            for corr in range(CORR_COUNT):
                for part, label in enumerate("IQ"):
                    at = 2 * corr + part
                    if want.sums[at] != seen.sums[at]:
                        problems.append(f"{CORR_NAMES[corr]} {label} {seen.sums[at]} "
                                        f"instead of {want.sums[at]}")
            if want.saturated != seen.saturated:
                problems.append(f"flags {seen.saturated:03b} instead of {want.saturated:03b}")
            if want.info != seen.info:
                problems.append("info")
        if problems:
            errors.append(f"entry {index}: {', '.join(problems)}\n  expected {want.describe()}"
                          f"\n  seen     {seen.describe()}")
    if len(expected) != len(popped):
        errors.append(f"{len(popped)} entries popped, {len(expected)} expected")
    for error in errors[:10]:
        log.error(error)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0].splitlines()[0]}"
    clipped = sum(1 for entry in expected if entry.kind == KIND_DUMP and entry.saturated)
    log.info(f"{len(popped)} entries match, {clipped} with a saturation flag")


def channel_count(dut):
    try:
        return int(dut.ChannelCount.value)
    except (AttributeError, TypeError, ValueError):
        return 24


# =============================================================================
# Random scripts
# =============================================================================
def mix_value(rng):
    return rng.choice([MIX_MIN, MIX_MAX, 0, -1, 1, rng.randint(MIX_MIN, MIX_MAX)])


def random_script(rng, channels, steps):
    """Short interleaved integrations with dumps, stops and idle cycles."""
    script = []
    state = {channel: {"open": False, "generation": rng.getrandbits(8), "sample": 0}
             for channel in channels}
    channel = rng.choice(channels)
    while len(script) < steps:
        if rng.random() > 0.35:
            channel = rng.choice(channels)
        own = state[channel]
        own["sample"] += rng.randint(1, 50)
        roll = rng.random()
        if roll < 0.08:
            script.append(Step(channel=channel, count=rng.randint(1, 3), info=random_info(rng)))
            continue
        if roll < 0.13:
            script.append(Step(channel=channel, stop=True,
                               info=random_info(rng, own["generation"], own["sample"])))
            own["open"] = False
            own["generation"] = (own["generation"] + 1) & 0xFF
            continue
        first = not own["open"] or rng.random() < 0.03
        dump = rng.random() < 0.3
        script.append(Step(channel=channel, count=rng.choice([1, 1, 2, 3, rng.randint(1, 12)]),
                           accumulate=True, first=first, dump=dump, yi=mix_value(rng),
                           yq=mix_value(rng), negs=tuple(rng.random() < 0.5 for _ in range(3)),
                           info=random_info(rng, own["generation"], own["sample"])))
        own["open"] = not dump

    # Close every integration so that each one is seen
    for channel in channels:
        if state[channel]["open"]:
            script.append(Step(channel=channel, accumulate=True, dump=True, yi=mix_value(rng),
                               yq=mix_value(rng), info=random_info(rng)))
    return script


def block_script(rng, channels):
    """Interleaved bursts repeated as a block, with a dump in every pass."""
    first = [Step(channel=channel, accumulate=True, first=True, yi=MIX_MIN, yq=MIX_MAX,
                  info=random_info(rng)) for channel in channels]
    block = []
    for channel in channels:
        block.append(Step(channel=channel, count=rng.randint(1, 9), accumulate=True,
                          yi=mix_value(rng), yq=mix_value(rng),
                          negs=tuple(rng.random() < 0.5 for _ in range(3)), info=random_info(rng)))
    block.append(Step(channel=channels[0], count=2, info=random_info(rng)))
    block.append(Step(channel=channels[0], accumulate=True, dump=True, yi=MIX_MAX, yq=MIX_MIN,
                      info=random_info(rng)))
    block.append(Step(channel=channels[0], accumulate=True, first=True, yi=MIX_MIN, yq=MIX_MIN,
                      negs=(True, False, True), info=random_info(rng)))
    block[0].block_repeat = 40
    block[0].block_length = len(block)
    closing = [Step(channel=channel, accumulate=True, dump=True, yi=3, yq=-4,
                    info=random_info(rng)) for channel in channels]
    return first + block + closing


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_random_interleaved(dut):
    """Interleaved short integrations of many channels under three pop patterns."""
    bench = Bench(dut)
    rng = random.Random(SEED)
    count = channel_count(dut)
    patterns = ((READY_ALWAYS, 0, 1, 0), (READY_RANDOM, 100, 1, 0), (READY_PERIODIC, 0, 97, 92))
    for mode, threshold, period, hold in patterns:
        await bench.reset()
        channels = rng.sample(range(count), min(count, 10))
        script = random_script(rng, channels, 3000)
        await bench.run(script, mode, threshold, period, hold, rng.getrandbits(32))


@cocotb.test()
async def test_burst_blocks(dut):
    """Back-to-back ops of one channel, repeated as blocks."""
    bench = Bench(dut)
    rng = random.Random(SEED + 1)
    count = channel_count(dut)
    await bench.reset()
    for _ in range(3):
        channels = rng.sample(range(count), min(count, 4))
        await bench.run(block_script(rng, channels), READY_RANDOM, 160, 1, 0, rng.getrandbits(32))


@cocotb.test()
async def test_full_queue(dut):
    """Every channel leaves a dump and a STOPPED entry while pops are held off."""
    bench = Bench(dut)
    rng = random.Random(SEED + 2)
    count = channel_count(dut)
    await bench.reset()
    script = []
    for channel in range(count):
        generation = rng.getrandbits(8)
        script.append(Step(channel=channel, count=rng.randint(1, 4), accumulate=True, first=True,
                           dump=True, yi=mix_value(rng), yq=mix_value(rng),
                           negs=tuple(rng.random() < 0.5 for _ in range(3)),
                           info=random_info(rng, generation)))
        script.append(Step(channel=channel, stop=True,
                           info=random_info(rng, generation, rng.getrandbits(32))))
    for channel in range(count):
        script.append(Step(channel=channel, count=3, accumulate=True, first=True, dump=True,
                           yi=MIX_MAX, yq=MIX_MIN, negs=(False, True, False),
                           info=random_info(rng)))

    # Pops start after 400 cycles, when all 2 x ChannelCount entries wait
    await bench.run(script, READY_PERIODIC, 0, 1200, 400, rng.getrandbits(32))


@cocotb.test()
async def test_saturation(dut):
    """Every sum clips up and down, with dumps on and right after a clip."""
    bench = Bench(dut)
    rng = random.Random(SEED + 3)
    count = channel_count(dut)
    await bench.reset()
    assert count >= 5, "five channels are needed"
    picked = rng.sample(range(count), 5)
    on_clip, after_clip, long_first, long_second, light = picked

    # Products by correlator: yi times -1 for a negative replica, else +1
    pattern_a = dict(yi=MIX_MIN, yq=MIX_MAX, negs=(True, False, True))
    pattern_b = dict(yi=MIX_MIN, yq=MIX_MAX, negs=(False, True, False))
    pattern_c = dict(yi=MIX_MAX, yq=MIX_MIN, negs=(False, True, False))
    heavy = ((on_clip, pattern_a), (after_clip, pattern_c), (long_first, pattern_b),
             (long_second, pattern_c))
    burst = 64
    repeat = (1 << 20) // burst - 1

    script = [Step(channel=channel, accumulate=True, first=True, info=random_info(rng), **pattern)
              for channel, pattern in heavy]
    script.append(Step(channel=light, accumulate=True, first=True, yi=5, yq=-7,
                       info=random_info(rng)))
    block = [Step(channel=channel, count=burst, accumulate=True, info=random_info(rng), **pattern)
             for channel, pattern in heavy]
    block.append(Step(channel=light, accumulate=True, yi=17, yq=-9, negs=(True, False, False),
                      info=random_info(rng)))
    block.append(Step(channel=light, accumulate=True, yi=-16, yq=9, negs=(True, False, False),
                      info=random_info(rng)))
    block.append(Step(channel=light, count=1, info=random_info(rng)))
    block[0].block_repeat = repeat
    block[0].block_length = len(block)
    script += block
    done = 1 + burst * repeat

    # 2^20 products of 32 reach 2^25, one over the upper limit and exactly on
    # the lower one, so the dump op clips I of early and late but not prompt
    script.append(Step(channel=on_clip, count=(1 << 20) - done, accumulate=True, dump=True,
                       info=random_info(rng), **pattern_a))

    # Q of early and late sits exactly on -2^25 after 2^20 ops and clips on
    # the next, and the dump follows in the next cycle
    script.append(Step(channel=after_clip, count=(1 << 20) + 1 - done, accumulate=True,
                       info=random_info(rng), **pattern_c))
    script.append(Step(channel=after_clip, accumulate=True, dump=True, yi=3, yq=5,
                       info=random_info(rng)))

    # 31 x 1082401 is exactly 2^25 - 1, so the 31s clip one op later
    script.append(Step(channel=long_first, count=1082402 - done, accumulate=True,
                       info=random_info(rng), **pattern_b))
    script.append(Step(channel=long_first, accumulate=True, dump=True, yi=-2, yq=6,
                       info=random_info(rng)))
    script.append(Step(channel=long_second, count=1082402 - done, accumulate=True, dump=True,
                       info=random_info(rng), **pattern_c))
    script.append(Step(channel=light, accumulate=True, dump=True, yi=1, yq=1,
                       info=random_info(rng)))

    # first clears the flags of the next integration
    for channel in picked:
        script.append(Step(channel=channel, count=2, accumulate=True, first=True, yi=MIX_MAX,
                           yq=MIX_MIN, negs=(True, True, False), info=random_info(rng)))
    for channel in picked:
        script.append(Step(channel=channel, accumulate=True, dump=True, yi=-1, yq=2,
                           info=random_info(rng)))
        script.append(Step(channel=channel, stop=True, info=random_info(rng)))

    reference = await bench.run(script, READY_RANDOM, 128, 1, 0, rng.getrandbits(32))

    # The stimulus must reach what the test is named for
    wanted = {(index, way) for index in range(2 * CORR_COUNT) for way in ("up", "down")}
    assert reference.clips == wanted, f"clips reached: {sorted(reference.clips)}"
    flags = [f"{entry.channel}:{entry.saturated:03b}" for entry in reference.entries
             if entry.kind == KIND_DUMP]
    dut._log.info(f"dump flags by channel: {flags}")
