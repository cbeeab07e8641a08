# =============================================================================
# test_trk_aiding.py : aiding through a step and vector mode
# =============================================================================

import math
import os
from dataclasses import dataclass

import cocotb
import numpy as np

from model import bba_trk_float_model as fl
from model import bba_trk_model as tm
from model import bba_trk_stimulus as st
from model import bba_trk_targets as tt

from bba_trk_flow import new_bench, stop_all
from bba_trk_scoreboard import KIND_DUMP, parse_record

# =============================================================================
# Sizes
# =============================================================================
# On the model alone the unaided channel passes a quarter cycle 54 dumps after
# the step, so its failure is checked only on runs of 56 dumps after the step
# or more, which the heavy size gives.
HEAVY = os.environ.get("BBA_TRK_HEAVY", "0") == "1"
DUMPS = 60 if HEAVY else 5
STEP_DUMPS = 2
UNAIDED_CHECK_DUMPS = 56

WORD = 1 << 32
START = tt.START_SAMPLE
SAMPLES_PER_DUMP = tt.SAMPLES_PER_DUMP
SETTLE_SAMPLES = 400
COMMIT_LEAD = 200

# A Costas loop rests every half cycle, so an error past a quarter cycle has
# left its own resting point and slips.
SLIP_CYCLES = 0.25

# =============================================================================
# Channels and profiles
# =============================================================================
AIDED, UNAIDED, VECTOR = range(3)
TAGS = {AIDED: 0xA1D0, UNAIDED: 0xA1D1, VECTOR: 0x7EC0}

AIDED_PROFILE_INDEX = 0
VECTOR_PROFILE_INDEX = 1
PROFILES = [tt.AIDED_PROFILE, tt.LOCK_PROFILE, tt.AIDED_PROFILE,
            tt.AIDED_PROFILE]

AIDING_SEED = 0
VECTOR_SEED = 11


def run_config(**changes) -> tm.RunCfg:
    settings = dict(n=tt.PERIODS, pull_profile=AIDED_PROFILE_INDEX,
                    lock_profile=AIDED_PROFILE_INDEX, auto=0, force_stage=1,
                    **tt.LOCK_SETTINGS)
    settings.update(changes)
    return tm.RunCfg(**settings)


def channel_address(channel: int, offset: int) -> int:
    return tm.REG_CHANNEL + tm.CHANNEL_STRIDE * channel + offset


def commit_writes(channel: int, commit) -> list:
    _, time, carrier, rate, code = commit
    return [(tm.REG_AID_CARRIER, carrier & (WORD - 1)), (tm.REG_AID_RATE, rate & 0xFFFFFF),
            (tm.REG_AID_CODE, code & (WORD - 1)), (tm.REG_AID_TIME, time & (WORD - 1)),
            (channel_address(channel, tm.CH_COMMAND), tm.COMMAND_AID)]


