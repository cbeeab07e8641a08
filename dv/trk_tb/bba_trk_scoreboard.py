# =============================================================================
# bba_trk_scoreboard.py : record framing and per-channel record matching
# =============================================================================

from collections import defaultdict

START_CODE = 0xBBA7
KIND_DUMP = 0
KIND_STOPPED = 1
DUMP_BEATS = 10
STOPPED_BEATS = 2

# Bits that carry DROPS, which the model leaves at zero
DUMP_DROPS_BEAT, DUMP_DROPS_SHIFT = 7, 16
STOPPED_DROPS_BEAT, STOPPED_DROPS_SHIFT = 1, 32

# =============================================================================
# Beat tables
# =============================================================================
# (field, beat, low bit, width, signed)
HEADER_FIELDS = (
    ("start_code", 0, 48, 16, False),
    ("beats", 0, 44, 4, False),
    ("kind", 0, 40, 4, False),
    ("header_reserved", 0, 37, 3, False),
    ("channel", 0, 32, 5, False),
    ("sequence", 0, 24, 8, False),
    ("generation", 0, 16, 8, False),
    ("tag", 0, 0, 16, False),
)
DUMP_FIELDS = HEADER_FIELDS + (
    ("dump_sample", 1, 0, 32, False),
    ("epoch", 1, 32, 32, False),
    ("ie", 2, 0, 32, True),
    ("qe", 2, 32, 32, True),
    ("ip", 3, 0, 32, True),
    ("qp", 3, 32, 32, True),
    ("il", 4, 0, 32, True),
    ("ql", 4, 32, 32, True),
    ("pll", 5, 0, 16, True),
    ("fll", 5, 16, 16, True),
    ("dll", 5, 32, 16, True),
    ("sat_e", 5, 48, 1, False),
    ("sat_p", 5, 49, 1, False),
    ("sat_l", 5, 50, 1, False),
    ("sample_lost", 5, 51, 1, False),
    ("stage", 5, 52, 1, False),
    ("phase_lock", 5, 53, 1, False),
    ("freq_lock", 5, 54, 1, False),
    ("signal_lost", 5, 55, 1, False),
    ("fll_valid", 5, 56, 1, False),
    ("carrier_open", 5, 57, 1, False),
    ("code_open", 5, 58, 1, False),
    ("n", 5, 59, 5, False),
    ("lock_diff", 6, 0, 32, True),
    ("lock_power", 6, 32, 32, False),
    ("lock_freq", 7, 0, 16, False),
    ("drops", 7, 16, 8, False),
    ("sec_index", 7, 24, 5, False),
    ("beat7_reserved", 7, 29, 3, False),
    ("code_loop", 7, 32, 32, True),
    ("carrier_phase", 8, 0, 32, False),
    ("carrier_cycles", 8, 32, 32, False),
    ("code_frac", 9, 0, 32, False),
    ("carrier_loop", 9, 32, 32, True),
)
STOPPED_FIELDS = HEADER_FIELDS + (
    ("stop_sample", 1, 0, 32, False),
    ("drops", 1, 32, 8, False),
    ("beat1_reserved", 1, 40, 24, False),
)


def parse_record(beats) -> dict:
    """Fields of a record by the beat tables, or the header alone if it is malformed."""
    header = {name: (int(beats[beat]) >> low) & ((1 << width) - 1)
              for name, beat, low, width, _ in HEADER_FIELDS} if beats else {}
    kind = header.get("kind")
    table = {KIND_DUMP: (DUMP_FIELDS, DUMP_BEATS),
             KIND_STOPPED: (STOPPED_FIELDS, STOPPED_BEATS)}.get(kind)
    if table is None or len(beats) != table[1]:
        return header
    fields = {}
    for name, beat, low, width, is_signed in table[0]:
        value = (int(beats[beat]) >> low) & ((1 << width) - 1)
        if is_signed and value >> (width - 1):
            value -= 1 << width
        fields[name] = value
    return fields


def without_drops(beats) -> list:
    """Beats with the DROPS field cleared, as the model writes them."""
    beats = [int(beat) for beat in beats]
    if len(beats) == DUMP_BEATS:
        beats[DUMP_DROPS_BEAT] &= ~(0xFF << DUMP_DROPS_SHIFT)
    elif len(beats) == STOPPED_BEATS:
        beats[STOPPED_DROPS_BEAT] &= ~(0xFF << STOPPED_DROPS_SHIFT)
    return beats


