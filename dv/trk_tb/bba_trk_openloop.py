# =============================================================================
# bba_trk_openloop.py : NCO of a channel whose loops are open
# =============================================================================

from dataclasses import dataclass

WORD = 1 << 32
FREQ_MODULUS = 1 << 56
CODE_WORD_MAX = 1 << 30


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Commit:
    """An aiding commit as it applies: time and signed words."""

    time: int
    carrier: int
    rate: int
    code: int


def open_loop_dumps(config, n: int, length: int, sec_length: int, if_word: int, numbers,
                    commits=()):
    """Dump fields of a channel run with both loops open from its start.

    With the loop words at zero the NCOs follow the start fields and the
    aiding commits alone. numbers are the samples the channel processes, its
    start sample first. Returns one dict per dump.
    """
    frequency = signed(config.carrier, 32) * (1 << 24) % FREQ_MODULUS
    rate = signed(config.rate, 24)
    offset = 0
    phase = 0
    chip, frac = config.chip, config.frac
    epoch, sec_index = config.epoch % WORD, config.sec_index
    pending = list(commits)
    dumps = []
    for number in numbers:
        if pending and signed(number - pending[0].time, 32) >= 0:
            commit = pending.pop(0)
            frequency = commit.carrier * (1 << 24) % FREQ_MODULUS
            rate, offset = commit.rate, commit.code
        word = signed(frequency, 56) >> 24
        difference = signed(word - if_word, 32)
        aiding = (config.ratio * difference + (1 << 23)) >> 24
        code_word = min(max(config.code_word + offset + aiding, 0), CODE_WORD_MAX)
        phase = (phase + signed(word, 32)) % (1 << 64)
        frequency = (frequency + rate) % FREQ_MODULUS
        frac += code_word
        if frac >= WORD:
            frac -= WORD
            chip += 1
            if chip == length:
                chip = 0
                epoch = (epoch + 1) % WORD
                sec_index = (sec_index + 1) % sec_length
                if epoch % n == 0:
                    dumps.append(dict(dump_sample=number % WORD, epoch=epoch, sec_index=sec_index,
                                      carrier_phase=phase % WORD, carrier_cycles=phase >> 32,
                                      code_frac=frac))
    return dumps
