# =============================================================================
# bba_trk_scenes.py : test codes, signals and channel settings
# =============================================================================

from dataclasses import dataclass
from typing import Optional

import numpy as np

from model import bba_trk_model

CODE_WORD_MAX = 1 << 30
WORD_SCALE = float(1 << 32)
RATIO_L1 = round((1 << 24) / 1540)


def random_code(length: int, seed: int) -> np.ndarray:
    return np.random.default_rng([0x7AC, seed]).integers(0, 2, size=length, dtype=np.uint8)


def slot_config(length: int = 127, seed: int = 1, sec_bits=None) -> "bba_trk_model.SlotCfg":
    sec_bits = [0] if sec_bits is None else [int(bit) & 1 for bit in sec_bits]
    return bba_trk_model.SlotCfg(length=length, sec_length=len(sec_bits),
                                 sec_code=sum(bit << index for index, bit in enumerate(sec_bits)),
                                 chips=random_code(length, seed))


def frequency_word(cycles_per_sample: float) -> int:
    """Signed 32-bit carrier word of a frequency in cycles per sample."""
    return int(round(cycles_per_sample * WORD_SCALE))


@dataclass
class Signal:
    """One code-modulated carrier, its code phase given at sample number reference.

    The code phase is in units of 2^-32 chip and advances by code_word per
    sample, exactly as a channel's code NCO does with no loop word.
    """

    slot: "bba_trk_model.SlotCfg"
    chip: int = 0
    frac: int = 0
    code_word: int = CODE_WORD_MAX
    carrier: float = 0.0
    phase: float = 0.0
    amplitude: float = 3.0
    reference: int = 0
    sec_index: int = 0
    data_bits: Optional[list] = None
    bit_periods: int = 1

    def code_phase(self, numbers: np.ndarray) -> np.ndarray:
        start = (int(self.chip) << 32) + int(self.frac)
        return start + (numbers.astype(np.int64) - self.reference) * int(self.code_word)

    def carrier_cycles(self, numbers: np.ndarray) -> np.ndarray:
        return self.phase + (numbers - self.reference).astype(np.float64) * self.carrier

    def baseband(self, numbers: np.ndarray) -> np.ndarray:
        chips = self.code_phase(numbers) >> 32
        length = self.slot.length
        index = chips % length
        epochs = chips // length
        value = 1.0 - 2.0 * self.slot.chips[index].astype(np.float64)
        sec_bits = np.array([(self.slot.sec_code >> bit) & 1 for bit in
                             range(self.slot.sec_length)], dtype=np.float64)
        value *= 1.0 - 2.0 * sec_bits[(self.sec_index + epochs) % self.slot.sec_length]
        if self.data_bits:
            bits = np.asarray(self.data_bits, dtype=np.float64)
            value *= 1.0 - 2.0 * bits[(epochs // self.bit_periods) % len(bits)]
        return self.amplitude * value * np.exp(2j * np.pi * self.carrier_cycles(numbers))


def samples(signals, first: int, count: int, noise: float = 0.0, seed: int = 0):
    """4-bit I and Q of numbers first to first + count - 1."""
    numbers = np.arange(first, first + count, dtype=np.int64)
    total = np.zeros(count, dtype=np.complex128)
    for signal in signals:
        total += signal.baseband(numbers)
    if noise:
        rng = np.random.default_rng([0x5A3, seed, first])
        total += noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    i_values = np.clip(np.floor(total.real + 0.5), -8, 7).astype(np.int64)
    q_values = np.clip(np.floor(total.imag + 0.5), -8, 7).astype(np.int64)
    return i_values, q_values


def channel_for(signal: Signal, start: int, tag: int, slot: int, code_offset: int = 0,
                carrier_error: float = 0.0, **overrides) -> "bba_trk_model.ChanCfg":
    """Start fields that meet signal at sample start.

    code_offset (2^-32 chip) moves the replica late, carrier_error (cycles
    per sample) is added to the channel's carrier word.
    """
    phase = int(signal.code_phase(np.array([start]))[0]) + code_offset
    chips = phase >> 32
    epochs = chips // signal.slot.length
    settings = dict(tag=tag, slot=slot, pilot=0, chip=chips % signal.slot.length,
                    sec_index=(signal.sec_index + epochs) % signal.slot.sec_length,
                    frac=phase & 0xFFFFFFFF, code_word=signal.code_word, ratio=0,
                    spacing=1 << 31, epoch=0,
                    carrier=frequency_word(signal.carrier + carrier_error), rate=0,
                    start_time=start & 0xFFFFFFFF)
    settings.update(overrides)
    return bba_trk_model.ChanCfg(**settings)