class Scoreboard:
    """Collects every mismatch of a test and fails it once at the end."""

    def __init__(self, log, limit: int = 12):
        self.log = log
        self.limit = limit
        self.errors = []
        self.checks = 0

    def expect(self, condition: bool, message: str) -> bool:
        self.checks += 1
        if not condition:
            self.errors.append(message)
            if len(self.errors) <= 4 * self.limit:
                self.log.error(message)
        return bool(condition)

    def finish(self):
        self.log.info(f"{self.checks} checks, {len(self.errors)} mismatches")
        if not self.checks:
            raise AssertionError("the test made no check")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # =========================================================================
    # Framing
    # =========================================================================
    def frame(self, beats, channel_count: int, name: str = "stream", cut_allowed: bool = False):
        """Split beats into records at TLAST and check each record's framing.

        A record cut off by a reset leaves beats without TLAST at the end,
        which only cut_allowed accepts. Returns (records, cut beats).
        """
        records, current = [], []
        for beat in beats:
            current.append(beat)
            if beat.last:
                records.append(current)
                current = []
        if current:
            self.expect(cut_allowed, f"{name}: {len(current)} beats after the last TLAST")
        good = []
        for index, record in enumerate(records):
            data = [beat.data for beat in record]
            fields = parse_record(data)
            label = f"{name} record {index} at cycle {record[0].cycle}"
            if not self.expect(fields.get("start_code") == START_CODE,
                               f"{label}: start code 0x{fields.get('start_code', 0):04x}"):
                continue
            kind = fields["kind"]
            length = {KIND_DUMP: DUMP_BEATS, KIND_STOPPED: STOPPED_BEATS}.get(kind)
            if not self.expect(length is not None, f"{label}: KIND {kind}"):
                continue
            self.expect(fields["beats"] == length and len(data) == length,
                        f"{label}: BEATS {fields['beats']}, {len(data)} beats up to TLAST, "
                        f"{length} expected")
            self.expect(fields["channel"] < channel_count,
                        f"{label}: CHANNEL {fields['channel']} not built")
            if len(data) == length:
                good.append({"beats": data, "fields": fields, "cycle": record[-1].cycle})
        return good, current

    # =========================================================================
    # Records against the model
    # =========================================================================
    def match(self, seen_records, model_records, complete: bool = True, name: str = "records"):
        """Match each channel's records in order against the model's.

        A record with DROPS = k follows exactly k of the model's records that
        never arrived. With complete, every model record is matched or
        counted as dropped; otherwise the ones after a channel's last seen
        record may still be in flight.
        """
        seen_by_channel = defaultdict(list)
        for record in seen_records:
            seen_by_channel[record["fields"]["channel"]].append(record)
        model_by_channel = defaultdict(list)
        for record in model_records:
            beats = [int(beat) for beat in record["beats"]]
            model_by_channel[parse_record(beats)["channel"]].append(beats)

        summary = {"matched": 0, "dropped": 0, "unmatched": 0}
        for channel in sorted(set(seen_by_channel) | set(model_by_channel)):
            expected = model_by_channel[channel]
            position = 0
            for index, record in enumerate(seen_by_channel[channel]):
                fields = record["fields"]
                label = f"{name}: channel {channel} record {index} (SEQUENCE {fields['sequence']})"
                drops = fields.get("drops", 0)
                position += drops
                summary["dropped"] += drops
                if not self.expect(position < len(expected),
                                   f"{label}: DROPS {drops}, and the model has only "
                                   f"{len(expected)} records"):
                    break
                self.compare(without_drops(record["beats"]), expected[position], label)
                summary["matched"] += 1
                position += 1
            left = len(expected) - position
            summary["unmatched"] += left
            if complete:
                self.expect(left == 0, f"{name}: channel {channel}: {left} model records "
                            f"neither seen nor counted as dropped")
        return summary

    def compare(self, seen, expected, label: str) -> bool:
        same = len(seen) == len(expected) and all(a == b for a, b in zip(seen, expected))
        if self.expect(same, f"{label}: differs from the model"):
            return True
        if len(self.errors) > self.limit:
            return False
        seen_fields = parse_record(seen)
        expected_fields = parse_record(expected)
        for key in expected_fields:
            if seen_fields.get(key) != expected_fields[key]:
                self.log.error(f"{label} field {key}: seen {seen_fields.get(key)}, "
                               f"expected {expected_fields[key]}")
        self.log.error(f"{label} seen     {[f'{beat:016x}' for beat in seen]}")
        self.log.error(f"{label} expected {[f'{beat:016x}' for beat in expected]}")
        return False
