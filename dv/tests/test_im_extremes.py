# =============================================================================
# test_im_extremes.py : blanker, monitor, notch and AGC at their extremes
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv

SIZES = {
    #                   ci      heavy
    "lead":           (512,    1024),
    "quiet":          (1024,   2048),
    "long_pulse":     (5000,   70000),
    "between":        (1000,   0),
    "short_pulse":    (600,    0),
    "held":           (6000,   0),
    "tail":           (2000,   4096),
    "mon_window":     (12,     16),
    "sum_window":     (10,     16),
    "averages":       (4096,   4096),
    "ceiling":        (4096,   8192),
}

PROGRAM_START = 4
NOISE_SIGMA = 8.0
TONE_DB = 30.0
TONE_HZ = 1.7e6
PULSE_AMPLITUDE = 1800.0
PULSE_HZ = -2.9e6
LONGEST_SHIFT = 16
LONGEST_RUN = 16
SETTLE_SHIFT = 8
SHORT_RUN = 8
QUICK_SHIFT = 4

REG_MON_IN_POWER_LO = 0x104
REG_MON_IN_POWER_HI = 0x108
REG_MON_RQ_POWER_LO = 0x10C
REG_MON_RQ_POWER_HI = 0x110
REG_MON_OUT_POWER = 0x114
REG_MON_IN_CLIPS = 0x124
REG_MON_OUT_CLIPS = 0x128
MON_SUMS = (st.REG_MON_INDEX, REG_MON_IN_POWER_LO, REG_MON_IN_POWER_HI, REG_MON_RQ_POWER_LO,
            REG_MON_RQ_POWER_HI, REG_MON_OUT_POWER, st.REG_MON_BLANKED, st.REG_MON_PULSES,
            st.REG_MON_SUSPENSIONS, REG_MON_IN_CLIPS, REG_MON_OUT_CLIPS, 0x12C, st.REG_MON_FLOOR,
            st.REG_MON_GAIN)


def reg_mon_avg_x(stage: int) -> int:
    return 0x14C + 32 * stage


def reg_mon_avg_y(stage: int) -> int:
    return 0x150 + 32 * stage


MON_STAGES = tuple(address for stage in range(4)
                   for address in (st.reg_mon_zero_i(stage), st.reg_mon_zero_q(stage), st.reg_mon_stage(stage),
                                   reg_mon_avg_x(stage), reg_mon_avg_y(stage)))


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def amplitude_db(amplitude: float, noise_sigma: float) -> float:
    return 10.0 * math.log10(amplitude ** 2 / (2.0 * noise_sigma ** 2))


def spread(transfers):
    """Transfers in cycle order, each at least two cycles after the one before.
    Staging writes and commits keep their cycles, and reads and IRQ_STATUS
    clears move later, in their own order, to the next free cycle."""
    def movable(transfer):
        return not transfer.write or transfer.addr == st.REG_IRQ_STATUS

    fixed = sorted((transfer for transfer in transfers if not movable(transfer)), key=lambda item: item.cycle)
    taken = {transfer.cycle for transfer in fixed}
    for previous, transfer in zip(fixed, fixed[1:]):
        if transfer.cycle < previous.cycle + 2:
            raise ValueError(f"writes at cycles {previous.cycle} and {transfer.cycle}")
    earliest = None
    for transfer in sorted((transfer for transfer in transfers if movable(transfer)), key=lambda item: item.cycle):
        cycle = transfer.cycle if earliest is None else max(transfer.cycle, earliest)
        while cycle in taken or cycle - 1 in taken or cycle + 1 in taken:
            cycle += 1
        transfer.cycle = cycle
        taken.add(cycle)
        earliest = cycle + 2
    return sorted(transfers, key=lambda item: item.cycle)


def window_transfers(out_cycles, window: int, addresses, first: int = 0):
    """Reads of addresses after the output cycle of every window's last
    sample, then a WINDOW clear, so that every window is published."""
    transfers = []
    size = 1 << window
    for last in range(first + size - 1, len(out_cycles), size):
        cycle = out_cycles[last] + 30
        for index, addr in enumerate(addresses):
            transfers.append(st.Transfer(cycle + 2 * index, False, addr))
        transfers.append(st.Transfer(cycle + 2 * len(addresses), True, st.REG_IRQ_STATUS, st.IRQ_WINDOW))
    return transfers


