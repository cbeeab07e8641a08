# =============================================================================
# bba_trk_regs.py : tracking bank register map and register words
# =============================================================================

# =============================================================================
# Block registers
# =============================================================================
ID = 0x0000
STATUS = 0x0004
IRQ_ENABLE = 0x0008
SAMPLE_COUNT = 0x000C
IF_WORD = 0x0010
RECORD_STATUS = 0x0014
WATERMARK = 0x0018
CHANGE = 0x001C
ACTIVE = 0x0020
AID_CARRIER = 0x0030
AID_RATE = 0x0034
AID_CODE = 0x0038
AID_TIME = 0x003C
PROFILE_STAGE = 0x0040
PROFILE_COMMIT = 0x005C
PROFILE = 0x0080
SLOT_BASE = 0x0100
SLOT_STRIDE = 8
SLOT_CFG = 0x0
SLOT_SEC_CODE = 0x4
CHANNEL_BASE = 0x0800
CHANNEL_STRIDE = 64
CODE_BASE = 0x2000
CODE_SLOT_STRIDE = 256
CODE_WORDS = 64

SLOT_COUNT = 32
PROFILE_COUNT = 4
COEFFICIENT_COUNT = 7
CHANNEL_MAX = 24

# =============================================================================
# Channel registers, offsets inside a channel block
# =============================================================================
CH_COMMAND = 0x00
CH_STATUS = 0x04
CH_SETUP = 0x08
CH_CODE_START = 0x0C
CH_CODE_FRAC = 0x10
CH_CODE_WORD = 0x14
CH_RATIO = 0x18
CH_SPACING = 0x1C
CH_EPOCH = 0x20
CH_CARRIER = 0x24
CH_RATE = 0x28
CH_START_TIME = 0x2C
CH_LOOP = 0x30
CH_LOCK = 0x34
CH_FREQ_LEVEL = 0x38
CH_SIGNAL_LEVEL = 0x3C

START_FIELDS = (CH_SETUP, CH_CODE_START, CH_CODE_FRAC, CH_CODE_WORD, CH_RATIO, CH_SPACING,
                CH_EPOCH, CH_CARRIER, CH_RATE, CH_START_TIME)
RUN_TIME_FIELDS = (CH_LOOP, CH_LOCK, CH_FREQ_LEVEL, CH_SIGNAL_LEVEL)

# =============================================================================
# Fields
# =============================================================================
ID_BLOCK = 0xBBA1
ID_VERSION = 0x10

STATUS_WATERMARK = 1 << 0
STATUS_CHANNEL_CHANGE = 1 << 1
STATUS_RECORD_DROPPED = 1 << 2
STATUS_SAMPLE_LOST = 1 << 3
STATUS_INTERNAL_ERROR = 1 << 4
STATUS_ALL = 0x1F

COMMAND_START = 1 << 0
COMMAND_TIMED = 1 << 1
COMMAND_STOP = 1 << 2
COMMAND_AID = 1 << 3

STATE_IDLE = 0
STATE_PENDING = 1
STATE_RUNNING = 2
STATE_STOPPING = 3

# Read-write masks of the block and channel registers
RW_MASKS = {
    IRQ_ENABLE: 0x1F,
    IF_WORD: 0xFFFFFFFF,
    WATERMARK: 0x1FF,
    AID_CARRIER: 0xFFFFFFFF,
    AID_RATE: 0xFFFFFF,
    AID_CODE: 0xFFFFFFFF,
    AID_TIME: 0xFFFFFFFF,
}
PROFILE_STAGE_MASK = 0x3FFFFF
SLOT_CFG_MASK = 0x3F07FF
CHANNEL_RW_MASKS = {
    CH_SETUP: 0x011FFFFF,
    CH_CODE_START: 0x001F07FF,
    CH_CODE_FRAC: 0xFFFFFFFF,
    CH_CODE_WORD: 0xFFFFFFFF,
    CH_RATIO: 0xFFFFFF,
    CH_SPACING: 0xFFFFFFFF,
    CH_EPOCH: 0xFFFFFFFF,
    CH_CARRIER: 0xFFFFFFFF,
    CH_RATE: 0xFFFFFF,
    CH_START_TIME: 0xFFFFFFFF,
    CH_LOOP: 0x0F0F331F,
    CH_LOCK: 0xFFFFFF,
    CH_FREQ_LEVEL: 0xFFFF,
    CH_SIGNAL_LEVEL: 0xFFFFFFFF,
}

# Reset values that are not zero
PROFILE_RESET = 63 << 16
CH_LOOP_RESET = (1 << 16) | 1


