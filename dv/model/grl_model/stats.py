"""Statistics registers and the job events that update them."""

COUNTER_MAX = (1 << 32) - 1
STATUS_NUM = 10
BINS = 16
PAGE_TYPES = 4
REGIONS = 8
REGIONS_WIDEST = 16
WIDEST = 15

ADDR_CTRL = 0x400
SCALARS = ("jobs", "senses", "corrected", "check_pass", "check_fail")
ADDR_SCALAR = 0x404
ADDR_STATUS = 0x440
ADDR_W0_HIST = 0x480
ADDR_HARD_ITER = 0x4C0
ADDR_SOFT_ITER = 0x500
ADDR_REGION = 0x600
ADDR_REGION_WIDEST = 0x700


def _bin(value):
    return min(value, BINS - 1)


def suggested_offset(center, step, regions, senses=None):
    """Offset after the weakest regions, {h = 1, a = 0} against {h = 0, a = 0}."""
    below = regions[8] if senses == WIDEST else regions[4]
    if below > regions[0]:
        return (center + step) & 0xFF
    if below < regions[0]:
        return (center - step) & 0xFF
    return center & 0xFF


def region_word_index(senses, r):
    """Region index e of the count r = 4h + a (a = 0..3) of STATS_REGION words 0 to 3."""
    return 8 * (r // 4) + r % 4 if senses == WIDEST else r


def widest_word_index(r):
    """Region index e of the count r = 4h + a - 4 (a = 4..7) of STATS_REGION_WIDEST."""
    return 8 * (r // 4) + 4 + r % 4


class Stats:
    def __init__(self, streams, enterprise=None):
        self.streams = streams
        # the enterprise build is the one with two streams
        self.enterprise = streams > 1 if enterprise is None else bool(enterprise)
        self.live = self._zero()
        self.snap = self._zero()
        self.groups = [[] for _ in range(streams)]
        self.current = [dict(center=0, step=0) for _ in range(streams)]
        self.error_seen = [False] * streams

    def _zero(self):
        return {
            "scalars": dict.fromkeys(SCALARS, 0),
            "status": [0] * STATUS_NUM,
            "w0": [0] * BINS,
            "hard_iter": [0] * BINS,
            "soft_iter": [0] * BINS,
            "records": [[None] * PAGE_TYPES for _ in range(self.streams)],
        }

    def _add(self, table, key, amount=1):
        table[key] = min(table[key] + amount, COUNTER_MAX)

    # events
    def completion(self, status, senses, corrected):
        scalars = self.live["scalars"]
        self._add(scalars, "jobs")
        self._add(scalars, "senses", senses)
        self._add(scalars, "corrected", corrected)
        if status < STATUS_NUM:
            self._add(self.live["status"], status)

    def decode(self, is_soft, discarded, initial_weight, iterations):
        if discarded:
            return
        if is_soft:
            self._add(self.live["soft_iter"], _bin(iterations))
        else:
            self._add(self.live["w0"], _bin(initial_weight >> 7))
            self._add(self.live["hard_iter"], _bin(iterations))

    def check(self, passed):
        self._add(self.live["scalars"], "check_pass" if passed else "check_fail")

    def sense_request(self, stream, is_soft, page_type, voffset, position, group_size):
        current = self.current[stream]
        if position == 0:
            current["center"] = voffset & 0xFF
        if position == 1:
            current["step"] = (voffset - current["center"]) & 0xFF
        if position == group_size - 1:
            self.groups[stream].append((is_soft, page_type, current["center"], current["step"],
                                        group_size))

    def sense_done(self, stream, group_last, error, regions):
        """End of a sense. `regions` holds 8 or 16 counts; 8 are taken as the first 8 of 16."""
        if not group_last:
            self.error_seen[stream] |= bool(error)
            return
        is_soft, page_type, center, step, senses = self.groups[stream].pop(0)
        if is_soft and not self.error_seen[stream] and not error:
            counts = list(regions) + [0] * (REGIONS_WIDEST - len(regions))
            self.live["records"][stream][page_type] = (
                counts, suggested_offset(center, step, counts, senses), senses)
        self.error_seen[stream] = False

    # registers
    def control(self, snapshot, clear):
        if snapshot:
            self.snap = {key: (dict(value) if isinstance(value, dict) else
                               [list(row) for row in value] if key == "records" else list(value))
                         for key, value in self.live.items()}
        if clear:
            self.live = self._zero()

    def read(self, addr):
        """(value, refused) of a register read."""
        snap = self.snap
        if addr == ADDR_CTRL:
            return 0, False
        for base, count, getter in (
                (ADDR_SCALAR, len(SCALARS), lambda i: snap["scalars"][SCALARS[i]]),
                (ADDR_STATUS, STATUS_NUM, lambda i: snap["status"][i]),
                (ADDR_W0_HIST, BINS, lambda i: snap["w0"][i]),
                (ADDR_HARD_ITER, BINS, lambda i: snap["hard_iter"][i]),
                (ADDR_SOFT_ITER, BINS, lambda i: snap["soft_iter"][i])):
            if base <= addr < base + 4 * count and addr % 4 == 0:
                return getter((addr - base) // 4), False
        if ADDR_REGION <= addr < ADDR_REGION + 0x80 * self.streams and addr % 4 == 0:
            stream = (addr - ADDR_REGION) >> 7
            page = (addr >> 5) & 3
            word = (addr >> 2) & 7
            if word > 4:
                return 0, True
            record = snap["records"][stream][page]
            if record is None:
                return 0, False
            regions, offset, senses = record
            if word == 4:
                count = senses << 12 if self.enterprise else 0
                return offset | (1 << 8) | count, False
            low, high = (region_word_index(senses, 2 * word + i) for i in (0, 1))
            return regions[low] | (regions[high] << 16), False
        if (self.enterprise and ADDR_REGION_WIDEST <= addr < ADDR_REGION_WIDEST + 0x40 * self.streams
                and addr % 4 == 0):
            stream = (addr - ADDR_REGION_WIDEST) >> 6
            page = (addr >> 4) & 3
            word = (addr >> 2) & 3
            record = snap["records"][stream][page]
            if record is None or record[2] != WIDEST:
                return 0, False
            low, high = (widest_word_index(2 * word + i) for i in (0, 1))
            return record[0][low] | (record[0][high] << 16), False
        return 0, True

    def write(self, addr, value):
        """True when the write is refused: every statistics register but the control is read-only."""
        if addr == ADDR_CTRL:
            self.control(bool(value & 1), bool(value & 2))
            return False
        return True