def reads_of(accesses, address: int):
    return [access.read_data for access in accesses if not access.write and access.address == address]


def flags(records, name: str) -> np.ndarray:
    return np.array([bool(getattr(record, name)) for record in records])


def first_index(values, start: int = 0):
    hits = np.nonzero(np.asarray(values[start:]))[0]
    return int(hits[0]) + start if len(hits) else None


def blank_ctrl(settings: st.Settings, **fields) -> tuple:
    for name, value in fields.items():
        setattr(settings, name, value)
    return st.word_of(settings, st.REG_BLANK_CTRL)


# =============================================================================
# Blanker at f = 16 and a run limit of 2^16
# =============================================================================
def blanker_scene(lengths) -> st.Scene:
    count = sum(lengths.values())
    pulses = [st.RectPulse(lengths["lead"] + lengths["quiet"], lengths["long_pulse"],
                           amplitude_db(PULSE_AMPLITUDE, NOISE_SIGMA), PULSE_HZ, 0.4)]
    if lengths["short_pulse"]:
        start = lengths["lead"] + lengths["quiet"] + lengths["long_pulse"] + lengths["between"]
        pulses.append(st.RectPulse(start, lengths["short_pulse"], amplitude_db(PULSE_AMPLITUDE, NOISE_SIGMA),
                                   PULSE_HZ, 0.8))
    return st.Scene(count=count, noise_sigma=NOISE_SIGMA, tones=[st.Tone(TONE_DB, TONE_HZ, 0.2)],
                    pulses=pulses, seed=61)


def blanker_settings() -> st.Settings:
    # Stage 0 in AUTO at t = 16 takes its first decision when the warm count
    # reaches its saturation value 4 x 2^16. The AGC counts parts of
    # magnitude 1 or more against the largest target over windows of 2^16.
    settings = st.Settings(blank_enable=0, floor_shift=SETTLE_SHIFT, run_limit=LONGEST_RUN, pre=2, post=32,
                           agc_window=16, agc_step=2, agc_level=1, target=0xFFFF,
                           mon_window=st.size(SIZES, "mon_window"))
    stage = settings.stages[0]
    stage.mode, stage.average = st.MODE_AUTO, 16
    return settings


def blanker_case():
    heavy = st.heavy()
    lengths = {name: st.size(SIZES, name) for name in ("lead", "quiet", "long_pulse", "between", "short_pulse",
                                                       "held", "tail")}
    if heavy:
        # the suspension runs 4 x 2^16 samples from the end of the run
        lengths["held"] = (4 << LONGEST_SHIFT) - (lengths["long_pulse"] - (1 << LONGEST_RUN))
    scene = blanker_scene(lengths)
    rendered = scene.render()
    settings = blanker_settings()
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    irq_enable = st.IRQ_SUSPENSION | 1 << st.IRQ_CHANGE_SHIFT
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, irq_enable))
    cycles = st.regular_cycles(scene.count, start=transfers[-1].cycle + 2)
    out_cycles = st.output_cycles(cycles)

    # floor settled at f = 8, then blanking on at f = 16 and l = 16
    lead = lengths["lead"]
    transfers += st.update([blank_ctrl(settings, blank_enable=1, floor_shift=LONGEST_SHIFT)], int(cycles[lead - 1]))
    marks = {"on": lead}
    pulse = lead + lengths["quiet"]
    marks["pulse"] = pulse
    if not heavy:
        # a run limit of 2^8 for the short pulse, and f = 4 to end its suspension
        limit_at = pulse + lengths["long_pulse"] + lengths["between"] // 2
        transfers += st.update([blank_ctrl(settings, run_limit=SHORT_RUN)], int(cycles[limit_at]))
        short = pulse + lengths["long_pulse"] + lengths["between"]
        quick_at = short + lengths["short_pulse"] + lengths["held"]
        transfers += st.update([blank_ctrl(settings, floor_shift=QUICK_SHIFT)], int(cycles[quick_at]))
        marks["short"] = short
        suspension = short + (1 << SHORT_RUN)
    else:
        suspension = pulse + (1 << LONGEST_RUN)
    marks["suspension"] = suspension

    # status in the suspension, then the sticky bit cleared
    probe = out_cycles[suspension + 100] + 40
    transfers += [st.Transfer(probe, False, st.REG_STATUS), st.Transfer(probe + 2, False, st.REG_IRQ_STATUS),
                  st.Transfer(probe + 4, True, st.REG_IRQ_STATUS, st.IRQ_SUSPENSION),
                  st.Transfer(probe + 6, False, st.REG_IRQ_STATUS)]
    registers = MON_SUMS + (st.reg_mon_stage(0), reg_mon_avg_x(0), reg_mon_avg_y(0))
    transfers += window_transfers(out_cycles, settings.mon_window, registers)
    end = out_cycles[-1] + 100
    transfers += [st.Transfer(end, False, st.REG_STATUS), st.Transfer(end + 2, False, st.REG_IRQ_STATUS),
                  st.Transfer(end + 4, False, st.REG_SAMPLE_COUNT), st.Transfer(end + 6, False, st.REG_MISSED_COUNT)]
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), spread(transfers), scene, rendered)
    return case, marks


