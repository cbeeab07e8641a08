# =============================================================================
# bba_trk_targets.py : runs and theory for the tracking loop targets
# =============================================================================

import math
import multiprocessing
import os
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field
from typing import Callable, List, Optional

import numpy as np
from scipy import stats

from . import bba_trk_model as tm
from . import bba_trk_stimulus as st

WORD = 1 << 32
FS = st.SAMPLE_RATE_HZ
CODE_LENGTH = 511
PERIODS = 4
CODE_WORD = 1 << 29
T_DUMP = PERIODS * CODE_LENGTH / st.CHIP_RATE_HZ
SAMPLES_PER_DUMP = PERIODS * CODE_LENGTH * 8
START_SAMPLE = 1000
CHUNK = 1 << 20
RATIO = st.GPS_L1_RATIO
L1_WAVELENGTH = 299792458.0 / 1575.42e6
STANDARD_GRAVITY = 9.80665


# =============================================================================
# Parallel runs
# =============================================================================
# =============================================================================
# Loop settings of the targets
# =============================================================================
CN0_DBHZ = 40.0
JITTER_PROFILE = tm.profile_coefficients(10, 0, 2, T_DUMP)
PULL_PROFILE = tm.profile_coefficients(0, 20, 1, T_DUMP)
LOCK_PROFILE = tm.profile_coefficients(15, 10, 1, T_DUMP)
AIDED_PROFILE = tm.profile_coefficients(5, 0, 1, T_DUMP)
MEASURE_PROFILE = tm.profile_coefficients(15, 10, 3, T_DUMP)
SETTLE_DUMPS = 200
PULL_LIMIT = 300
HOLD_DUMPS = 50
LOCK_SETTINGS = dict(filter_shift=4, phase_fraction=128, freq_level=5000, promote=90, demote=50, signal_level=30)

ACCELERATION_G = 4.0
AID_PERIOD = round(0.020 * FS)
STEP_SECONDS = 0.3
AIDED_DUMPS = 1000

# Record fields that a replay of the loop update must reproduce
REPLAYED = ["PLL", "FLL", "DLL", "FLL_VALID", "STAGE", "PHASE_LOCK", "FREQ_LOCK", "LOCK_DIFF", "LOCK_POWER",
            "LOCK_FREQ", "CARRIER_LOOP", "CODE_LOOP"]


def wrapped(difference: float, period: float) -> float:
    return abs((difference + period / 2) % period - period / 2)


def workers() -> int:
    return max(1, int(os.environ.get("BBA_TRK_JOBS", min(8, os.cpu_count() or 1))))


def parallel_map(function, arguments) -> list:
    """Map over independent runs in forked worker processes, in order."""
    arguments = list(arguments)
    count = min(workers(), len(arguments))
    if count <= 1:
        return [function(argument) for argument in arguments]
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=count, mp_context=context) as pool:
        return list(pool.map(function, arguments))


# =============================================================================
# Channel runs
# =============================================================================
@dataclass
class Event:
    """APB writes made at one sample count."""
    count: int
    writes: List[tuple]


