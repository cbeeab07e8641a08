# =============================================================================
# bba_trk_target_scenes.py : shared-noise scenes for the loop target repeats
# =============================================================================

import math
import os
from dataclasses import dataclass
from typing import List, Optional

import numpy as np

from model import bba_trk_float_model as fl
from model import bba_trk_model as tm
from model import bba_trk_stimulus as st
from model import bba_trk_targets as tt

from bba_trk_bench import TrkBench
from bba_trk_scoreboard import KIND_DUMP, parse_record, without_drops

WORD = 1 << 32
T = tt.T_DUMP
CODE_LENGTH = tt.CODE_LENGTH
SAMPLES_PER_DUMP = tt.SAMPLES_PER_DUMP
CN0_DBHZ = tt.CN0_DBHZ
NOISE_SIGMA = 2.0

# First sample of every channel. The set-up is written before any sample is
# played, so a start this early still has its lead of 8.
START = 64
NOISE_BLOCK = 1 << 16

HEAVY = os.environ.get("BBA_TRK_HEAVY", "0") == "1"

# Loop settings of the model targets
JITTER_PROFILE = tt.JITTER_PROFILE
PULL_PROFILE = tt.PULL_PROFILE
LOCK_PROFILE = tt.LOCK_PROFILE
MEASURE_PROFILE = tt.MEASURE_PROFILE
LOCK_SETTINGS = tt.LOCK_SETTINGS
PULL_LIMIT = tt.PULL_LIMIT
HOLD_DUMPS = tt.HOLD_DUMPS


def size(sizes: dict, name: str) -> int:
    return sizes[name][1 if HEAVY else 0]


# =============================================================================
# Channels and scenes
# =============================================================================
@dataclass
class TargetChannel:
    """One signal of a scene and the channel that tracks it from its own slot."""
    signal: st.Signal
    cfg: tm.ChanCfg
    slot: tm.SlotCfg


def target_channel(index: int, seed: int, doppler_hz: float, cn0_dbhz: Optional[float] = CN0_DBHZ,
                   amplitude: float = 3.0, aligned: bool = False, code_fraction: Optional[float] = None,
                   code_error_chips: float = 0.0, doppler_error_hz: float = 0.0,
                   doppler_rate_hz_s: float = 0.0, pilot: int = 0) -> TargetChannel:
    """Signal and start fields of channel index, as the model targets build them.

    The signal carries no noise of its own, because a scene adds one noise to
    the sum. Its amplitude still follows cn0_dbhz against NOISE_SIGMA.
    """
    rng = np.random.default_rng([0x7A46, seed])
    code = st.random_code(CODE_LENGTH, seed)
    signal = st.Signal(code=code, cn0_dbhz=cn0_dbhz, amplitude=amplitude, noise_sigma=NOISE_SIGMA,
                       doppler_hz=doppler_hz, doppler_rate_hz_s=doppler_rate_hz_s,
                       carrier_phase=float(rng.uniform()), code_phase=float(rng.uniform(0, CODE_LENGTH)),
                       ratio=tt.RATIO, seed=seed)
    signal.noise_sigma = 0.0

    # Put the start sample just after a code period begins, so the first
    # integration is a whole one.
    if code_fraction is not None:
        signal.code_phase = 0.0
        drift = float(signal.true_code_phase([START])[0])
        signal.code_phase = (code_fraction - drift) % CODE_LENGTH

    # Start the NCO on the signal's own carrier phase
    if aligned:
        signal.carrier_phase = 0.0
        signal.carrier_phase = -float(signal.true_carrier_phase([START])[0] % 1.0)

    cfg = st.chan_cfg(signal, START, code_error_chips, doppler_error_hz, code_word=tt.CODE_WORD,
                      ratio=st.ratio_word(signal.ratio), tag=0x7000 + index, slot=index, pilot=pilot)
    return TargetChannel(signal, cfg, tm.SlotCfg(length=CODE_LENGTH, chips=code))


