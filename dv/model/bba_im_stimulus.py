# =============================================================================
# bba_im_stimulus.py : front end signals, arrivals and measurements
# =============================================================================

import math
import os
from dataclasses import dataclass, field
from typing import Dict, Iterable, List, Optional, Sequence, Tuple

import numpy as np

try:
    from . import bba_im_model as im
except ImportError:
    import bba_im_model as im

SAMPLE_RATE_HZ = 16.368e6
CHIP_RATE_HZ = 2.046e6
SWEEP_CYCLES = im.SWEEP_CYCLES
FIFO_DEPTH = im.FIFO_DEPTH
LATENCY_CYCLES = im.LATENCY_CYCLES
LOCKOUT_CYCLES = im.LOCKOUT_CYCLES
INPUT_MIN = im.INPUT_MIN
INPUT_MAX = im.INPUT_MAX
SAMPLES_PER_MS = 16368

# DME pulse pair of the X channel
DME_WIDTH_S = 3.5e-6
DME_SPACING_S = 12e-6


# =============================================================================
# Codes
# =============================================================================
def random_code(length: int, seed: int) -> np.ndarray:
    """Random code of 127 to 1,023 chips as +1 and -1."""
    if not 127 <= length <= 1023:
        raise ValueError("test codes have 127 to 1,023 chips")
    rng = np.random.default_rng([0x1C0DE, length, seed])
    return (1 - 2 * rng.integers(0, 2, size=length)).astype(np.int8)


def level_amplitude(level_db: float, noise_sigma: float) -> float:
    """Amplitude of a complex tone whose power is level_db above the noise power 2 sigma^2."""
    return math.sqrt(2.0 * noise_sigma ** 2 * 10.0 ** (level_db / 10.0))


# =============================================================================
# Components
# =============================================================================
@dataclass
class Bpsk:
    """BPSK signal of a repeating code at a stated C/N0 and carrier offset."""
    code: np.ndarray
    cn0_dbhz: float = 45.0
    offset_hz: float = 0.0
    code_phase: float = 0.0
    phase: float = 0.0
    chip_rate_hz: float = CHIP_RATE_HZ

    def amplitude(self, noise_sigma: float) -> float:
        # C/N0 = A^2 fs / (2 sigma^2) for complex noise of sigma per part
        return math.sqrt(2.0 * noise_sigma ** 2 * 10.0 ** (self.cn0_dbhz / 10.0) / SAMPLE_RATE_HZ)

    def chips(self, numbers: np.ndarray) -> np.ndarray:
        phase = self.code_phase + numbers * (self.chip_rate_hz / SAMPLE_RATE_HZ)
        return self.code[np.floor(phase).astype(np.int64) % len(self.code)].astype(np.float64)

    def carrier(self, numbers: np.ndarray) -> np.ndarray:
        cycles = self.phase + numbers * (self.offset_hz / SAMPLE_RATE_HZ)
        return np.exp(2j * np.pi * np.mod(cycles, 1.0))

    def replica(self, numbers: np.ndarray) -> np.ndarray:
        """Unit-amplitude code times carrier, what a correlator multiplies by."""
        return self.chips(numbers) * self.carrier(numbers)


@dataclass
class Tone:
    """CW tone level_db above the noise, at offset_hz from the carrier."""
    level_db: float
    offset_hz: float
    phase: float = 0.0

    def render(self, numbers: np.ndarray, noise_sigma: float) -> np.ndarray:
        cycles = self.phase + numbers * (self.offset_hz / SAMPLE_RATE_HZ)
        return level_amplitude(self.level_db, noise_sigma) * np.exp(2j * np.pi * np.mod(cycles, 1.0))