def run_lengths(values: np.ndarray):
    """(start, length) of every run of True."""
    edges = np.diff(np.concatenate(([0], values.astype(np.int8), [0])))
    starts = np.nonzero(edges == 1)[0]
    ends = np.nonzero(edges == -1)[0]
    return list(zip(starts.tolist(), (ends - starts).tolist()))


async def blanker_extremes(env: ImEnv):
    heavy = st.heavy()
    case, marks = blanker_case()
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board
    label = "blanker"
    board.expect(len(records) == len(case.arrivals), f"{label}: {len(records)} samples out of {len(case.arrivals)}")

    entry = flags(records, "blank_entry")
    blank = flags(records, "blank")
    suspended = flags(records, "suspended")
    starts = [number for number, record in enumerate(records) if record.suspension_start]
    longest = [number for number, record in enumerate(records)
               if record.settings.floor_shift == LONGEST_SHIFT and record.settings.run_limit == LONGEST_RUN]
    env.log.info(f"{label}: f = 16 and l = 16 from sample {longest[0] if longest else None}, suspensions "
                 f"from samples {starts}, {int(blank.sum())} blanked, {int(entry.sum())} at entry")
    board.expect(not entry[:marks["on"]].any(), f"{label}: blanked before blanking was on")
    board.expect(not flags(records[marks["on"]:marks["pulse"]], "exceeded").any(),
                 f"{label}: a sample exceeds before the pulse")

    # run at entry: 2^l samples end in a suspension from the next sample
    runs = run_lengths(entry)
    env.log.info(f"{label}: runs blanked at entry (start, length) {runs[:6]}")
    first_run = runs[0] if runs else (None, 0)
    board.expect(first_run[0] == marks["pulse"], f"{label}: first run at entry {first_run}, pulse at {marks['pulse']}")
    if heavy:
        board.expect(first_run[1] == 1 << LONGEST_RUN, f"{label}: first run of {first_run[1]} samples at "
                     f"entry, run limit {1 << LONGEST_RUN}")
    else:
        pulse_length = st.size(SIZES, "long_pulse")
        board.expect(first_run[1] == pulse_length + 32, f"{label}: run of {first_run[1]} samples at entry, "
                     f"pulse of {pulse_length} and post window of 32")
        board.expect(not suspended[:marks["short"]].any(), f"{label}: suspended under l = 16 before 2^16 samples")
    board.expect(starts[:1] == [marks["suspension"]], f"{label}: suspension from sample {starts[:1]}, "
                 f"{marks['suspension']} expected")
    board.expect(len(starts) == 1, f"{label}: {len(starts)} suspensions")
    if not starts:
        board.fail_if_any()
    first = starts[0]
    limit = 1 << records[first - 1].settings.run_limit
    board.expect(entry[first - limit:first].all() and not suspended[first - limit:first].any(),
                 f"{label}: the {limit} samples before the suspension are not all blanked at entry")

    # suspension of 4 x 2^f samples at least, ended by a sample that does not exceed
    length = int(np.argmin(suspended[first:])) if not suspended[first:].all() else len(records) - first
    end = first + length
    env.log.info(f"{label}: suspension of {length} samples from sample {first}")
    board.expect(end < len(records), f"{label}: the suspension did not end")
    if end < len(records):
        closing = records[end]
        count_needed = 4 << closing.settings.floor_shift
        board.expect(length >= count_needed, f"{label}: suspension of {length}, under {count_needed}")
        board.expect(not closing.exceeded and not closing.blank_entry,
                     f"{label}: sample {end} ended the suspension although it exceeds")
        if heavy:
            board.expect(length == 4 << LONGEST_SHIFT, f"{label}: suspension of {length}, 4 x 2^16 expected")
        else:
            quick = first_index([record.settings.floor_shift == QUICK_SHIFT for record in records])
            board.expect(end == quick, f"{label}: suspension ended at sample {end}, f = 4 from sample {quick}")
        board.expect(not suspended[end:].any(), f"{label}: suspended again after sample {end}")

    # monitor counts over every window against the flags
    windows = [access for access in accesses if not access.write and access.address == st.REG_MON_INDEX]
    size = 1 << records[0].settings.mon_window
    covered = len(windows) * size
    blanked = sum(reads_of(accesses, st.REG_MON_BLANKED))
    pulses = sum(reads_of(accesses, st.REG_MON_PULSES))
    suspensions = sum(reads_of(accesses, st.REG_MON_SUSPENSIONS))
    pulse_starts = int(flags(records[:covered], "pulse_start").sum())
    env.log.info(f"{label}: {len(windows)} windows read, MON_BLANKED {blanked}, MON_PULSES {pulses}, "
                 f"MON_SUSPENSIONS {suspensions}")
    board.expect([access.read_data for access in windows] == list(range(len(windows))),
                 f"{label}: windows read {[access.read_data for access in windows]}")
    board.expect(blanked == int(blank[:covered].sum()), f"{label}: MON_BLANKED adds up to {blanked}, "
                 f"{int(blank[:covered].sum())} blanked")
    board.expect(pulses == pulse_starts, f"{label}: MON_PULSES adds up to {pulses}, {pulse_starts} runs")
    board.expect(suspensions == int(first < covered), f"{label}: MON_SUSPENSIONS adds up to {suspensions}")

    # status in the suspension, sticky bit and the interrupt at O + 1
    status = reads_of(accesses, st.REG_STATUS)
    irq_status = reads_of(accesses, st.REG_IRQ_STATUS)
    board.expect(bool(status) and status[0] & st.STATUS_SUSPENDED, f"{label}: STATUS.SUSPENDED clear in the "
                 f"suspension")
    board.expect(len(irq_status) >= 2 and irq_status[0] & st.IRQ_SUSPENSION and
                 not irq_status[1] & st.IRQ_SUSPENSION, f"{label}: IRQ_STATUS.SUSPENSION read {irq_status[:2]}")
    board.expect(not status[-1] & st.STATUS_SUSPENDED, f"{label}: STATUS.SUSPENDED set at the end")
    rises = [cycle for cycle, level in env.epoch.irq_changes if level]
    board.expect(rises[:1] == [records[first].output + 1], f"{label}: irq_o rose in cycles {rises[:2]}, "
                 f"suspension at output cycle {records[first].output}")

    # stage 0 at t = 16 decides first when its warm count saturates at 4 x 2^16
    engaged = first_index([record.engaged[0] for record in records])
    if heavy:
        warm = int(np.cumsum(~blank)[engaged]) if engaged is not None else None
        env.log.info(f"{label}: stage 0 engaged at sample {engaged}, warm count {warm}")
        board.expect(warm == 4 << 16, f"{label}: stage 0 engaged with a warm count of {warm}, 4 x 2^16 expected")
        board.expect(engaged is not None and records[engaged].change & 1, f"{label}: no CHANGE at the engagement")
        board.expect(engaged is not None and rises[1:2] == [records[engaged].output + 1],
                     f"{label}: irq_o rose in cycles {rises[:3]}, engagement at output cycle "
                     f"{records[engaged].output if engaged is not None else None}")
        board.expect(bool(status) and status[-1] >> st.STATUS_ENGAGED_SHIFT & 1, f"{label}: STATUS.ENGAGED clear")
        gains = sorted({record.gain for record in records})
        env.log.info(f"{label}: AGC gains {gains}")
    else:
        board.expect(engaged is None, f"{label}: stage 0 with t = 16 engaged at sample {engaged}")
    board.fail_if_any()