class Scene:
    """Signals of several channels summed in one complex noise, quantized to 4 bits.

    The noise is drawn in fixed blocks of sample numbers, so any stretch of
    samples is the same whether it is made at once or in pieces.
    """

    def __init__(self, channels: List[TargetChannel], noise_sigma: float, seed: int):
        self.channels = channels
        self.noise_sigma = noise_sigma
        self.seed = seed

    def _noise(self, first: int, count: int) -> np.ndarray:
        blocks = range(first // NOISE_BLOCK, (first + count - 1) // NOISE_BLOCK + 1)
        pieces = []
        for block in blocks:
            rng = np.random.default_rng([0x5CE7E, self.seed, block])
            pieces.append(rng.standard_normal(NOISE_BLOCK) + 1j * rng.standard_normal(NOISE_BLOCK))
        offset = first - blocks[0] * NOISE_BLOCK
        return self.noise_sigma * np.concatenate(pieces)[offset:offset + count]

    def samples(self, first: int, count: int):
        """4-bit I and Q of sample numbers first to first + count - 1."""
        total = np.zeros(count, dtype=np.complex128)
        for channel in self.channels:
            total += channel.signal.complex_samples(count, first)
        if self.noise_sigma > 0:
            total += self._noise(first, count)
        i_values = np.clip(np.floor(total.real + 0.5), -8, 7).astype(np.int64)
        q_values = np.clip(np.floor(total.imag + 0.5), -8, 7).astype(np.int64)
        return i_values, q_values

    def code_noise_db(self) -> float:
        """C/N0 lost to the other signals of the scene, as white noise of C Tc each."""
        cn0 = 10.0 ** (CN0_DBHZ / 10.0)
        return 10.0 * math.log10(1.0 + (len(self.channels) - 1) * cn0 / st.CHIP_RATE_HZ)

    def prompt_power(self) -> float:
        """Expected pi^2 + pq^2 of a full integration in lock, without noise."""
        amplitude = self.channels[0].signal.amplitude * fl.MIX_GAIN * SAMPLES_PER_DUMP / 256.0
        return amplitude ** 2


# =============================================================================
# Target scenes
# =============================================================================
# Doppler frequencies sit about 1 kHz apart, so over one 1 ms integration the
# other signals' cross-correlation lands near the nulls of the prompt's sinc.
DOPPLER_SPACING_HZ = 1000.0


def jitter_scene(count: int, seed: int = 1) -> Scene:
    """Signals at 40 dB-Hz in one noise, each handed over on its own phase,
    frequency and code phase."""
    rng = np.random.default_rng([0x117, seed])
    channels = []
    for index in range(count):
        doppler_hz = -3500.0 + DOPPLER_SPACING_HZ * index + float(rng.uniform(-100, 100))
        channels.append(target_channel(index, 100 * seed + index, doppler_hz=doppler_hz, aligned=True,
                                       code_fraction=float(rng.uniform(0.05, 0.95))))
    return Scene(channels, NOISE_SIGMA, seed)


def measure_scene(count: int, seed: int = 1, amplitude: float = 1.5) -> Scene:
    """Noiseless pilot signals with Doppler and Doppler rate, handed over
    exactly. The amplitudes leave the sum clear of the 4-bit range."""
    rng = np.random.default_rng([0x3EA5, seed])
    base = float(rng.uniform(-4000, 4000 - DOPPLER_SPACING_HZ * (count - 1)))
    channels = [target_channel(index, 200 + 10 * seed + index, cn0_dbhz=None, amplitude=amplitude,
                               doppler_hz=base + DOPPLER_SPACING_HZ * index,
                               doppler_rate_hz_s=float(rng.uniform(-50, 50)), aligned=True,
                               code_fraction=float(rng.uniform(0.05, 0.95)), pilot=1)
                for index in range(count)]
    return Scene(channels, 0.0, seed)


def pull_scene(count: int, seed: int = 1) -> Scene:
    """Signals at 40 dB-Hz in one noise, handed over 0.2/T off in frequency,
    alternately above and below, and up to a quarter chip off in code."""
    rng = np.random.default_rng([0xF11, seed])
    channels = []
    for index in range(count):
        sign = 1 if index % 2 == 0 else -1
        channels.append(target_channel(index, 300 + 10 * seed + index,
                                       doppler_hz=-3500.0 + DOPPLER_SPACING_HZ * index
                                       + float(rng.uniform(-100, 100)),
                                       code_fraction=float(rng.uniform(0.05, 0.95)),
                                       code_error_chips=float(rng.uniform(-0.25, 0.25)),
                                       doppler_error_hz=sign * 0.2 / T))
    return Scene(channels, NOISE_SIGMA, seed)


# =============================================================================
# Register writes
# =============================================================================
@dataclass
class Setup:
    """Every write of a scene's set-up, made before the first sample plays.

    Each run-time word in later is written after the starts, so a channel
    latches it at its first dump and its second update uses it.
    """
    scene: Scene
    profiles: list
    first: tm.RunCfg
    later: Optional[tm.RunCfg] = None

    def writes(self) -> List[tuple]:
        writes = []
        for channel in self.scene.channels:
            slot = channel.cfg.slot
            for index, value in enumerate(channel.slot.code_words()[:(CODE_LENGTH + 31) // 32]):
                writes.append((tm.REG_CODE + 256 * slot + 4 * index, value))
            writes.append((tm.REG_SLOT_CFG + 8 * slot, channel.slot.cfg_word()))
            writes.append((tm.REG_SLOT_SEC_CODE + 8 * slot, 0))
        for number, profile in enumerate(self.profiles):
            for index, coeff in enumerate(profile):
                writes.append((tm.REG_PROFILE_STAGE + 4 * index, coeff.word()))
            writes.append((tm.REG_PROFILE_COMMIT, number))
        writes.append((tm.REG_IF_WORD, st.carrier_word(st.IF_HZ) & (WORD - 1)))
        for index, channel in enumerate(self.scene.channels):
            block = tm.REG_CHANNEL + tm.CHANNEL_STRIDE * index
            for offset, value in channel.cfg.words() + self.first.words():
                writes.append((block + offset, value))
            writes.append((block + tm.CH_COMMAND, tm.COMMAND_START | tm.COMMAND_TIMED))
        if self.later is not None:
            for index in range(len(self.scene.channels)):
                block = tm.REG_CHANNEL + tm.CHANNEL_STRIDE * index
                writes += [(block + offset, value) for offset, value in self.later.words()]
        return writes


async def launch_scene(bench: TrkBench, setup: Setup):
    """Make the set-up writes on the block, each checked against the model."""
    if bench.samples_taken():
        raise RuntimeError("a scene starts before any sample is played")
    for address, value in setup.writes():
        await bench.write(address, value)


def play_scene(bench: TrkBench, scene: Scene, count: int, chunk: int = SAMPLES_PER_DUMP):
    """Queue count more samples of the scene on the port, one every 24 cycles."""
    first = bench.samples_taken()
    for offset in range(0, count, chunk):
        length = min(chunk, count - offset)
        i_values, q_values = scene.samples(first + offset, length)
        bench.play_regular(i_values, q_values)


def seen_dumps(bench: TrkBench) -> dict:
    """The block's dump records of the last epoch by channel, in order, each
    with its beats as the model writes them."""
    dumps = {}
    for beats in bench.seen_records():
        fields = parse_record(beats)
        if fields.get("kind") == KIND_DUMP:
            fields["beats"] = without_drops(beats)
            dumps.setdefault(fields["channel"], []).append(fields)
    return dumps


def first_dumps(bench: TrkBench, seen: dict, index: int, dumps: int) -> Optional[list]:
    """The first dumps of a channel, or None after a failed expectation when fewer came."""
    records = seen.get(index, [])
    if not bench.board.expect(len(records) >= dumps,
                              f"channel {index}: {len(records)} dumps, {dumps} expected"):
        return None
    return records[:dumps]


# =============================================================================
# Model run alone
# =============================================================================
class ModelRun:
    """The bit-exact model fed the set-up and the scene's samples, without the block."""

    def __init__(self, setup: Setup, channel_count: int = tm.CHANNELS_MAX):
        self.scene = setup.scene
        self.model = tm.TrkModel(channel_count=channel_count)
        for address, value in setup.writes():
            if self.model.apb_write(address, value, count=0):
                raise RuntimeError(f"model refused the write of {value:#x} to {address:#06x}")
        self.count = 0
        self.dumps = {index: [] for index in range(len(self.scene.channels))}

    def feed(self, count: int, chunk: int = 8 * SAMPLES_PER_DUMP):
        while self.count < count:
            length = min(chunk, count - self.count)
            i_values, q_values = self.scene.samples(self.count, length)
            self.model.port_samples(self.count, i_values, q_values)
            self.count += length
            for record in self.model.records(clear=True):
                if record["KIND"] == tm.KIND_DUMP:
                    self.dumps[record["CHANNEL"]].append(record)

    def run_dumps(self, dumps: int, until=None) -> dict:
        """Feed until every channel has dumps records, or until(records) holds for each."""
        def done(records):
            return len(records) >= dumps or (until is not None and until(records))
        while not all(done(records) for records in self.dumps.values()):
            self.feed(self.count + SAMPLES_PER_DUMP)
        return self.dumps


def lower_fields(record: dict) -> dict:
    """A model record with the field names of parse_record."""
    fields = {key.lower(): value for key, value in record.items()}
    fields["beats"] = [int(beat) for beat in record["beats"]]
    return fields


# =============================================================================
# Truth
# =============================================================================
def carrier_error(channel: TargetChannel, dumps: list) -> np.ndarray:
    """True carrier phase less the NCO's at each dump end, in cycles.

    The NCO starts at phase 0, so the whole cycles of the signal's phase at
    the start are taken off.
    """
    signal, cfg = channel.signal, channel.cfg
    numbers = np.array([fields["dump_sample"] + 1 for fields in dumps], dtype=np.float64)
    nco = np.array([fields["carrier_cycles"] + fields["carrier_phase"] / WORD for fields in dumps])
    start = signal.true_carrier_phase([cfg.start_time])[0]
    return signal.true_carrier_phase(numbers) - np.round(start) - nco


def code_error(channel: TargetChannel, dumps: list) -> np.ndarray:
    """True code phase less the NCO's at each dump end, in chips.

    A dump falls on an epoch, so the NCO's chip index is 0 there and its code
    phase is the periods since the start plus the chip fraction.
    """
    signal, cfg = channel.signal, channel.cfg
    numbers = np.array([fields["dump_sample"] + 1 for fields in dumps], dtype=np.float64)
    start = signal.true_code_phase([cfg.start_time])[0] - cfg.chip - cfg.frac / WORD
    origin = CODE_LENGTH * round(start / CODE_LENGTH)
    nco = np.array([((fields["epoch"] - cfg.epoch) & (WORD - 1)) * CODE_LENGTH + fields["code_frac"] / WORD
                    for fields in dumps])
    return signal.true_code_phase(numbers) - origin - nco


def frequency_error(channel: TargetChannel, dumps: list) -> np.ndarray:
    """True Doppler less the Doppler of the carrier word that each update sets, in Hz."""
    signal, cfg = channel.signal, channel.cfg
    samples = np.array([fields["dump_sample"] + 1 for fields in dumps], dtype=np.int64)
    steps = samples - cfg.start_time
    base = (cfg.carrier * float(1 << 24) + steps * float(cfg.rate)) / float(1 << 24)
    words = base + np.array([fields["carrier_loop"] for fields in dumps], dtype=np.float64)
    doppler = words / WORD * st.SAMPLE_RATE_HZ - st.IF_HZ
    return signal.true_doppler(samples) - doppler


# =============================================================================
# Theory
# =============================================================================
def transient_fraction(profile, loop: str, dumps: int, updates: int) -> float:
    """Mean error variance over the first dumps of a loop started at zero, as a
    fraction of its steady-state variance.

    The error at the end of dump m (from 0) holds the responses to the
    discriminator noise of the m updates before it.
    """
    response = fl.linear_response(profile, T, loop, updates=updates)
    energy = np.concatenate(([0.0], np.cumsum(response ** 2)))
    return float(np.mean(energy[:dumps]) / energy[-1])
