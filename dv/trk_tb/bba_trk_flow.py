# =============================================================================
# bba_trk_flow.py : common set-ups of the tracking bank tests
# =============================================================================

from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from model import bba_trk_model

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import TrkBench, make_access

Coeff = bba_trk_model.Coeff
ZERO = Coeff(0, 63)

# =============================================================================
# Loop profiles
# =============================================================================
# At 508 samples per dump the largest coefficient (mantissa 65535, shift 16)
# corrects about 0.8% of a frequency error per update, so the pull-in profile
# is a first-order FLL at that gain and the lock profile adds a narrow PLL.
PULL_PROFILE = [ZERO, ZERO, ZERO, Coeff(65535, 16), Coeff(0, 63), ZERO, ZERO]
LOCK_PROFILE = [Coeff(65535, 16), Coeff(40000, 20), Coeff(30000, 28), Coeff(32768, 16),
                Coeff(0, 63), Coeff(20000, 22), Coeff(10000, 30)]
WIDE_PROFILE = [Coeff(65535, 16), Coeff(65535, 18), Coeff(65535, 24), Coeff(65535, 17),
                Coeff(65535, 22), Coeff(65535, 19), Coeff(65535, 26)]


def default_run(**changes) -> "bba_trk_model.RunCfg":
    settings = dict(n=1, pull_profile=0, lock_profile=1, auto=1, force_stage=0, carrier_open=0,
                    code_open=0, filter_shift=2, phase_fraction=128, promote=3, demote=8,
                    freq_level=1500, signal_level=1000)
    settings.update(changes)
    return bba_trk_model.RunCfg(**settings)


# =============================================================================
# Set-up
# =============================================================================
async def configure(bench: TrkBench, slots: dict, profiles: dict = None, if_word: int = 0):
    """Code slots, loop profiles and the IF word."""
    for index, config in slots.items():
        await bench.load_slot(index, config)
    for index, coefficients in (profiles or {0: PULL_PROFILE, 1: LOCK_PROFILE}).items():
        await bench.load_profile(index, coefficients)
    await bench.write(regs.IF_WORD, regs.word(if_word))


async def launch(bench: TrkBench, channel: int, config, run=None, timed: bool = True):
    """Start fields, run-time fields and a start command."""
    await bench.setup_channel(channel, config, run or default_run())
    return await bench.start_channel(channel, timed=timed)


def stream(bench: TrkBench, signals, count: int, noise: float = 0.0, seed: int = 0,
           start_cycle: int = None, spacing: int = 24) -> int:
    """count samples of signals at a fixed spacing, numbered after those queued."""
    first = bench.samples_taken()
    i_values, q_values = scenes.samples(signals, first, count, noise, seed)
    return bench.play_regular(i_values, q_values, start_cycle, spacing)


async def read_all(bench: TrkBench, addresses, expected: dict, name: str):
    """Read in bursts, each against the model and the expected value if given."""
    for first in range(0, len(addresses), 48):
        accesses = [make_access(address, False, expect_error=False, check="value")
                    for address in addresses[first:first + 48]]
        await bench.apb(accesses)
        for access in accesses:
            value = expected.get(access.address)
            if value is not None:
                bench.board.expect(access.read_data == value, f"{name}: 0x{access.address:04x} "
                                   f"reads 0x{access.read_data:08x}, 0x{value:08x} expected")


async def stop_all(bench: TrkBench, channels):
    for channel in channels:
        await bench.stop_channel(channel)
    await bench.wait_idle(channels)


async def new_bench(dut) -> TrkBench:
    # Some simulators call the test before the harness's initial blocks have
    # run, so the harness counters are read after the first half clock
    if get_sim_time(unit="ps") == 0:
        await Timer(500, unit="ps")
    bench = TrkBench(dut)
    await bench.start()
    return bench