# =============================================================================
# Monitor sums at full-scale input
# =============================================================================
FULL_TONE_HZ = 2.0e6
OPPOSITE_HZ = FULL_TONE_HZ - st.SAMPLE_RATE_HZ / 2


def full_scale_tone(count: int, amplitude: float, offset_hz: float, noise_sigma: float = 0.0, seed: int = 0):
    numbers = np.arange(count, dtype=np.float64)
    values = amplitude * np.exp(2j * np.pi * np.mod(numbers * (offset_hz / st.SAMPLE_RATE_HZ), 1.0))
    if noise_sigma:
        rng = np.random.default_rng([0xE87, seed])
        values = values + noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return st.quantize(values)


def monitor_parts(phase: str, count: int):
    if phase == "constant":
        return np.full(count, st.INPUT_MIN), np.full(count, st.INPUT_MIN)
    if phase == "alternate":
        even = np.arange(count) % 2 == 0
        return np.where(even, st.INPUT_MAX, st.INPUT_MIN), np.where(even, st.INPUT_MIN, st.INPUT_MAX)
    return full_scale_tone(count, 2896.0, FULL_TONE_HZ)


def amplifying_stages(settings: st.Settings):
    """Four ON stages at b = 2 with their zeros opposite the tone, where each
    passes it 2 / (1 + beta) = 1.14 times stronger."""
    zero = st.zero_fields(OPPOSITE_HZ)
    for stage in settings.stages:
        stage.mode, stage.width, stage.step, stage.average = st.MODE_ON, 2, 15, 4
        stage.zero_real, stage.zero_imag = zero


