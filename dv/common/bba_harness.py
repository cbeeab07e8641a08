# =============================================================================
# bba_harness.py : cycle time and reset of the block harnesses
# =============================================================================
"""Cycle count, waits and reset cycles of the harnesses built on bba_tb_clock_reset."""

from typing import Optional

from cocotb.triggers import FallingEdge, Timer

CLOCK_PERIOD_NS = 2

# Internal reset ends two edges after the release cycle
RESET_SYNC_EDGES = 2


class HarnessTime:
    """Cycle, waits and reset of the harness; needs ``dut`` and ``clk``."""

    def cycle(self) -> int:
        """Cycle of the next rising edge."""
        return int(self.dut.cycle.value)

    async def wait_until(self, cycle: int):
        """Return in the falling half of the cycle before cycle, or at once if it is past."""
        now = self.cycle()
        if cycle > now + 2:
            await Timer((cycle - now - 2) * CLOCK_PERIOD_NS, unit="ns")
        while self.cycle() < cycle:
            await FallingEdge(self.clk)

    async def wait_cycles(self, count: int):
        await self.wait_until(self.cycle() + count)

    def set_reset_cycles(self, assert_cycle: Optional[int], release_cycle: int):
        """rst_ni low from the edge of assert_cycle, unless it is None, and high from release_cycle."""
        clock_reset = self.dut.u_clock_reset
        if assert_cycle is not None:
            clock_reset.reset_assert_cycle.value = assert_cycle
        clock_reset.reset_release_cycle.value = release_cycle
