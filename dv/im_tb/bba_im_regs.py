# =============================================================================
# bba_im_regs.py : front end register map, fields and ranges
# =============================================================================

STAGE_COUNT = 4

# =============================================================================
# Offsets
# =============================================================================
ID = 0x000
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
COMMIT = 0x010
SAMPLE_COUNT = 0x014
MISSED_COUNT = 0x018

BLANK_CTRL = 0x040
BLANK_THRESHOLD = 0x044
BLANK_ABSOLUTE = 0x048
BLANK_POST = 0x04C
AGC_CTRL = 0x050
AGC_TARGET = 0x054
GAIN = 0x058
GAIN_MIN = 0x05C
GAIN_MAX = 0x060
MON_CTRL = 0x064
RESTART = 0x068

MON_INDEX = 0x100
MON_IN_POWER_LO = 0x104
MON_IN_POWER_HI = 0x108
MON_RQ_POWER_LO = 0x10C
MON_RQ_POWER_HI = 0x110
MON_OUT_POWER = 0x114
MON_BLANKED = 0x118
MON_PULSES = 0x11C
MON_SUSPENSIONS = 0x120
MON_IN_CLIPS = 0x124
MON_OUT_CLIPS = 0x128
MON_LOST = 0x12C
MON_FLOOR = 0x130
MON_GAIN = 0x134


def notch_ctrl(stage: int) -> int:
    return 0x080 + 16 * stage


def notch_ratio(stage: int) -> int:
    return 0x084 + 16 * stage


def notch_zero(stage: int) -> int:
    return 0x088 + 16 * stage


def mon_zero_i(stage: int) -> int:
    return 0x140 + 32 * stage


def mon_zero_q(stage: int) -> int:
    return 0x144 + 32 * stage


def mon_stage(stage: int) -> int:
    return 0x148 + 32 * stage


def mon_avg_x(stage: int) -> int:
    return 0x14C + 32 * stage


def mon_avg_y(stage: int) -> int:
    return 0x150 + 32 * stage


# =============================================================================
# Bits
# =============================================================================
STATUS_BANK = 1 << 0
STATUS_LOCKOUT = 1 << 1
STATUS_SUSPENDED = 1 << 2
STATUS_AGC_LIMIT = 1 << 3
STATUS_ENGAGED_SHIFT = 4

IRQ_WINDOW = 1 << 0
IRQ_MISSED = 1 << 1
IRQ_LOST = 1 << 2
IRQ_SUSPENSION = 1 << 3
IRQ_CHANGE_SHIFT = 4
IRQ_AGC_LIMIT = 1 << 8
IRQ_ALL = 0x1FF

COMMIT_GO = 1
RESTART_AGC = 1 << 4
MODE_OFF, MODE_ON, MODE_AUTO = 0, 1, 2

ID_VALUE = 0xBBA20001
LOCKOUT_CYCLES = 576
LATENCY_CYCLES = 416
SWEEP_CYCLES = 24
FIFO_DEPTH = 4

# =============================================================================
# Map
# =============================================================================
# Staging registers: reset value and the mask of their defined bits
STAGING = {
    BLANK_CTRL:      (0x020C0A00, 0x0F1F1F03),
    BLANK_THRESHOLD: (0x00000800, 0x0000FFFF),
    BLANK_ABSOLUTE:  (0x00000000, 0x00FFFFFF),
    BLANK_POST:      (0x00000020, 0x000003FF),
    AGC_CTRL:        (0x04050A01, 0x070F1F01),
    AGC_TARGET:      (0x00003753, 0x0000FFFF),
    GAIN:            (0x000F8000, 0x001FFFFF),
    GAIN_MIN:        (0x001F8000, 0x001FFFFF),
    GAIN_MAX:        (0x00098000, 0x001FFFFF),
    MON_CTRL:        (0x00000010, 0x0000001F),
    RESTART:         (0x00000000, 0x0000001F),
}
for _stage in range(STAGE_COUNT):
    STAGING[notch_ctrl(_stage)] = (0x00080660, 0x001F0FF3)
    STAGING[notch_ratio(_stage)] = (0x01400180, 0xFFFFFFFF)
    STAGING[notch_zero(_stage)] = (0x00000000, 0xFFFFFFFF)

MONITOR = [MON_INDEX, MON_IN_POWER_LO, MON_IN_POWER_HI, MON_RQ_POWER_LO, MON_RQ_POWER_HI,
           MON_OUT_POWER, MON_BLANKED, MON_PULSES, MON_SUSPENSIONS, MON_IN_CLIPS, MON_OUT_CLIPS,
           MON_LOST, MON_FLOOR, MON_GAIN]
for _stage in range(STAGE_COUNT):
    MONITOR += [mon_zero_i(_stage), mon_zero_q(_stage), mon_stage(_stage), mon_avg_x(_stage),
                mon_avg_y(_stage)]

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
    MON_CTRL: "MON_CTRL", RESTART: "RESTART", MON_INDEX: "MON_INDEX",
    MON_IN_POWER_LO: "MON_IN_POWER_LO", MON_IN_POWER_HI: "MON_IN_POWER_HI",
    MON_RQ_POWER_LO: "MON_RQ_POWER_LO", MON_RQ_POWER_HI: "MON_RQ_POWER_HI",
    MON_OUT_POWER: "MON_OUT_POWER", MON_BLANKED: "MON_BLANKED", MON_PULSES: "MON_PULSES",
    MON_SUSPENSIONS: "MON_SUSPENSIONS", MON_IN_CLIPS: "MON_IN_CLIPS",
    MON_OUT_CLIPS: "MON_OUT_CLIPS", MON_LOST: "MON_LOST", MON_FLOOR: "MON_FLOOR",
    MON_GAIN: "MON_GAIN",
}
for _stage in range(STAGE_COUNT):
    NAMES[notch_ctrl(_stage)] = f"NOTCH_CTRL[{_stage}]"
    NAMES[notch_ratio(_stage)] = f"NOTCH_RATIO[{_stage}]"
    NAMES[notch_zero(_stage)] = f"NOTCH_ZERO[{_stage}]"
    NAMES[mon_zero_i(_stage)] = f"MON_ZERO_I[{_stage}]"
    NAMES[mon_zero_q(_stage)] = f"MON_ZERO_Q[{_stage}]"
    NAMES[mon_stage(_stage)] = f"MON_STAGE[{_stage}]"
    NAMES[mon_avg_x(_stage)] = f"MON_AVG_X[{_stage}]"
    NAMES[mon_avg_y(_stage)] = f"MON_AVG_Y[{_stage}]"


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