async def monitor_sums(env: ImEnv):
    label = "monitor"
    window = st.size(SIZES, "sum_window")
    size = 1 << window
    phases = ["constant", "alternate", "tone", "tone"] if not st.heavy() else ["constant", "tone"]
    parts = [monitor_parts(phase, size) for phase in phases]
    i = np.concatenate([part[0] for part in parts])
    q = np.concatenate([part[1] for part in parts])

    # the largest manual gain saturates every output part that is not zero
    settings = st.Settings(agc_auto=0, gain=(0xFFFF, 0), mon_window=window)
    transfers = st.program(settings, PROGRAM_START)
    cycles = st.regular_cycles(len(i), start=transfers[-1].cycle + 2)
    tone_at = phases.index("tone") * size
    amplifying_stages(settings)
    transfers += st.update([st.word_of(settings, st.reg_notch_ctrl(stage)) for stage in range(4)]
                           + [st.word_of(settings, st.reg_notch_zero(stage)) for stage in range(4)],
                           int(cycles[tone_at - 1]) - 40)
    transfers += window_transfers(st.output_cycles(cycles), window, MON_SUMS + MON_STAGES)
    case = st.Case(st.arrivals(cycles, i, q), spread(transfers))
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    def read(address):
        return reads_of(accesses, address)

    def wide(low, high):
        return [lo | hi << 32 for lo, hi in zip(read(low), read(high))]

    in_power, rq_power = wide(REG_MON_IN_POWER_LO, REG_MON_IN_POWER_HI), wide(REG_MON_RQ_POWER_LO, REG_MON_RQ_POWER_HI)
    out_power, in_clips, out_clips = read(REG_MON_OUT_POWER), read(REG_MON_IN_CLIPS), read(REG_MON_OUT_CLIPS)
    board.expect(read(st.REG_MON_INDEX) == list(range(len(phases))), f"{label}: windows read "
                 f"{read(st.REG_MON_INDEX)}, {len(phases)} expected")
    if len(in_power) < len(phases):
        board.fail_if_any()

    # input sums from the parts, and with the stages OFF the requantizer input is the input
    for number, phase in enumerate(phases):
        span = slice(number * size, (number + 1) * size)
        part_i, part_q = i[span].astype(np.int64), q[span].astype(np.int64)
        power = int(np.sum(part_i * part_i + part_q * part_q))
        clips = int(np.count_nonzero(np.isin(part_i, (st.INPUT_MIN, st.INPUT_MAX)))
                    + np.count_nonzero(np.isin(part_q, (st.INPUT_MIN, st.INPUT_MAX))))
        env.log.info(f"{label}: window {number} ({phase}) MON_IN_POWER {in_power[number]:#x}, MON_RQ_POWER "
                     f"{rq_power[number]:#x}, MON_OUT_POWER {out_power[number]}, clips {in_clips[number]} in and "
                     f"{out_clips[number]} out")
        board.expect(in_power[number] == power, f"{label}: window {number} MON_IN_POWER {in_power[number]:#x}, "
                     f"{power:#x} from the input")
        board.expect(in_clips[number] == clips, f"{label}: window {number} MON_IN_CLIPS {in_clips[number]}, {clips}")
        if phase != "tone":
            board.expect(rq_power[number] == power, f"{label}: window {number} MON_RQ_POWER {rq_power[number]:#x}")
            board.expect(out_power[number] == 98 * size and out_clips[number] == 2 * size,
                         f"{label}: window {number} MON_OUT_POWER {out_power[number]} and MON_OUT_CLIPS "
                         f"{out_clips[number]}, {98 * size} and {2 * size} at saturation")
    # The zeros drift from the opposite side towards the tone, so the stages
    # raise the tone only over the first samples after their restart.
    early = records[tone_at:tone_at + 1024]
    raised = sum(record.v[0] ** 2 + record.v[1] ** 2 for record in early)
    entered = sum(record.i ** 2 + record.q ** 2 for record in early)
    env.log.info(f"{label}: over the first 1,024 samples of the tone the requantizer input has "
                 f"{10 * math.log10(raised / entered):.2f} dB more power than the input")
    board.expect(raised > entered, f"{label}: the stages did not raise the requantizer input above the input "
                 f"({raised:#x} against {entered:#x})")
    largest = max(max(abs(part) for part in record.v) for record in records)
    env.log.info(f"{label}: largest requantizer input part {largest}")
    board.fail_if_any()


