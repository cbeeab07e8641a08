# =============================================================================
# bba_regs.py : register map and register words
# =============================================================================

# =============================================================================
# Register offsets
# =============================================================================
ID = 0x000
STATUS = 0x004
IRQ_ENABLE = 0x008
QUEUE_STATUS = 0x00C
SAMPLE_COUNT = 0x010
ABORT = 0x014
JOB_TAG = 0x020
JOB_MODE = 0x024
JOB_DWELL = 0x028
JOB_WINDOW = 0x02C
JOB_CARRIER = 0x030
JOB_RATE = 0x034
JOB_CODE_RATE = 0x038
JOB_THRESHOLD = 0x03C
JOB_START = 0x040
JOB_SUBMIT = 0x044
SLOT_BASE = 0x100
SLOT_STRIDE = 16
SLOT_LENGTH = 0x0
SLOT_SEC_CODE = 0x4
SLOT_SEC_CFG = 0x8
REPLICA_BASE = 0x800
REPLICA_SLOT_STRIDE = 256
REPLICA_WORDS = 64

# Status bits
STATUS_REPORT = 1 << 0
STATUS_JOB_ERROR = 1 << 1
STATUS_ABORT_MISSED = 1 << 2
STATUS_INPUT_OVERFLOW = 1 << 3

# Abort command
ABORT_ALL = 1 << 31


def slot_register(slot: int, offset: int) -> int:
    return SLOT_BASE + SLOT_STRIDE * slot + offset


def replica_address(slot: int, word: int) -> int:
    return REPLICA_BASE + REPLICA_SLOT_STRIDE * slot + 4 * word


# =============================================================================
# Register words
# =============================================================================
# Slots and jobs are the model's SlotConfig and Job, so the words below are
# written from the same objects the model runs.
def slot_words(slot_config) -> dict:
    """Register words of a code slot: replica words, length, secondary code and config."""
    code = [int(chip) & 1 for chip in slot_config.code[:slot_config.code_length]]
    replica = [0] * ((len(code) + 31) // 32)
    for index, chip in enumerate(code):
        replica[index // 32] |= chip << (index % 32)
    return {
        "replica": replica,
        "length": slot_config.code_length & 0x7FF,
        "sec_code": int(slot_config.sec_code) & 0xFFFFFFFF,
        "sec_cfg": ((slot_config.sec_chip_length & 0x7FF) << 16) | (slot_config.sec_length & 0x3F),
    }


def job_words(job) -> list:
    """(offset, value) pairs of the staging registers of a job, in write order."""
    mode = (job.slot & 7) | (int(job.immediate) << 8) | (int(job.sec_wipe) << 9)
    dwell = (job.m & 0x1FF) | ((job.k & 0x7F) << 16) | (int(job.l == 32) << 24)
    window = ((job.chip & 0x7FF) | ((job.half & 1) << 11) | ((job.sec_pos & 0x7FF) << 12)
              | ((job.sec_index & 0x1F) << 23))
    return [
        (JOB_TAG, job.tag & 0xFFFF),
        (JOB_MODE, mode),
        (JOB_DWELL, dwell),
        (JOB_WINDOW, window),
        (JOB_CARRIER, int(job.freq) & 0xFFFFFFFF),
        (JOB_RATE, int(job.rate) & 0xFFFFFF),
        (JOB_CODE_RATE, int(job.code_rate) & 0xFFFFFFFF),
        (JOB_THRESHOLD, int(job.threshold) & 0xFFFFFF),
        (JOB_START, int(job.start) & 0xFFFFFFFF),
    ]