@dataclass
class PulsePairs:
    """DME-like Gaussian pulse pairs at random times with a stated mean rate."""
    rate_hz: float
    peak_db: float
    offset_hz: float = 1.0e6
    width_s: float = DME_WIDTH_S
    spacing_s: float = DME_SPACING_S
    first: int = 0
    seed: int = 0

    def starts(self, count: int) -> np.ndarray:
        """Sample numbers of the first pulse centre of every pair inside count samples."""
        rng = np.random.default_rng([0xD3E, self.seed])
        mean_gap = SAMPLE_RATE_HZ / self.rate_hz
        spacing = self.spacing_s * SAMPLE_RATE_HZ
        guard = 2.0 * self.width_s * SAMPLE_RATE_HZ

        # exponential gaps, never shorter than one pair
        centres, time = [], float(self.first) + guard
        while True:
            time += max(rng.exponential(mean_gap), spacing + 2.0 * guard)
            if time >= count:
                break
            centres.append(time)
        return np.asarray(centres)

    def render(self, count: int, noise_sigma: float) -> np.ndarray:
        numbers = np.arange(count, dtype=np.float64)
        out = np.zeros(count, dtype=np.complex128)
        amplitude = level_amplitude(self.peak_db, noise_sigma)
        width = self.width_s * SAMPLE_RATE_HZ
        spacing = self.spacing_s * SAMPLE_RATE_HZ

        # amplitude envelope of half-amplitude width width_s
        sigma = width / (2.0 * math.sqrt(2.0 * math.log(2.0)))
        span = int(math.ceil(5.0 * sigma))
        rng = np.random.default_rng([0xD3F, self.seed])
        for centre in self.starts(count):
            phase = rng.random()
            for middle in (centre, centre + spacing):
                low = max(int(middle) - span, 0)
                high = min(int(middle) + span + 1, count)
                if low >= high:
                    continue
                part = numbers[low:high]
                envelope = np.exp(-0.5 * ((part - middle) / sigma) ** 2)
                cycles = phase + part * (self.offset_hz / SAMPLE_RATE_HZ)
                out[low:high] += amplitude * envelope * np.exp(2j * np.pi * np.mod(cycles, 1.0))
        return out


@dataclass
class RectPulse:
    """Rectangular pulse of length samples from start, peak_db above the noise."""
    start: int
    length: int
    peak_db: float
    offset_hz: float = 0.0
    phase: float = 0.0

    def render(self, count: int, noise_sigma: float) -> np.ndarray:
        out = np.zeros(count, dtype=np.complex128)
        low, high = max(self.start, 0), min(self.start + self.length, count)
        if low < high:
            numbers = np.arange(low, high, dtype=np.float64)
            cycles = self.phase + numbers * (self.offset_hz / SAMPLE_RATE_HZ)
            out[low:high] = level_amplitude(self.peak_db, noise_sigma) * np.exp(2j * np.pi * np.mod(cycles, 1.0))
        return out


@dataclass
class LevelStep:
    """Change of level_db from sample on, of the noise alone or of the whole input."""
    sample: int
    level_db: float


# =============================================================================
# Scenes
# =============================================================================
@dataclass
class Rendered:
    """Quantized input parts and the clean components before quantization."""
    i: np.ndarray
    q: np.ndarray
    components: Dict[str, np.ndarray]
    clips: int

    @property
    def total(self) -> np.ndarray:
        return sum(self.components.values())

    def __len__(self):
        return len(self.i)


@dataclass
class Scene:
    """Input of count samples: noise of noise_sigma per part, a BPSK signal,
    tones, pulses, noise steps and steps of the whole input."""
    count: int
    noise_sigma: float = 8.0
    signal: Optional[Bpsk] = None
    tones: List[Tone] = field(default_factory=list)
    pulses: list = field(default_factory=list)
    noise_steps: List[LevelStep] = field(default_factory=list)
    power_steps: List[LevelStep] = field(default_factory=list)
    seed: int = 1

    def noise(self) -> np.ndarray:
        rng = np.random.default_rng([0x4015E, self.seed])
        return self.noise_sigma * (rng.standard_normal(self.count) + 1j * rng.standard_normal(self.count))

    @staticmethod
    def step_gain(count: int, steps: Sequence[LevelStep]) -> np.ndarray:
        gain = np.ones(count)
        for step in sorted(steps, key=lambda item: item.sample):
            gain[max(step.sample, 0):] *= 10.0 ** (step.level_db / 20.0)
        return gain

    def components(self, without: Iterable[str] = ()) -> Dict[str, np.ndarray]:
        """Clean components by name; those named in without are left out."""
        without = set(without)
        numbers = np.arange(self.count, dtype=np.float64)
        parts = {}
        if "noise" not in without and self.noise_sigma > 0:
            parts["noise"] = self.noise() * self.step_gain(self.count, self.noise_steps)
        if "signal" not in without and self.signal is not None:
            parts["signal"] = self.signal.amplitude(self.noise_sigma) * self.signal.replica(numbers)
        if "tones" not in without and self.tones:
            parts["tones"] = sum(tone.render(numbers, self.noise_sigma) for tone in self.tones)
        if "pulses" not in without and self.pulses:
            parts["pulses"] = sum(pulse.render(self.count, self.noise_sigma) for pulse in self.pulses)
        if self.power_steps:
            gain = self.step_gain(self.count, self.power_steps)
            parts = {name: value * gain for name, value in parts.items()}
        return parts

    def render(self, without: Iterable[str] = ()) -> Rendered:
        parts = self.components(without)
        total = sum(parts.values()) if parts else np.zeros(self.count, dtype=np.complex128)
        i, q = quantize(total)
        clips = int(np.count_nonzero((i == INPUT_MIN) | (i == INPUT_MAX))
                    + np.count_nonzero((q == INPUT_MIN) | (q == INPUT_MAX)))
        return Rendered(i, q, parts, clips)