# =============================================================================
# Notch power averages at their largest
# =============================================================================
async def notch_averages(env: ImEnv):
    label = "averages"
    count = st.size(SIZES, "averages")
    window = 10
    i, q = full_scale_tone(count, 2047.0, FULL_TONE_HZ, noise_sigma=2.0, seed=62)

    # Stages 0 to 2 raise the tone, and stage 3 at b = 8 sits on it, so that
    # its pole state reaches 2^8 times its input and Aa its largest value.
    settings = st.Settings(agc_auto=0, gain=st.gain_fields(2.83 / 3000.0), mon_window=window)
    amplifying_stages(settings)
    last = settings.stages[3]
    last.width, last.average, last.engage, last.release = 8, 4, 0xFFFF, 0xFFFF
    last.zero_real, last.zero_imag = st.zero_fields(FULL_TONE_HZ)
    transfers = st.program(settings, PROGRAM_START)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, 0xF << st.IRQ_CHANGE_SHIFT))
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)
    transfers += window_transfers(st.output_cycles(cycles), window, (st.REG_MON_INDEX, st.REG_STATUS) + MON_STAGES)
    case = st.Case(st.arrivals(cycles, i, q), spread(transfers))
    accesses = await st.run_case(env, case)
    board = env.board

    stages = env.model._stages
    x_reads = reads_of(accesses, reg_mon_avg_x(3))
    env.log.info(f"{label}: integer averages after the run, Ax {[stage.ax >> 16 for stage in stages]}, "
                 f"Ay {[stage.ay >> 16 for stage in stages]}, Aa {[stage.aa >> 16 for stage in stages]}, "
                 f"engaged {[stage.engaged for stage in stages]}")
    board.expect(len(x_reads) == count >> window, f"{label}: {len(x_reads)} windows read")
    board.expect(bool(x_reads) and x_reads[-1] > 2047 ** 2, f"{label}: MON_AVG_X[3] {x_reads[-1:]} not above "
                 f"the full-scale input power")
    board.expect(stages[3].aa >> 16 >= 1 << 38, f"{label}: Aa of stage 3 only {stages[3].aa >> 16}")
    board.fail_if_any()


