# =============================================================================
# bba_chain_env.py : engine side of the chained testbench
# =============================================================================

from bba_env import BbaEnv

ENGINE_PREFIX = "engine_"


class EngineBus:
    """The engine's signals of the chain harness under the names BbaEnv drives."""

    def __init__(self, dut):
        self._dut = dut
        self._log = dut._log
        self.clk = dut.clk

    def __getattr__(self, name):
        return getattr(self._dut, ENGINE_PREFIX + name)


def engine_env(dut) -> BbaEnv:
    """APB master and result sink of the engine, with no sample player."""
    env = BbaEnv(EngineBus(dut))
    env.beats_read = env.beats_taken()
    return env
