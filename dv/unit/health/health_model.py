"""Transaction-level model of the health manager, from the design and interface specifications."""

POISON = 1 << 31
SUMMARY_MAGIC = 0xD5F1
LEVELS = 3
SLOTS_PER_PAGE = 4
COUNT_MAX = 0xFFFF

# die_result_e
OK, PROGRAM_FAIL, ERASE_FAIL, UNCORRECTABLE, ERASED = range(5)

# lost-slot outcomes
POISONED, STALE, NO_RECORD, UNREADABLE = range(4)

# context units
UNIT_FRONTEND, UNIT_ALLOC, UNIT_GC, UNIT_HEALTH, UNIT_CKPT, UNIT_MOUNT = range(6)

CONTROL_RETIRE = 2


def ppa(die, plane, block, page, slot):
    return (die << 25) | (plane << 23) | (block << 13) | (page << 2) | slot


def ppa_fields(value):
    return ((value >> 25) & 0x3F, (value >> 23) & 0x3, (value >> 13) & 0x3FF, (value >> 2) & 0x7FF,
            value & 0x3)


def block_index(block, die, plane):
    """Index j of a block in the bad-block table and the read counts."""
    return block * 256 + die * 4 + plane


def bad_bit_address(base, block, die, plane):
    j = block_index(block, die, plane)
    return base + 16 * (j // 128), j % 128


def count_address(base, block, die, plane):
    """Word address and 16-bit lane of a block's read count."""
    byte = base + 2 * block_index(block, die, plane)
    return byte - byte % 16, (byte % 16) // 2


def summary_positions(good_planes):
    """(plane, level, slot) of summary slots 0, 1, ... of a die word line, highest good position first."""
    positions = []
    for plane in sorted(good_planes, reverse=True):
        for level in (2, 1, 0):
            for slot in (3, 2, 1, 0):
                positions.append((plane, level, slot))
    return positions


class Counts:
    """Per-block read counts with the refresh rule: a read that takes a count from below READ_DISTURB to
    READ_DISTURB or more queues its superblock, and an erase restarts the count at 0."""

    def __init__(self, threshold):
        self.threshold = threshold
        self.values = {}
        self.crossed = []

    def load(self, key, value):
        self.values[key] = value

    def read(self, key):
        before = self.values.get(key, 0)
        after = min(COUNT_MAX, before + 1)
        self.values[key] = after
        if before < self.threshold <= after:
            self.crossed.append(key[0])

    def erase(self, key):
        self.values[key] = 0


class Refreshes:
    """One request per superblock between its erases."""

    def __init__(self):
        self.pending = set()
        self.requested = []

    def want(self, sb):
        if sb not in self.pending:
            self.pending.add(sb)
            self.requested.append(sb)

    def erased(self, sb):
        self.pending.discard(sb)


def retire(bad_words, base, fail, planes_used, write=True):
    """Bad-block bits and RETIRE records of one failure report, lowest plane first. Planes past the geometry
    are ignored, and with write False the bad-block word is left as it was."""
    die, sb, planes = fail["die"], fail["sb"], fail["planes"]
    records = []
    for plane in range(planes_used):
        if planes >> plane & 1:
            address, bit = bad_bit_address(base, sb, die, plane)
            if write:
                bad_words[address] = bad_words.get(address, 0) | (1 << bit)
            records.append({"sb": sb, "die": die, "plane": plane})
    return records


def lost_outcome(victim, good_planes, summaries, map_entries, bbt_readable=True, summary_readable=None):
    """Outcome of an uncorrectable GC read of `victim`.

    summaries maps (plane, level, slot) to (result, header, records) for the victim's die word line, where
    header is a dict of summary_header_t fields and records a list of map_record_t dicts.
    summary_readable optionally marks summary indexes whose DRAM read returns an error.
    Returns (outcome, lba) and applies a successful poison to map_entries.
    """
    die, plane, block, page, slot = ppa_fields(victim)
    wl = page // 3
    if not bbt_readable or not good_planes:
        return UNREADABLE, None
    positions = summary_positions(good_planes)
    total = None
    for index, position in enumerate(positions):
        result, header, records = summaries.get(position, (ERASED, None, []))
        if result != OK or header is None:
            return UNREADABLE, None
        if summary_readable is not None and index in summary_readable:
            return UNREADABLE, None
        if (header["magic"] != SUMMARY_MAGIC or header["sb"] != block or header["wl"] != wl
                or header["die"] != die or header["summary_index"] != index):
            return UNREADABLE, None
        if total is None:
            total = header["summaries"]
        for record in records[:header["records"]]:
            if not record["control"] and record["desired"] == victim:
                lba = record["lba"]
                if map_entries.get(lba, 0) == victim:
                    map_entries[lba] = POISON | victim
                    return POISONED, lba
                return STALE, lba
        if index + 1 >= total:
            break
    return NO_RECORD, None