@dataclass
class Run:
    """One channel on one signal, fed in chunks through the register model."""
    signal: st.Signal
    cfg: tm.ChanCfg
    run: tm.RunCfg
    profiles: list
    events: List[Event] = field(default_factory=list)
    if_word: int = st.carrier_word(st.IF_HZ)

    def __post_init__(self):
        self.model = tm.TrkModel(channel_count=1)
        self.count = 0
        self.dumps = []
        self.ideal = []
        self._open = 0.0
        self._write(tm.REG_SLOT_CFG, tm.SlotCfg(length=len(self.signal.code)).cfg_word())
        slot = tm.SlotCfg(length=len(self.signal.code), chips=self.signal.code)
        for index, value in enumerate(slot.code_words()):
            self._write(tm.REG_CODE + 4 * index, value)
        for number, profile in enumerate(self.profiles):
            for index, coeff in enumerate(profile):
                self._write(tm.REG_PROFILE_STAGE + 4 * index, coeff.word())
            self._write(tm.REG_PROFILE_COMMIT, number)
        self._write(tm.REG_IF_WORD, self.if_word & (WORD - 1))
        for offset, value in self.cfg.words() + self.run.words():
            self._write(tm.REG_CHANNEL + offset, value)
        self._write(tm.REG_CHANNEL + tm.CH_COMMAND, tm.COMMAND_START | tm.COMMAND_TIMED)
        self.events = sorted(self.events, key=lambda event: event.count)

    def _write(self, addr: int, data: int, count: Optional[int] = None):
        if self.model.apb_write(addr, data & (WORD - 1), count=count):
            raise RuntimeError(f"write of {data:#x} to {addr:#06x} refused")

    def feed(self, count: int, ideal: bool = False):
        """Give samples up to count, making the due writes on the way."""
        while self.count < count:
            end = min(count, self.count + CHUNK)
            if self.events and self.events[0].count < end:
                end = max(self.count, self.events[0].count)
            if end > self.count:
                size = end - self.count
                i, q = self.signal.samples(size, self.count)
                self.model.port_samples(self.count, i, q)
                new = [r for r in self.model.records(clear=True) if r["KIND"] == tm.KIND_DUMP]
                if ideal:
                    self._ideal_prompts(self.signal.complex_samples(size, self.count), self.count, new)
                self.dumps.extend(new)
                self.count = end
            while self.events and self.events[0].count <= self.count:
                event = self.events.pop(0)
                for addr, data in event.writes:
                    self._write(addr, data, count=event.count)
                self.dumps.extend(r for r in self.model.records(clear=True) if r["KIND"] == tm.KIND_DUMP)

    def run_dumps(self, dumps: int, until: Optional[Callable] = None, ideal: bool = False) -> list:
        """Feed until the channel has made the given number of dumps or until(dumps) holds."""
        while len(self.dumps) < dumps and not (until and until(self.dumps)):
            self.feed(self.count + min(CHUNK, (dumps - len(self.dumps)) * SAMPLES_PER_DUMP + 64), ideal)
        return self.dumps[:dumps]

    def _ideal_prompts(self, x: np.ndarray, first: int, dumps: list):
        """Double-precision prompt over the samples of each dump, with the true carrier and code."""
        numbers = first + np.arange(x.size)
        code_phase = self.signal.true_code_phase(numbers)
        chips = self.signal.code[np.floor(code_phase).astype(np.int64) % len(self.signal.code)]
        carrier = np.mod(self.signal.true_carrier_phase(numbers), 1.0)
        products = x * (1 - 2 * chips.astype(np.float64)) * np.exp(-2j * np.pi * carrier)
        products[numbers < self.cfg.start_time] = 0.0

        # cut at the dumps' last samples, carrying the open integration
        cuts = [r["DUMP_SAMPLE"] + 1 - first for r in dumps]
        pieces = np.split(products, cuts)
        for piece in pieces[:-1]:
            self.ideal.append(self._open + np.sum(piece))
            self._open = 0.0
        self._open += np.sum(pieces[-1])

    # -------------------------------------------------------------------------
    # Truth
    # -------------------------------------------------------------------------
    def _code_origin(self) -> float:
        """Signal code phase at which the NCO's first code period begins."""
        length = len(self.signal.code)
        start = self.signal.true_code_phase([self.cfg.start_time])[0] - self.cfg.chip - self.cfg.frac / WORD
        return length * round(start / length)

    def carrier_error(self, dumps=None) -> np.ndarray:
        """True carrier phase less the NCO's at each dump end, in cycles."""
        dumps = self.dumps if dumps is None else dumps
        numbers = np.array([r["DUMP_SAMPLE"] + 1 for r in dumps], dtype=np.float64)
        nco = np.array([r["CARRIER_CYCLES"] + r["CARRIER_PHASE"] / WORD for r in dumps])

        # The NCO starts at phase 0 and locks to the signal's own phase, so
        # only whole cycles of the signal's start phase are taken off.
        start = self.signal.true_carrier_phase([self.cfg.start_time])[0]
        return self.signal.true_carrier_phase(numbers) - np.round(start) - nco

    def code_error(self, dumps=None) -> np.ndarray:
        """True code phase less the NCO's at each dump end, in chips."""
        dumps = self.dumps if dumps is None else dumps
        numbers = np.array([r["DUMP_SAMPLE"] + 1 for r in dumps], dtype=np.float64)
        length = len(self.signal.code)
        nco = np.array([((r["EPOCH"] - self.cfg.epoch) & (WORD - 1)) * length + r["CODE_FRAC"] / WORD
                        for r in dumps])
        return self.signal.true_code_phase(numbers) - self._code_origin() - nco


