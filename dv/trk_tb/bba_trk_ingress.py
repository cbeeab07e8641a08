# =============================================================================
# bba_trk_ingress.py : input FIFO rules, sample numbers and losses
# =============================================================================

import bisect
from collections import deque

FIFO_DEPTH = 4
SWEEP_CYCLES = 24
COUNT_MODULUS = 1 << 32


class Ingress:
    """Sample numbers, losses and gap marks from the port cycles alone.

    Sweeps start every 24 cycles from the first cycle after the internal
    reset. A sample taken in cycle t may leave at a sweep starting in t + 1 or
    later, and it is lost when the FIFO holds four samples at the start of t.
    """

    def __init__(self, first_cycle: int):
        self.first_cycle = first_cycle
        self.next_sweep = first_cycle
        self.fifo = deque()
        self.count = 0
        self.cycles = []
        self.lost = []
        self.last_cycle = None

    def take(self, cycle: int):
        """A sample on the port in cycle: (number, lost)."""
        numbers, losses = self.take_many([cycle])
        return numbers[0], losses[0]

    def take_many(self, cycles):
        """Samples on the port in increasing cycles: (numbers, lost flags)."""
        fifo = self.fifo
        next_sweep = self.next_sweep
        count = self.count
        last_cycle = self.last_cycle
        numbers, losses = [], []
        for cycle in cycles:
            if cycle < self.first_cycle:
                raise ValueError(f"sample in cycle {cycle}, before the block leaves reset")
            if last_cycle is not None and cycle <= last_cycle:
                raise ValueError(f"samples out of order at cycle {cycle}")

            # Sweeps before the cycle
            while next_sweep < cycle:
                if not fifo:
                    # Jump over sweeps that find the FIFO empty
                    skipped = (cycle - next_sweep + SWEEP_CYCLES - 1) // SWEEP_CYCLES
                    next_sweep += skipped * SWEEP_CYCLES
                    break
                if fifo[0] < next_sweep:
                    fifo.popleft()
                next_sweep += SWEEP_CYCLES

            lost = len(fifo) >= FIFO_DEPTH
            if not lost:
                fifo.append(cycle)
            numbers.append(count % COUNT_MODULUS)
            losses.append(lost)
            count += 1
            last_cycle = cycle
        self.next_sweep = next_sweep
        self.count = count
        self.last_cycle = last_cycle
        self.cycles.extend(cycles)
        self.lost.extend(losses)
        return numbers, losses

    def count_before(self, cycle: int) -> int:
        """SAMPLE_COUNT in a cycle: samples taken in earlier cycles."""
        return bisect.bisect_left(self.cycles, cycle) % COUNT_MODULUS

    def processing_sweeps(self) -> list:
        """Start cycle of the sweep that processes each sample, None for a lost one.

        The FIFO gives its oldest sample to each sweep, and a sample is ready
        from the cycle after it was taken.
        """
        sweeps = []
        ready_from = self.first_cycle
        for cycle, lost in zip(self.cycles, self.lost):
            if lost:
                sweeps.append(None)
                continue
            sweep = self.sweep_start(max(cycle + 1, ready_from) + SWEEP_CYCLES - 1)
            sweeps.append(sweep)
            ready_from = sweep + SWEEP_CYCLES
        return sweeps

    def sweep_start(self, cycle: int) -> int:
        """Start of the sweep that contains cycle."""
        return self.first_cycle + (cycle - self.first_cycle) // SWEEP_CYCLES * SWEEP_CYCLES