def quantize(values: np.ndarray) -> Tuple[np.ndarray, np.ndarray]:
    """12-bit parts, rounded half up and clipped to full scale."""
    i = np.clip(np.floor(np.real(values) + 0.5), INPUT_MIN, INPUT_MAX).astype(np.int64)
    q = np.clip(np.floor(np.imag(values) + 0.5), INPUT_MIN, INPUT_MAX).astype(np.int64)
    return i, q


# =============================================================================
# Arrival patterns
# =============================================================================
def regular_cycles(count: int, start: int = 0, period: int = SWEEP_CYCLES) -> np.ndarray:
    return start + period * np.arange(count, dtype=np.int64)


def bunched_cycles(count: int, burst: int, start: int = 0, period: int = SWEEP_CYCLES) -> np.ndarray:
    """Bursts of burst samples in consecutive cycles, one burst every burst periods."""
    index = np.arange(count, dtype=np.int64)
    return start + (index // burst) * (burst * period) + index % burst


def stopped_cycles(count: int, stop_after: int, gap: int, start: int = 0,
                   period: int = SWEEP_CYCLES) -> np.ndarray:
    """Regular arrivals that stop after stop_after samples and restart gap cycles later."""
    cycles = regular_cycles(count, start, period)
    cycles[stop_after:] += gap
    return cycles


def jittered_cycles(count: int, seed: int, start: int = 0, spread: int = 23,
                    period: int = SWEEP_CYCLES) -> np.ndarray:
    """One sample somewhere in every period-cycle slot, so the long-term rate is nominal."""
    rng = np.random.default_rng([0x1177E, seed])
    return start + period * np.arange(count, dtype=np.int64) + rng.integers(0, spread + 1, size=count)


def arrivals(cycles: Sequence[int], i: Sequence[int], q: Sequence[int]) -> List[Tuple[int, int, int]]:
    """(cycle, i, q) per sample for the harness, in cycle order."""
    cycles = np.asarray(cycles, dtype=np.int64)
    if len(cycles) > 1 and np.any(np.diff(cycles) <= 0):
        raise ValueError("arrival cycles must rise")
    return [(int(cycle), int(part_i), int(part_q)) for cycle, part_i, part_q in zip(cycles, i, q)]


def sample_index(arrival_list: Sequence[Tuple[int, int, int]]) -> Dict[int, int]:
    """Position in the input of the sample that arrived in each cycle."""
    return {arrival[0]: number for number, arrival in enumerate(arrival_list)}


# =============================================================================
# Register words, as the model maps them
# =============================================================================
REG_ID = im.ID
REG_STATUS = im.STATUS
REG_IRQ_STATUS = im.IRQ_STATUS
REG_IRQ_ENABLE = im.IRQ_ENABLE
REG_COMMIT = im.COMMIT
REG_SAMPLE_COUNT = im.SAMPLE_COUNT
REG_MISSED_COUNT = im.MISSED_COUNT
REG_BLANK_CTRL = im.BLANK_CTRL
REG_BLANK_THRESHOLD = im.BLANK_THRESHOLD
REG_BLANK_ABSOLUTE = im.BLANK_ABSOLUTE
REG_BLANK_POST = im.BLANK_POST
REG_AGC_CTRL = im.AGC_CTRL
REG_AGC_TARGET = im.AGC_TARGET
REG_GAIN = im.GAIN
REG_GAIN_MIN = im.GAIN_MIN
REG_GAIN_MAX = im.GAIN_MAX
REG_MON_CTRL = im.MON_CTRL
REG_RESTART = im.RESTART
REG_MON_INDEX = im.MON_INDEX
REG_MON_BLANKED = im.MON_BLANKED
REG_MON_PULSES = im.MON_PULSES
REG_MON_SUSPENSIONS = im.MON_SUSPENSIONS
REG_MON_FLOOR = im.MON_FLOOR
REG_MON_GAIN = im.MON_GAIN

reg_notch_ctrl = im.notch_ctrl
reg_notch_ratio = im.notch_ratio
reg_notch_zero = im.notch_zero
reg_mon_zero_i = im.mon_zero_i
reg_mon_zero_q = im.mon_zero_q
reg_mon_stage = im.mon_stage

IRQ_WINDOW = im.IRQ_WINDOW
IRQ_MISSED = im.IRQ_MISSED
IRQ_LOST = im.IRQ_LOST
IRQ_SUSPENSION = im.IRQ_SUSPENSION
IRQ_CHANGE_SHIFT = im.IRQ_CHANGE_SHIFT
IRQ_AGC_LIMIT = im.IRQ_AGC_LIMIT
IRQ_ALL = im.IRQ_ALL

STATUS_BANK = im.STATUS_BANK
STATUS_LOCKOUT = im.STATUS_LOCKOUT
STATUS_SUSPENDED = im.STATUS_SUSPENDED
STATUS_AGC_LIMIT = im.STATUS_AGC_LIMIT
STATUS_ENGAGED_SHIFT = im.STATUS_ENGAGED_SHIFT

MODE_OFF, MODE_ON, MODE_AUTO = im.MODE_OFF, im.MODE_ON, im.MODE_AUTO


def gain_fields(value: float) -> Tuple[int, int]:
    """(MANTISSA, SHIFT) nearest to value, mantissa bit 15 set, clamped to the representable range."""
    if value <= 0:
        raise ValueError("gain must be positive")
    exponent = math.floor(math.log2(value))
    shift = 15 - exponent
    mantissa = int(round(value * 2.0 ** shift))
    if mantissa >= 1 << 16:
        mantissa, shift = mantissa >> 1, shift - 1
    if shift < 0:
        return 0xFFFF, 0
    if shift > 31:
        return 0x8000, 31
    return mantissa, shift


def gain_value(mantissa: int, shift: int) -> float:
    return mantissa * 2.0 ** -shift


def zero_fields(offset_hz: float) -> Tuple[int, int]:
    """NOTCH_ZERO parts of a unit zero at offset_hz, kept inside the unit circle."""
    angle = 2.0 * math.pi * offset_hz / SAMPLE_RATE_HZ
    radius = float(1 << 14)
    while True:
        real = int(round(math.cos(angle) * radius))
        imag = int(round(math.sin(angle) * radius))
        if real * real + imag * imag <= 1 << 28:
            return real, imag
        radius -= 0.5


def zero_offset_hz(real: int, imag: int) -> float:
    """Frequency of a notch zero given by its parts."""
    return math.atan2(imag, real) * SAMPLE_RATE_HZ / (2.0 * math.pi)


@dataclass
class StageSettings:
    mode: int = MODE_OFF
    width: int = 6
    step: int = 6
    average: int = 8
    engage: int = 0x0180
    release: int = 0x0140
    zero_real: int = 0
    zero_imag: int = 0


@dataclass
class Settings:
    """Staging register fields, reset values by default."""
    blank_enable: int = 0
    absolute: int = 0
    floor_shift: int = 10
    run_limit: int = 12
    pre: int = 2
    factor: int = 0x0800
    level: int = 0
    post: int = 32
    agc_auto: int = 1
    agc_window: int = 10
    agc_step: int = 5
    agc_level: int = 4
    target: int = 0x3753
    gain: Tuple[int, int] = (0x8000, 15)
    gain_min: Tuple[int, int] = (0x8000, 31)
    gain_max: Tuple[int, int] = (0x8000, 9)
    mon_window: int = 16
    stages: List[StageSettings] = field(default_factory=lambda: [StageSettings() for _ in range(4)])

    def words(self) -> List[Tuple[int, int]]:
        """(address, data) of every staging register but RESTART."""
        words = [
            (REG_BLANK_CTRL, (self.blank_enable & 1) | (self.absolute & 1) << 1 | (self.floor_shift & 0x1F) << 8
             | (self.run_limit & 0x1F) << 16 | (self.pre & 0xF) << 24),
            (REG_BLANK_THRESHOLD, self.factor & 0xFFFF),
            (REG_BLANK_ABSOLUTE, self.level & 0xFFFFFF),
            (REG_BLANK_POST, self.post & 0x3FF),
            (REG_AGC_CTRL, (self.agc_auto & 1) | (self.agc_window & 0x1F) << 8 | (self.agc_step & 0xF) << 16
             | (self.agc_level & 0x7) << 24),
            (REG_AGC_TARGET, self.target & 0xFFFF),
            (REG_GAIN, self.gain[0] | self.gain[1] << 16),
            (REG_GAIN_MIN, self.gain_min[0] | self.gain_min[1] << 16),
            (REG_GAIN_MAX, self.gain_max[0] | self.gain_max[1] << 16),
            (REG_MON_CTRL, self.mon_window & 0x1F),
        ]
        for index, stage in enumerate(self.stages):
            words.append((reg_notch_ctrl(index), (stage.mode & 3) | (stage.width & 0xF) << 4
                          | (stage.step & 0xF) << 8 | (stage.average & 0x1F) << 16))
            words.append((reg_notch_ratio(index), (stage.engage & 0xFFFF) | (stage.release & 0xFFFF) << 16))
            words.append((reg_notch_zero(index), (stage.zero_real & 0xFFFF) | (stage.zero_imag & 0xFFFF) << 16))
        return words


RESTART_AGC = 1 << 4


def restart_word(stages: Iterable[int] = (), agc: bool = False) -> int:
    return sum(1 << stage for stage in stages) | (int(agc) << 4)


# =============================================================================
# Transfers and playback
# =============================================================================
@dataclass
class Transfer:
    """One APB transfer whose access cycle is cycle."""
    cycle: int
    write: bool
    addr: int
    data: int = 0
    strobe: int = 0xF
    expect_error: Optional[bool] = None

    def as_tuple(self):
        return (self.cycle, self.write, self.addr, self.data, self.strobe)


def program(settings: Settings, start: int, restart: int = 0, spacing: int = 2,
            commit: bool = True) -> List[Transfer]:
    """Writes of every staging register from cycle start, spacing cycles apart, then COMMIT."""
    transfers, cycle = [], start
    for addr, data in settings.words():
        transfers.append(Transfer(cycle, True, addr, data))
        cycle += spacing
    if restart:
        transfers.append(Transfer(cycle, True, REG_RESTART, restart))
        cycle += spacing
    if commit:
        transfers.append(Transfer(cycle, True, REG_COMMIT, 1))
    return transfers


def update(words: Sequence[Tuple[int, int]], start: int, spacing: int = 2, restart: int = 0) -> List[Transfer]:
    """Writes of some staging registers from cycle start, then COMMIT."""
    transfers = [Transfer(start + spacing * index, True, addr, data) for index, (addr, data) in enumerate(words)]
    cycle = start + spacing * len(transfers)
    if restart:
        transfers.append(Transfer(cycle, True, REG_RESTART, restart))
        cycle += spacing
    transfers.append(Transfer(cycle, True, REG_COMMIT, 1))
    return transfers


def word_of(settings: Settings, addr: int) -> Tuple[int, int]:
    return addr, dict(settings.words())[addr]


def play(model, arrival_list, transfers: Sequence[Transfer] = (), end: Optional[int] = None):
    """Feeds a model in cycle order, samples before transfers in one cycle.
    Returns (transfer, rdata, error) per transfer."""
    events = [(arrival[0], 0, position) for position, arrival in enumerate(arrival_list)]
    events += [(transfer.cycle, 1, position) for position, transfer in enumerate(transfers)]
    events.sort()
    answers: List[Optional[tuple]] = [None] * len(transfers)
    for cycle, kind, position in events:
        if kind == 0:
            _, part_i, part_q = arrival_list[position]
            model.sample(cycle, part_i, part_q)
        else:
            transfer = transfers[position]
            answers[position] = (transfer,) + tuple(model.apb(cycle, transfer.write, transfer.addr,
                                                              transfer.data, transfer.strobe))
    if end is None:
        last = max([event[0] for event in events], default=0)
        end = last + LATENCY_CYCLES + FIFO_DEPTH * SWEEP_CYCLES + SWEEP_CYCLES
    model.advance(end)
    return answers


def heavy() -> bool:
    """Statistical runs at full length, outside CI."""
    return os.environ.get("BBA_IM_HEAVY", "0") not in ("", "0")


def size(sizes: Dict[str, Tuple[int, int]], name: str) -> int:
    return sizes[name][1 if heavy() else 0]


@dataclass
class Case:
    """Arrivals and transfers in cycles from R0, with the scene they came from."""
    arrivals: List[Tuple[int, int, int]]
    transfers: List[Transfer] = field(default_factory=list)
    scene: Optional[Scene] = None
    rendered: Optional[Rendered] = None

    def first_free_cycle(self, spacing: int = 2) -> int:
        """The first access cycle after every queued transfer."""
        return max([transfer.cycle for transfer in self.transfers] + [-spacing]) + spacing


def dry_run(case: Case, model_class, end: Optional[int] = None):
    """The case on a model alone; returns the model and the answers of the transfers."""
    model = model_class()
    answers = play(model, case.arrivals, case.transfers, end)
    return model, answers


async def run_case(env, case: Case):
    """Queue a case on the harness from its R0, run it out and compare with the model.
    Returns the harness accesses in the order of the case's transfers."""
    r0 = env.r0
    accesses = []
    for transfer in sorted(case.transfers, key=lambda item: item.cycle):
        if transfer.write:
            access = env.write(transfer.addr, transfer.data, transfer.strobe, cycle=r0 + transfer.cycle,
                               expect_error=transfer.expect_error)
        else:
            access = env.read(transfer.addr, cycle=r0 + transfer.cycle, expect_error=transfer.expect_error)
        accesses.append(access)
    env.play([(r0 + cycle, part_i, part_q) for cycle, part_i, part_q in case.arrivals])

    # the harness gives queued transfers a bounded time to complete, so wait for the last one first
    if case.transfers:
        await env.wait_until(r0 + max(transfer.cycle for transfer in case.transfers) + 4)
    await env.drain()
    env.finish()
    return accesses


def expected_sweeps(cycles: Sequence[int]) -> List[Optional[int]]:
    """Sweep cycle of every arrival by the FIFO rule, None for a lost one.
    A sweep starting in S takes the oldest sample that arrived before S, and a
    sample meeting FIFO_DEPTH waiting samples is lost."""
    result: List[Optional[int]] = []
    waiting: List[int] = []
    next_sweep = 0
    for position, cycle in enumerate(cycles):
        while next_sweep <= cycle:
            if waiting:
                result[waiting.pop(0)] = next_sweep
            next_sweep += SWEEP_CYCLES
        if len(waiting) >= FIFO_DEPTH:
            result.append(None)
        else:
            result.append(-1)
            waiting.append(position)
    while waiting:
        result[waiting.pop(0)] = next_sweep
        next_sweep += SWEEP_CYCLES
    return result


def output_cycles(cycles: Sequence[int]) -> List[Optional[int]]:
    """Output cycle of every arrival by the FIFO rule, None for a lost one."""
    return [None if sweep is None else sweep + LATENCY_CYCLES for sweep in expected_sweeps(cycles)]


def accepted_commits(cycles: Sequence[int]) -> List[bool]:
    """Which COMMIT writes with GO set, at these access cycles, the lockout lets through."""
    result, last = [], None
    for cycle in cycles:
        result.append(last is None or cycle - last >= LOCKOUT_CYCLES)
        if result[-1]:
            last = cycle
    return result


def bank_errors(records, commit_cycles: Sequence[int]) -> List[int]:
    """Records whose bank is not the one current at their arrival, given the
    access cycles of every accepted commit; a sample arriving in a commit's
    cycle keeps the old bank."""
    bank, position, wrong = 0, 0, []
    for number, record in enumerate(records):
        while position < len(commit_cycles) and commit_cycles[position] < record.arrival:
            bank ^= 1
            position += 1
        if record.bank != bank:
            wrong.append(number)
    return wrong


# =============================================================================
# Measurements
# =============================================================================
def tone_amplitude(values: np.ndarray, numbers: np.ndarray, offset_hz: float) -> complex:
    """Least-squares complex amplitude of a tone at offset_hz in values taken at sample numbers."""
    reference = np.exp(2j * np.pi * np.mod(np.asarray(numbers, dtype=np.float64)
                                           * (offset_hz / SAMPLE_RATE_HZ), 1.0))
    return complex(np.vdot(reference, np.asarray(values, dtype=np.complex128)) / len(reference))


def tone_residual_db(values: np.ndarray, numbers: np.ndarray, tone: Tone, noise_sigma: float,
                     scale: float = 1.0) -> float:
    """Tone power left in values, relative to the tone's input power, in dB.
    scale converts values to input units."""
    amplitude = abs(tone_amplitude(values, numbers, tone.offset_hz)) * scale
    reference = level_amplitude(tone.level_db, noise_sigma)
    return 20.0 * math.log10(max(amplitude, 1e-12) / reference)


def correlations(values: np.ndarray, numbers: np.ndarray, signal: Bpsk, block: int = SAMPLES_PER_MS,
                 noise_shifts: int = 32) -> Tuple[np.ndarray, np.ndarray]:
    """Per block of block samples: the correlation with the true code and carrier,
    and with noise_shifts shifted copies of the code, which see only noise."""
    values = np.asarray(values, dtype=np.complex128)
    numbers = np.asarray(numbers, dtype=np.float64)
    blocks = len(values) // block
    used = blocks * block
    wiped = (values[:used] * np.conj(signal.carrier(numbers[:used]))).reshape(blocks, block)
    code = signal.code.astype(np.float64)
    length = len(code)
    chip = np.floor(signal.code_phase + numbers[:used] * (signal.chip_rate_hz / SAMPLE_RATE_HZ)).astype(np.int64)
    offsets = [0] + [7 + shift * max(length // (noise_shifts + 1), 3) for shift in range(noise_shifts)]
    sums = np.empty((blocks, len(offsets)), dtype=np.complex128)
    for column, offset in enumerate(offsets):
        replica = code[(chip + offset) % length].reshape(blocks, block)
        sums[:, column] = (np.einsum("ij,ij->i", wiped.real, replica)
                           + 1j * np.einsum("ij,ij->i", wiped.imag, replica))
    return sums[:, 0], sums[:, 1:]


def post_correlation_snr(values: np.ndarray, numbers: np.ndarray, signal: Bpsk,
                         block: int = SAMPLES_PER_MS, noise_shifts: int = 32) -> float:
    """Coherent SNR of block-sample integrations: signal power over noise power per block."""
    true, noise = correlations(values, numbers, signal, block, noise_shifts)
    noise_power = float(np.mean(np.abs(noise) ** 2))
    signal_power = float(np.mean(np.abs(true) ** 2)) - noise_power
    return max(signal_power, 1e-30) / noise_power


def snr_loss_db(values: np.ndarray, reference: np.ndarray, numbers: np.ndarray, signal: Bpsk,
                block: int = SAMPLES_PER_MS) -> float:
    """SNR loss of values against reference in dB, both taken at the same sample numbers."""
    return 10.0 * math.log10(post_correlation_snr(reference, numbers, signal, block)
                             / post_correlation_snr(values, numbers, signal, block))


def theory_snr(signal: Bpsk, block: int = SAMPLES_PER_MS) -> float:
    """C/N0 times the integration time."""
    return 10.0 ** (signal.cn0_dbhz / 10.0) * block / SAMPLE_RATE_HZ


def blanked_energy_fraction(pulse: np.ndarray, blanked: np.ndarray) -> float:
    """Fraction of a pulse component's energy on blanked samples."""
    energy = np.abs(np.asarray(pulse)) ** 2
    total = float(energy.sum())
    return float(energy[np.asarray(blanked, dtype=bool)].sum()) / total if total > 0 else 1.0

