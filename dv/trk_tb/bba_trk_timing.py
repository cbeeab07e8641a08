# =============================================================================
# bba_trk_timing.py : loop processor schedule and status cycles
# =============================================================================

from dataclasses import dataclass

from bba_trk_scoreboard import KIND_DUMP

# Loop processor schedule of the specification
TAKE_DELAY = 12
STATUS_DELAY = 42
CHANGE_DELAY = 1
DUMP_RECORD_CYCLES = 10

# CH_STATUS bits that an update writes: SIGNAL_LOST, FREQ_LOCK, PHASE_LOCK, STAGE
STATUS_UPDATE_MASK = 0x3C


@dataclass
class StatusEvent:
    """The update of one dump as CH_STATUS and CHANGE show it."""

    channel: int
    sample: int
    generation: int
    cycle: int
    status: int
    change: bool

    @property
    def change_cycle(self) -> int:
        return self.cycle + CHANGE_DELAY


def status_bits(fields: dict) -> int:
    """The CH_STATUS bits of an update, from its dump record."""
    return (fields["SIGNAL_LOST"] << 5 | fields["FREQ_LOCK"] << 4 | fields["PHASE_LOCK"] << 3
            | fields["STAGE"] << 2)


def status_events(epoch, records) -> list:
    """Status events of the dumps in records, in the order the processor takes them.

    Only dumps are scheduled, so the cycles are exact while no STOPPED entry
    meets the queue; a caller checks only dumps clear of every stop.
    """
    sweeps = epoch.ingress.processing_sweeps()
    first = epoch.samples[0][1] if epoch.samples else 0
    dumps = []
    for record in records:
        if record["KIND"] != KIND_DUMP:
            continue
        index = (record["DUMP_SAMPLE"] - first) & 0xFFFFFFFF
        if index >= len(sweeps) or sweeps[index] is None:
            continue
        dumps.append((sweeps[index] + record["CHANNEL"], record))
    dumps.sort(key=lambda item: item[0])

    # A run starts with stage 0 and no lost flag
    previous = {}
    events = []
    free = None
    for channel_cycle, record in dumps:
        take = channel_cycle + TAKE_DELAY
        if free is not None:
            take = max(take, free)
        cycle = take + STATUS_DELAY
        free = cycle + 1
        key = (record["CHANNEL"], record["GENERATION"])
        stage, lost = previous.get(key, (0, 0))
        previous[key] = (record["STAGE"], record["SIGNAL_LOST"])
        events.append(StatusEvent(record["CHANNEL"], record["DUMP_SAMPLE"], record["GENERATION"],
                                  cycle, status_bits(record),
                                  (record["STAGE"], record["SIGNAL_LOST"]) != (stage, lost)))
    return events


def status_before(events, event) -> int:
    """CH_STATUS update bits of the event's channel in the cycle before it."""
    earlier = [other for other in events
               if other.channel == event.channel and other.cycle < event.cycle]
    return earlier[-1].status if earlier else 0