def aid_writes(carrier: int, rate: int, code: int, time: int) -> List[tuple]:
    return [(tm.REG_AID_CARRIER, carrier), (tm.REG_AID_RATE, rate & 0xFFFFFF), (tm.REG_AID_CODE, code),
            (tm.REG_AID_TIME, time), (tm.REG_CHANNEL + tm.CH_COMMAND, tm.COMMAND_AID)]


def loop_writes(run: tm.RunCfg) -> List[tuple]:
    return [(tm.REG_CHANNEL + offset, value) for offset, value in run.words()]


# =============================================================================
# Signals
# =============================================================================
def target_signal(seed: int, cn0_dbhz: Optional[float] = 40.0, doppler_hz: float = 1500.0,
                length: int = CODE_LENGTH, aligned: bool = False, **options) -> st.Signal:
    rng = np.random.default_rng([0x7A46, seed])
    values = dict(code=st.random_code(length, seed), cn0_dbhz=cn0_dbhz, doppler_hz=doppler_hz,
                  carrier_phase=float(rng.uniform()), code_phase=float(rng.uniform(0, length)),
                  ratio=RATIO, seed=seed)
    if cn0_dbhz is None:
        values.update(amplitude=3.0, noise_sigma=0.0)
    values.update(options)
    signal = st.Signal(**values)

    # Start the NCO on the signal's own phase when asked, because the light
    # damping of the third-order loop makes a phase step ring for seconds.
    if aligned:
        signal.carrier_phase = 0.0
        signal.carrier_phase = -float(signal.true_carrier_phase([START_SAMPLE])[0] % 1.0)
    return signal


def handover(signal: st.Signal, code_error_chips: float = 0.0, doppler_error_hz: float = 0.0,
             **fields) -> tm.ChanCfg:
    return st.chan_cfg(signal, START_SAMPLE, code_error_chips, doppler_error_hz, code_word=CODE_WORD,
                       ratio=st.ratio_word(signal.ratio), **fields)


# =============================================================================
# Theory
# =============================================================================
def pll_jitter_cycles(bandwidth_hz: float, cn0_dbhz: float, t: float) -> float:
    """Thermal-noise jitter of a Costas PLL."""
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    return math.sqrt(bandwidth_hz / cn0 * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * math.pi)


def dll_jitter_chips(bandwidth_hz: float, cn0_dbhz: float, t: float, spacing_chips: float) -> float:
    """Thermal-noise jitter of a noncoherent early-minus-late power DLL with a wide
    front end (Betz and Kolodziejski), spacing d chips from early to late."""
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    d = spacing_chips
    return math.sqrt(bandwidth_hz * d / (2.0 * cn0) * (1.0 + 2.0 / (t * cn0 * (2.0 - d))))


# =============================================================================
# Quantization loss
# =============================================================================
def _bin_probabilities(mean: float, sigma: float) -> np.ndarray:
    """Probabilities of the 16 input codes -8 to 7 for a Gaussian component."""
    edges = np.concatenate(([-np.inf], np.arange(-7.5, 7.0, 1.0), [np.inf]))
    return np.diff(stats.norm.cdf(edges, loc=mean, scale=sigma))