# =============================================================================
# Scene
# =============================================================================
@dataclass
class Scene:
    """Two channels on one signal through a 4 g step, one of them aided, and
    a vector-mode channel on a second signal in the same input."""

    dumps: int
    step_dumps: int = STEP_DUMPS

    def __post_init__(self):
        rate = tt.ACCELERATION_G * tt.STANDARD_GRAVITY / tt.L1_WAVELENGTH
        self.step = START + self.step_dumps * SAMPLES_PER_DUMP + 1
        self.last = START + (self.dumps + 1) * SAMPLES_PER_DUMP
        self.total = self.last + SETTLE_SAMPLES
        self.aiding = tt.target_signal(AIDING_SEED, aligned=True,
                                       steps=[st.Step(sample=self.step, rate=rate)])

        # The vector signal carries no noise of its own and the aiding signal's
        # amplitude, so both sit at 40 dB-Hz in the one noise.
        self.vector = tt.target_signal(
            VECTOR_SEED, cn0_dbhz=None, amplitude=self.aiding.amplitude, doppler_hz=-2345.6,
            doppler_rate_hz_s=35.0,
            steps=[st.Step(sample=START + 150 * SAMPLES_PER_DUMP + 77, rate=-60.0)])
        self.if_word = st.carrier_word(st.IF_HZ)

        # Start fields and run-time fields
        self.configs = {
            AIDED: tt.handover(self.aiding, tag=TAGS[AIDED]),
            UNAIDED: tt.handover(self.aiding, tag=TAGS[UNAIDED]),
            VECTOR: tt.handover(self.vector, code_error_chips=0.05, doppler_error_hz=3.0,
                                tag=TAGS[VECTOR], slot=1),
        }
        self.vector_run = run_config(pull_profile=VECTOR_PROFILE_INDEX,
                                     lock_profile=VECTOR_PROFILE_INDEX, carrier_open=1,
                                     code_open=1)
        self.runs = {AIDED: run_config(), UNAIDED: run_config(), VECTOR: self.vector_run}

        # The step lands just after a commit, so the aiding misses it for almost 20 ms
        self.aided_commits = tt.aiding_commits(self.aiding, self.step - 1, self.last,
                                               tt.AID_PERIOD)
        offsets = np.random.default_rng([0xAC, VECTOR_SEED]).integers(-4000, 4000, size=1000)
        self.vector_commits = tt.aiding_commits(self.vector, START + 3000, self.last,
                                                tt.AID_PERIOD + 123,
                                                code_offset=lambda k: int(offsets[k]))

        # Lock stage forced over the first two dumps, then automatic
        automatic = [(channel_address(channel, offset), value)
                     for channel in (AIDED, UNAIDED)
                     for offset, value in run_config(auto=1).words()]
        self.events = [(START + SAMPLES_PER_DUMP + SAMPLES_PER_DUMP // 2, automatic)]
        for channel, commits in ((AIDED, self.aided_commits), (VECTOR, self.vector_commits)):
            self.events += [(commit[1] - COMMIT_LEAD, commit_writes(channel, commit))
                            for commit in commits]
        self.events.sort(key=lambda event: event[0])

    def setup_writes(self) -> list:
        """Slots, profiles, IF word, start and run-time fields and timed starts."""
        writes = []
        for slot, signal in ((0, self.aiding), (1, self.vector)):
            config = tm.SlotCfg(length=len(signal.code), chips=signal.code)
            writes += [(tm.REG_CODE + 256 * slot + 4 * index, value)
                       for index, value in enumerate(config.code_words())]
            writes.append((tm.REG_SLOT_CFG + 8 * slot, config.cfg_word()))
        for number, profile in enumerate(PROFILES):
            writes += [(tm.REG_PROFILE_STAGE + 4 * index, coefficient.word())
                       for index, coefficient in enumerate(profile)]
            writes.append((tm.REG_PROFILE_COMMIT, number))
        writes.append((tm.REG_IF_WORD, self.if_word & (WORD - 1)))
        for channel, config in self.configs.items():
            writes += [(channel_address(channel, offset), value)
                       for offset, value in config.words() + self.runs[channel].words()]
            writes.append((channel_address(channel, tm.CH_COMMAND),
                           tm.COMMAND_START | tm.COMMAND_TIMED))
        return writes

    def samples(self):
        """4-bit input: the aiding signal in its noise plus the noiseless vector signal."""
        total = (self.aiding.complex_samples(self.total)
                 + self.vector.complex_samples(self.total))
        i_values = np.clip(np.floor(total.real + 0.5), -8, 7).astype(np.int64)
        q_values = np.clip(np.floor(total.imag + 0.5), -8, 7).astype(np.int64)
        return i_values, q_values

    def model_alone(self) -> dict:
        """Dump records of each channel on the bit-exact model, without the block."""
        model = tm.TrkModel(channel_count=len(self.configs))
        for address, value in self.setup_writes():
            if model.apb_write(address, value, count=0):
                raise RuntimeError(f"model refused a write to 0x{address:04x}")
        i_values, q_values = self.samples()
        given = 0
        for count, writes in self.events + [(self.total, [])]:
            model.port_samples(given, i_values[given:count], q_values[given:count])
            given = count
            for address, value in writes:
                if model.apb_write(address, value, count=count):
                    raise RuntimeError(f"model refused a write to 0x{address:04x}")
        return by_channel([record_fields(record) for record in model.records()])


def record_fields(record: dict) -> dict:
    return parse_record(record["beats"])


def by_channel(records) -> dict:
    dumps = {channel: [] for channel in TAGS}
    for fields in records:
        if fields["kind"] == KIND_DUMP:
            dumps[fields["channel"]].append(fields)
    return dumps


# =============================================================================
# Measurements
# =============================================================================
def carrier_error(signal: st.Signal, start: int, records) -> np.ndarray:
    """True carrier phase less the NCO's at each dump end, in cycles."""
    numbers = np.array([fields["dump_sample"] + 1 for fields in records], dtype=np.float64)
    nco = np.array([fields["carrier_cycles"] + fields["carrier_phase"] / WORD
                    for fields in records])
    origin = np.round(signal.true_carrier_phase([start])[0])
    return signal.true_carrier_phase(numbers) - origin - nco


def first_slip(error: np.ndarray, numbers: np.ndarray, step: int):
    """Dumps from the step to the first error past SLIP_CYCLES, or None."""
    after = np.flatnonzero(numbers >= step)
    slipped = [index for index in after if abs(error[index]) >= SLIP_CYCLES]
    return int(slipped[0] - after[0]) if slipped else None


def step_outcome(scene: Scene, records) -> dict:
    error = carrier_error(scene.aiding, START, records)
    numbers = np.array([fields["dump_sample"] for fields in records])
    after = numbers >= scene.step
    return dict(held=all(fields["stage"] for fields in records),
                largest=float(np.max(np.abs(error))),
                after=int(np.sum(after)),
                slip=first_slip(error, numbers, scene.step))


def open_loop_mismatches(scene: Scene, records) -> list:
    """Dumps whose NCO fields differ from the integer prediction of the aiding alone."""
    config = scene.configs[VECTOR]
    phase, code = tt.predict_open_loop(config, scene.if_word, scene.vector_commits,
                                       records[-1]["dump_sample"])
    length = len(scene.vector.code)
    mismatches = []
    for fields in records:
        index = fields["dump_sample"] - config.start_time
        wide = int(phase[index]) % (1 << 64)
        periods = (fields["epoch"] - config.epoch) & (WORD - 1)
        total = periods * length * WORD + fields["code_frac"]
        if (fields["carrier_loop"] != 0 or fields["code_loop"] != 0
                or (fields["carrier_cycles"], fields["carrier_phase"]) != (wide >> 32,
                                                                           wide & (WORD - 1))
                or int(code[index]) != total or int(code[index - 1]) >> 32 >= periods * length):
            mismatches.append(fields["dump_sample"])
    return mismatches


def replay_mismatches(scene: Scene, records) -> list:
    """Dumps whose update fields differ from the loop update replayed on their own sums."""
    state = tm.LoopState()
    config = scene.configs[VECTOR]
    mismatches = []
    for index, fields in enumerate(records):
        entry = tm.DumpEntry(channel=VECTOR, generation=fields["generation"], first=(index == 0),
                             pilot=config.pilot, sample_lost=False,
                             sample=fields["dump_sample"], epoch=fields["epoch"],
                             sec_index=fields["sec_index"], phase=fields["carrier_phase"],
                             cycles=fields["carrier_cycles"], frac=fields["code_frac"],
                             run=scene.vector_run, sums=sums(fields),
                             saturated=(False,) * 3)
        update = tm.loop_update(state, entry, PROFILES)
        if any(int(fields[key.lower()]) != int(update[key.lower()]) for key in tt.REPLAYED):
            mismatches.append(fields["dump_sample"])
    return mismatches


def sums(fields) -> tuple:
    return tuple(fields[key] for key in ("ie", "qe", "ip", "qp", "il", "ql"))


def float_outliers(scene: Scene, records) -> list:
    """Discriminators further from the float ones than the CORDIC truncation allows."""
    pilot = bool(scene.configs[VECTOR].pilot)
    period = 65536 if pilot else 32768
    previous = None
    outliers = []
    for fields in records:
        values = sums(fields)
        early, prompt, late = (complex(values[k], values[k + 1]) for k in (0, 2, 4))
        normalized = list(values) + ([previous.real, previous.imag] if previous is not None else [])
        scale = 2.0 ** max(0, max(abs(int(v)).bit_length() for v in normalized) - 15)

        # Small sums are not scaled up before the CORDIC, so allow about 8 LSB
        # of its truncation on the 16-bit inputs.
        pll = fl.pll_error(prompt, pilot) * 65536
        bad = tt.wrapped(fields["pll"] - pll, period) > 4 + 8 * 65536 / (
            2 * math.pi * abs(prompt) / scale + 1)
        dll = fl.dll_error(early, late) * 32768
        total = 1.6468 * (abs(early) + abs(late)) / scale
        bad |= abs(fields["dll"] - dll) > 8 + 16 * (32768 + abs(dll)) / (total + 1)
        if previous is not None:
            fll = fl.fll_error(previous, prompt, pilot) * 65536
            product = abs(previous) * abs(prompt) / scale ** 2
            product /= 2.0 ** max(0, math.ceil(math.log2(product + 1)) - 15)
            bad |= tt.wrapped(fields["fll"] - fll, period) > 4 + 8 * 65536 / (
                2 * math.pi * product + 1)
        if bad:
            outliers.append(fields["dump_sample"])
        previous = prompt
    return outliers


# =============================================================================
# Run on the block
# =============================================================================
async def play_scene(bench, scene: Scene):
    """Configure, play every sample and make each event's writes on time."""
    for address, value in scene.setup_writes():
        await bench.write(address, value)
    i_values, q_values = scene.samples()
    bench.play_regular(i_values, q_values)

    # Each event's writes follow the sample numbered at its count
    for count, writes in scene.events:
        await bench.env.wait_until(bench.epoch.samples[count][0] + 1)
        for address, value in writes:
            await bench.write(address, value)
        bench.collect()
    await bench.wait_played()
    await stop_all(bench, list(TAGS))
    await bench.settle()
    bench.check_records()
    return by_channel(map(parse_record, bench.seen_records()))


@cocotb.test()
async def aiding_through_a_step_and_vector_mode(dut):
    """A 4 g step at 40 dB-Hz and T = 1 ms on an aided and an unaided channel,
    and a vector-mode channel whose NCOs follow its commits alone."""
    bench = await new_bench(dut)
    board = bench.board
    scene = Scene(DUMPS)
    dumps = await play_scene(bench, scene)
    for channel in TAGS:
        board.expect(len(dumps[channel]) >= DUMPS,
                     f"channel {channel}: {len(dumps[channel])} dumps, {DUMPS} expected")

    # Aiding through the step
    aided = step_outcome(scene, dumps[AIDED])
    unaided = step_outcome(scene, dumps[UNAIDED])
    for name, outcome in (("aided", aided), ("unaided", unaided)):
        bench.log.info(f"{name}: lock stage held {outcome['held']}, largest carrier phase "
                       f"error {outcome['largest']:.4f} cycles, {outcome['after']} dumps after "
                       f"the step, first error past {SLIP_CYCLES} cycles "
                       f"{outcome['slip']} dumps after it")
    board.expect(aided["held"] and aided["largest"] < SLIP_CYCLES,
                 f"aided channel: lock stage held {aided['held']}, largest error "
                 f"{aided['largest']:.4f} cycles")
    if unaided["after"] >= UNAIDED_CHECK_DUMPS:
        board.expect(not unaided["held"] or unaided["slip"] is not None,
                     f"unaided channel held the lock stage without a slip over "
                     f"{unaided['after']} dumps after the step")

    # Vector mode
    records = dumps[VECTOR]
    board.expect(all(fields["carrier_open"] and fields["code_open"] for fields in records),
                 "vector channel: loops not latched open")
    for name, mismatches in (("open-loop NCO", open_loop_mismatches(scene, records)),
                             ("loop update replay", replay_mismatches(scene, records)),
                             ("float discriminator", float_outliers(scene, records))):
        bench.log.info(f"vector mode: {name} mismatches in {len(mismatches)} of "
                       f"{len(records)} dumps")
        board.expect(not mismatches, f"vector mode: {name} mismatch at dumps {mismatches[:8]}")
    bench.finish()
