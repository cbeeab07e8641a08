# =============================================================================
# test_im_targets.py : performance targets of the front end model
# =============================================================================

import os

import pytest

from . import bba_im_targets as tt
from .bba_im_targets import MS, StepSettings

# Each target runs at a reduced size by default. BBA_IM_FULL=1 adds the
# full-size runs, which take about a quarter of an hour on three cores.
FULL = os.environ.get("BBA_IM_FULL", "0") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full-size run, set BBA_IM_FULL=1")

# =============================================================================
# Sizes
# =============================================================================
SIZES = {
    #                   reduced                     full
    "stream":          (8192,                       1 << 18),
    "quiet":           (3 * MS,                     1 << 20),
    "quiet_seeds":     (1,                          4),
    "tone":            (3 * MS,                     32 * MS),
    "tones":           (3 * MS,                     32 * MS),
    "false":           (1 << 18,                    10 ** 7),
    "dme":             (3 * MS,                     32 * MS),
    "step_before":     (1 << 16,                    1 << 17),
    "step_after":      (1 << 16,                    1 << 19),
    "agc_before":      (4096,                       32768),
    "agc_after":       (81920,                      (1 << 18) + (1 << 16)),
    "agc_window":      (8,                          10),
}

OFFSETS = {
    False: [-3.5e6],
    True:  [-6.0e6, -3.5e6, -1.0e6, 1.0e6, 3.5e6, 6.0e6],
}
PAIRS = {
    False: [(-1.75e6, 1.5e6)],
    True:  [(-1.75e6, 1.5e6), (2.0e6, 3.0e6), (-5.5e6, 4.0e6), (-2.5e6, 1.25e6), (1.25e6, -2.5e6)],
}
FALSE_SETTINGS = {
    False: [(0x0600, 8)],
    True:  [(0x0600, 8), (0x0700, 8), (0x0800, 8), (0x0600, 12), (0x0800, 12)],
}
STEP_SETTINGS = {
    False: [StepSettings(0x0600, 8, 8)],
    True:  [StepSettings(0x0600, 8, 8), StepSettings(0x0800, 10, 12)],
}
AGC_STEPS = {
    False: [-20.0],
    True:  [-20.0, 20.0],
}


def size(name: str, full: bool) -> int:
    return SIZES[name][1 if full else 0]


def check(figures, waived=()):
    """Print every figure and fail on any missed one that is not waived at this size."""
    for figure in figures:
        print(f"\n{figure}")
    missed = [str(figure) for figure in figures if not figure.met and figure.target not in waived]
    assert not missed, "; ".join(missed)


# =============================================================================
# Targets
# =============================================================================
def check_stream(full: bool):
    check(tt.stream_target(size("stream", full)))


def check_quiet(full: bool):
    # Over a few milliseconds the loss estimate scatters by more than its
    # bound, so the reduced size holds the engagement alone.
    figures = tt.quiet_target(size("quiet", full), size("quiet_seeds", full))
    check(figures, () if full else ("no interference, SNR loss",))


def check_tone(full: bool):
    check(tt.tone_target(OFFSETS[full], size("tone", full)))


def check_tones(full: bool):
    check(tt.tones_target(PAIRS[full], size("tones", full)))


def check_false(full: bool):
    check(tt.false_target(FALSE_SETTINGS[full], size("false", full)))


def check_dme(full: bool):
    check(tt.dme_target(size("dme", full)))


def check_step(full: bool):
    check(tt.step_target(STEP_SETTINGS[full], size("step_before", full), size("step_after", full)))


def check_agc(full: bool):
    check(tt.agc_target(size("agc_before", full), size("agc_after", full), AGC_STEPS[full],
                        window=size("agc_window", full)))


CHECKS = {
    "stream": check_stream,
    "quiet": check_quiet,
    "tone": check_tone,
    "tones": check_tones,
    "false": check_false,
    "dme": check_dme,
    "step": check_step,
    "agc": check_agc,
}


@pytest.mark.parametrize("name", list(CHECKS))
def test_target(name):
    CHECKS[name](False)


@full_only
@pytest.mark.parametrize("name", list(CHECKS))
def test_target_full(name):
    CHECKS[name](True)