def quantization_loss_db(sigma: float = 2.0, step: float = 1e-4) -> dict:
    """Post-correlation SNR loss of the 4-bit input and the 6-bit mix, small signal.

    Every pair of input codes is pushed through the mixer at each of the 256
    table phases and both rounding parities. The signal gain is the slope of
    the mean output, projected on the carrier, against a weak input carrier.
    """
    levels = np.arange(-8, 8)
    xi, xq = np.meshgrid(levels, levels, indexing="ij")
    gains, variances = [], []
    for index in range(256):
        phase = np.full(xi.shape, index << 24, dtype=np.int64)
        theta = 2.0 * np.pi * (index + 0.5) / 256.0
        for parity in (0, 1):
            yi, yq = tm.mix(xi, xq, phase, np.full(xi.shape, parity))
            y = (yi + 1j * yq).astype(complex)
            means = []
            for amplitude in (-step, step):
                weights = np.outer(_bin_probabilities(amplitude * math.cos(theta), sigma),
                                   _bin_probabilities(amplitude * math.sin(theta), sigma))
                means.append(np.sum(weights * y))
            gains.append(((means[1] - means[0]) / (2.0 * step)).real)
            weights = np.outer(_bin_probabilities(0.0, sigma), _bin_probabilities(0.0, sigma))
            mean = np.sum(weights * y)
            variances.append(np.sum(weights * np.abs(y - mean) ** 2))

    # the table phase is the bin centre, so the carrier sits within half a bin of it
    phase_gain = np.sinc(1.0 / 256.0)
    gain = float(np.mean(gains)) * phase_gain
    variance = float(np.mean(variances))
    ratio = gain ** 2 * 2.0 * sigma ** 2 / variance

    # the input quantizer alone, and the mix rounding alone
    density = stats.norm.pdf(np.arange(-7.5, 7.0, 1.0), scale=sigma)
    quantizer_gain = float(np.sum(density))
    probabilities = _bin_probabilities(0.0, sigma)
    quantizer_var = float(np.sum(probabilities * levels ** 2) - np.sum(probabilities * levels) ** 2)
    return {
        "total_db": -10.0 * math.log10(ratio),
        "input_db": -10.0 * math.log10(quantizer_gain ** 2 * sigma ** 2 / quantizer_var),
        "mix_db": -10.0 * math.log10(ratio) + 10.0 * math.log10(quantizer_gain ** 2 * sigma ** 2 / quantizer_var),
        "gain": gain,
        "variance": variance,
        "quantizer_gain": quantizer_gain,
        "quantizer_variance": quantizer_var,
    }


def snr(prompts) -> float:
    """Post-correlation SNR of complex prompts: squared mean over the variance."""
    prompts = np.asarray(prompts, dtype=complex)
    mean = np.mean(prompts)
    return float(abs(mean) ** 2 / np.mean(np.abs(prompts - mean) ** 2))


# =============================================================================
# Aiding
# =============================================================================
def true_rate(signal: st.Signal, number: int) -> float:
    return signal.doppler_rate_hz_s + sum(step.rate for step in signal.steps if step.sample <= number)


def aiding_commits(signal: st.Signal, first: int, last: int, period: int, lead: int = 16,
                   code_offset=lambda k: 0) -> List[tuple]:
    """(write count, time, carrier word, rate word, code offset) of commits carrying the truth."""
    commits = []
    for k, time in enumerate(range(first, last, period)):
        carrier = st.carrier_word(signal.if_hz + signal.true_doppler([time])[0])
        rate = st.rate_word(true_rate(signal, time))
        commits.append((time - lead, time, carrier, rate, code_offset(k)))
    return commits


def commit_events(commits) -> List[Event]:
    return [Event(count, aid_writes(carrier, rate, code, time)) for count, time, carrier, rate, code in commits]


# =============================================================================
# Open-loop NCO prediction
# =============================================================================
def _wrap56(values):
    return ((values + (1 << 55)) & ((1 << 56) - 1)) - (1 << 55)


def _signed32(values):
    return ((values + (1 << 31)) & (WORD - 1)) - (1 << 31)


def predict_open_loop(cfg: tm.ChanCfg, if_word: int, commits, last: int):
    """Carrier phase sum and code phase in 2^-32 units after each sample from the start to last.

    Integer steps of a channel whose loop words are zero, with every commit
    applied on its own sample: ({Y, P} as a Python-sized sum, code phase in
    chips times 2^32) as int64 arrays indexed by sample number less the start.
    """
    count = last - cfg.start_time + 1
    changes = sorted((time - cfg.start_time, carrier, rate, code) for _, time, carrier, rate, code in commits)
    changes = [change for change in changes if 0 <= change[0] < count]
    bounds = [0] + [change[0] for change in changes] + [count]
    settings = [(cfg.carrier, cfg.rate, 0)] + [change[1:] for change in changes]

    words, codes = [], []
    for (begin, end), (carrier, rate, offset) in zip(zip(bounds, bounds[1:]), settings):
        j = np.arange(end - begin, dtype=np.int64)
        word = _signed32(_wrap56((carrier << 24) + j * rate) >> 24)
        aiding = (cfg.ratio * _signed32(word - if_word) + (1 << 23)) >> 24
        codes.append(np.clip(cfg.code_word + offset + aiding, 0, 1 << 30))
        words.append(word)
    phase = np.cumsum(np.concatenate(words))
    code = (cfg.chip << 32) + cfg.frac + np.cumsum(np.concatenate(codes))
    return phase, code