# =============================================================================
# AGC at its highest gain
# =============================================================================
async def agc_ceiling(env: ImEnv):
    label = "ceiling"
    count = st.size(SIZES, "ceiling")
    scene = st.Scene(count=count, noise_sigma=1.0, seed=63)
    rendered = scene.render()

    # Only saturated parts count, against the largest target, so every window
    # steps up. GAIN_MAX equals the ceiling M = 0xFFFF, G = 0, which the step
    # rule itself holds, so no limit may be reported.
    settings = st.Settings(agc_window=6, agc_step=2, agc_level=7, target=0xFFFF, gain=(0x8000, 15),
                           gain_max=(0xFFFF, 0), mon_window=10)
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, st.IRQ_AGC_LIMIT))
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)
    transfers += window_transfers(st.output_cycles(cycles), 10, (st.REG_MON_GAIN, st.REG_STATUS, st.REG_IRQ_STATUS))
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), spread(transfers), scene, rendered)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    ceiling = (0xFFFF, 0)
    reached = first_index([record.gain == ceiling for record in records])
    env.log.info(f"{label}: gain {ceiling} from sample {reached}, MON_GAIN reads "
                 f"{[hex(value) for value in reads_of(accesses, st.REG_MON_GAIN)]}")
    board.expect(reached is not None, f"{label}: the gain never reached M = 0xFFFF, G = 0")
    if reached is not None:
        before = records[reached - 1].gain
        board.expect(before[1] == 0 and before[0] + (before[0] >> 2) >= 1 << 16,
                     f"{label}: the gain before the ceiling was {before}")
        board.expect(all(record.gain == ceiling for record in records[reached:]), f"{label}: the gain left the ceiling")
    board.expect(not any(record.agc_limit for record in records), f"{label}: a step reported a limit")
    board.expect(not env.model.irq_changes, f"{label}: irq_o changed")
    board.expect(reads_of(accesses, st.REG_MON_GAIN)[-1:] == [0xFFFF], f"{label}: MON_GAIN at the end")
    board.expect(not any(value & st.STATUS_AGC_LIMIT for value in reads_of(accesses, st.REG_STATUS)),
                 f"{label}: STATUS.AGC_LIMIT set")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def blanker_longest_settings(dut):
    """Blanking at f = 16 and a run limit of 2^16: at the heavy size a pulse
    reaches the run limit and the suspension lasts 4 x 2^16 samples, at the CI
    size a pulse past 2^12 stays below the limit and a suspension under f = 16
    holds until f changes."""
    await blanker_extremes(await start(dut))


@cocotb.test()
async def monitor_sums_full_scale(dut):
    """Full-scale input with the output saturated: the 48-bit and 64-bit power
    sums carry into their upper words and every sum matches the input."""
    await monitor_sums(await start(dut))


@cocotb.test()
async def notch_averages_largest(dut):
    """A full-scale tone raised by three stages and held by a fourth at b = 8,
    with every stage's averages and zeros read per window."""
    await notch_averages(await start(dut))


@cocotb.test()
async def agc_highest_gain(dut):
    """The AGC stepping up to M = 0xFFFF, G = 0 and holding it there by its own
    rule, with no limit reported."""
    await agc_ceiling(await start(dut))
