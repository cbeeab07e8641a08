# =============================================================================
# bba_im_regs.py : front end register map, fields and ranges
# =============================================================================

from bba_im_model import (  # noqa: F401, the map of the model serves the tests
    AGC_CTRL, AGC_TARGET, BLANK_ABSOLUTE, BLANK_CTRL, BLANK_POST, BLANK_THRESHOLD, COMMIT,
    COMMIT_GO, FIFO_DEPTH, GAIN, GAIN_MAX, GAIN_MIN, ID, ID_VALUE, IRQ_AGC_LIMIT, IRQ_ALL,
    IRQ_CHANGE_SHIFT, IRQ_ENABLE, IRQ_LOST, IRQ_MISSED, IRQ_STATUS, IRQ_SUSPENSION, IRQ_WINDOW,
    LATENCY_CYCLES, LOCKOUT_CYCLES, MISSED_COUNT, MODE_AUTO, MODE_OFF, MODE_ON, MON_BLANKED,
    MON_CTRL, MON_FLOOR, MON_GAIN, MON_IN_CLIPS, MON_IN_POWER_HI, MON_IN_POWER_LO, MON_INDEX,
    MON_LOST, MON_OUT_CLIPS, MON_OUT_POWER, MON_PULSES, MON_RQ_POWER_HI, MON_RQ_POWER_LO,
    MON_SUSPENSIONS, MONITOR_NAMES, RESTART, RESTART_AGC, SAMPLE_COUNT, STAGE_COUNT, STAGING,
    STATUS, STATUS_AGC_LIMIT, STATUS_BANK, STATUS_ENGAGED_SHIFT, STATUS_LOCKOUT,
    STATUS_SUSPENDED, SWEEP_CYCLES, mon_avg_x, mon_avg_y, mon_stage, mon_zero_i, mon_zero_q,
    notch_ctrl, notch_ratio, notch_zero)

# =============================================================================
# Map
# =============================================================================
MONITOR = list(MONITOR_NAMES)

READ_ONLY = [ID, STATUS, SAMPLE_COUNT, MISSED_COUNT] + MONITOR
MAPPED = sorted(READ_ONLY + [IRQ_STATUS, IRQ_ENABLE, COMMIT] + list(STAGING))

# Reset values of every mapped register
RESET = {address: 0 for address in MAPPED}
RESET[ID] = ID_VALUE
RESET.update({address: value for address, (value, _) in STAGING.items()})

NAMES = {
    ID: "ID", STATUS: "STATUS", IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE",
    COMMIT: "COMMIT", SAMPLE_COUNT: "SAMPLE_COUNT", MISSED_COUNT: "MISSED_COUNT",
    BLANK_CTRL: "BLANK_CTRL", BLANK_THRESHOLD: "BLANK_THRESHOLD",
    BLANK_ABSOLUTE: "BLANK_ABSOLUTE", BLANK_POST: "BLANK_POST", AGC_CTRL: "AGC_CTRL",
    AGC_TARGET: "AGC_TARGET", GAIN: "GAIN", GAIN_MIN: "GAIN_MIN", GAIN_MAX: "GAIN_MAX",
    MON_CTRL: "MON_CTRL", RESTART: "RESTART",
}
NAMES.update(MONITOR_NAMES)
for _stage in range(STAGE_COUNT):
    NAMES[notch_ctrl(_stage)] = f"NOTCH_CTRL[{_stage}]"
    NAMES[notch_ratio(_stage)] = f"NOTCH_RATIO[{_stage}]"
    NAMES[notch_zero(_stage)] = f"NOTCH_ZERO[{_stage}]"


def name(address: int) -> str:
    return NAMES.get(address, f"0x{address:03x}")


# =============================================================================
# Field words
# =============================================================================
def blank_ctrl(enable=0, absolute=0, floor_shift=10, run_limit=12, pre=2) -> int:
    return (enable & 1) | (absolute & 1) << 1 | (floor_shift & 0x1F) << 8 | \
        (run_limit & 0x1F) << 16 | (pre & 0xF) << 24


def agc_ctrl(auto=1, window=10, step=5, level=4) -> int:
    return (auto & 1) | (window & 0x1F) << 8 | (step & 0xF) << 16 | (level & 0x7) << 24


def gain(mantissa: int, shift: int) -> int:
    return (mantissa & 0xFFFF) | (shift & 0x1F) << 16


def notch_ctrl_word(mode=MODE_OFF, width=6, step=6, average=8) -> int:
    return (mode & 3) | (width & 0xF) << 4 | (step & 0xF) << 8 | (average & 0x1F) << 16


def ratios(engage=0x0180, release=0x0140) -> int:
    return (engage & 0xFFFF) | (release & 0xFFFF) << 16


def zero(real: int, imag: int) -> int:
    return (real & 0xFFFF) | (imag & 0xFFFF) << 16


def restart(stages=0, agc=0) -> int:
    return (stages & 0xF) | (agc & 1) << 4


# =============================================================================
# Ranges
# =============================================================================
def _signed16(value: int) -> int:
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def out_of_range(address: int, value: int) -> bool:
    """Whether a merged staging value has a field outside its range."""
    def bits(low, width):
        return (value >> low) & ((1 << width) - 1)

    if address == BLANK_CTRL:
        return not 4 <= bits(8, 5) <= 16 or not 8 <= bits(16, 5) <= 16
    if address == BLANK_THRESHOLD:
        return bits(0, 16) < 0x0400
    if address == AGC_CTRL:
        return not 6 <= bits(8, 5) <= 16 or not 2 <= bits(16, 4) <= 10 or bits(24, 3) == 0
    if address in (GAIN, GAIN_MIN, GAIN_MAX):
        return not bits(15, 1)
    if address == MON_CTRL:
        return not 10 <= bits(0, 5) <= 24
    for stage in range(STAGE_COUNT):
        if address == notch_ctrl(stage):
            return bits(0, 2) == 3 or not 2 <= bits(4, 4) <= 8 or bits(8, 4) == 0 or \
                not 4 <= bits(16, 5) <= 16
        if address == notch_ratio(stage):
            return bits(0, 16) < 0x0100 or bits(16, 16) < 0x0100
        if address == notch_zero(stage):
            real, imag = _signed16(value), _signed16(value >> 16)
            return real * real + imag * imag > 1 << 28
    return False


def merge(old: int, data: int, strobe: int) -> int:
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
    return (old & ~mask | data & mask) & 0xFFFFFFFF