# =============================================================================
# Addresses
# =============================================================================
def channel_register(channel: int, offset: int) -> int:
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def slot_register(slot: int, offset: int) -> int:
    return SLOT_BASE + SLOT_STRIDE * slot + offset


def code_address(slot: int, word: int) -> int:
    return CODE_BASE + CODE_SLOT_STRIDE * slot + 4 * word


def profile_stage(index: int) -> int:
    return PROFILE_STAGE + 4 * index


def profile_register(profile: int, index: int) -> int:
    return PROFILE + 32 * profile + 4 * index


def mapped(address: int, channel_count: int) -> bool:
    """Whether a byte address is in the register map of a build."""
    if address % 4:
        return False
    if address <= ACTIVE or AID_CARRIER <= address <= PROFILE_COMMIT:
        return True
    if PROFILE <= address < SLOT_BASE:
        return (address - PROFILE) % 32 < 4 * COEFFICIENT_COUNT
    if SLOT_BASE <= address < SLOT_BASE + SLOT_STRIDE * SLOT_COUNT:
        return True
    if CHANNEL_BASE <= address < CHANNEL_BASE + CHANNEL_STRIDE * channel_count:
        return True
    return CODE_BASE <= address < CODE_BASE + CODE_SLOT_STRIDE * SLOT_COUNT


def register_addresses(channel_count: int) -> list:
    """Every mapped register below the code store."""
    return [address for address in range(0, CODE_BASE, 4) if mapped(address, channel_count)]


def reset_value(address: int, channel_count: int):
    """Reset value of a readable register by the register tables, or None if not fixed."""
    if address == ID:
        return (ID_BLOCK << 16) | (ID_VERSION << 8) | channel_count
    if PROFILE_STAGE <= address < PROFILE_COMMIT or PROFILE <= address < SLOT_BASE:
        return PROFILE_RESET
    if address in (PROFILE_COMMIT, SAMPLE_COUNT):
        return None
    if CHANNEL_BASE <= address < CODE_BASE:
        offset = (address - CHANNEL_BASE) % CHANNEL_STRIDE
        if offset == CH_COMMAND:
            return None
        return CH_LOOP_RESET if offset == CH_LOOP else 0
    return 0


# =============================================================================
# Register words
# =============================================================================
def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def word(value: int, bits: int = 32) -> int:
    return value & ((1 << bits) - 1)


def setup_word(tag: int, slot: int, pilot: bool) -> int:
    return (int(bool(pilot)) << 24) | ((slot & 0x1F) << 16) | (tag & 0xFFFF)


def code_start_word(chip: int, sec_index: int) -> int:
    return ((sec_index & 0x1F) << 16) | (chip & 0x7FF)


def loop_word(n: int = 1, pull_profile: int = 0, lock_profile: int = 0, auto: bool = True,
              force_stage: int = 0, carrier_open: bool = False, code_open: bool = False,
              filter_shift: int = 0) -> int:
    return ((filter_shift & 0xF) << 24) | (int(bool(code_open)) << 19) | (
        int(bool(carrier_open)) << 18) | ((force_stage & 1) << 17) | (int(bool(auto)) << 16) | (
            (lock_profile & 3) << 12) | ((pull_profile & 3) << 8) | (n & 0x1F)


def lock_word(phase_fraction: int = 0, promote: int = 0, demote: int = 0) -> int:
    return ((demote & 0xFF) << 16) | ((promote & 0xFF) << 8) | (phase_fraction & 0xFF)


def coefficient_word(mantissa: int, shift: int) -> int:
    return ((shift & 0x3F) << 16) | (mantissa & 0xFFFF)


def slot_cfg_word(length: int, sec_length: int) -> int:
    return ((sec_length & 0x3F) << 16) | (length & 0x7FF)


def code_words(chips) -> list:
    """The 64 code store words of a slot, chip 32 w + i in bit i of word w."""
    words = [0] * CODE_WORDS
    for index, chip in enumerate(chips):
        if int(chip) & 1:
            words[index // 32] |= 1 << (index % 32)
    return words


def sec_code_word(bits) -> int:
    value = 0
    for index, bit in enumerate(bits):
        value |= (int(bit) & 1) << index
    return value


def status_fields(value: int) -> dict:
    return dict(generation=(value >> 8) & 0xFF, signal_lost=(value >> 5) & 1,
                freq_lock=(value >> 4) & 1, phase_lock=(value >> 3) & 1, stage=(value >> 2) & 1,
                state=value & 3)
