from dataclasses import dataclass, field

from .formats import (
    ENTRY_POISON,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    STATUS_UNWRITTEN,
    Ppa,
    entry_poisoned,
)

RECORDS_PER_SUMMARY = 255
SEQ_MODULUS = 1 << 32


class ModelError(AssertionError):
    pass


def seq_newer(a, b):
    return 0 < (a - b) % SEQ_MODULUS < 1 << 31


@dataclass(frozen=True)
class Geometry:
    dies: int
    planes: int
    sbs: int
    wls: int
    lbas: int

    @classmethod
    def full(cls):
        return cls(64, 4, 1024, 682, 1_875_000_000)

    @property
    def dwl_slots(self):
        return 12 * self.planes

    @property
    def capacity(self):
        """Nominal superblock capacity C with every plane good."""
        return 12 * self.planes * self.dies * self.wls

    def check(self):
        problems = []
        if not 1 <= self.dies <= 64:
            problems.append("NUM_DIES outside 1 to 64")
        if not 1 <= self.planes <= 4:
            problems.append("NUM_PLANES outside 1 to 4")
        if not 16 <= self.sbs <= 1024:
            problems.append("NUM_SBS outside 16 to 1,024")
        if not 4 <= self.wls <= 682:
            problems.append("NUM_WLS outside 4 to 682")
        if not 16 <= self.lbas <= 1_875_000_000:
            problems.append("NUM_LBAS outside 16 to 1,875,000,000")
        if self.lbas * 100 > 93 * (self.sbs - 2) * self.capacity:
            problems.append("NUM_LBAS leaves less than 7% overprovisioning")
        return problems


# allocation rules


def member_positions(member_planes):
    """Positions k of a die word line on member planes, increasing."""
    return [12 * plane + offset for plane in range(4) if member_planes >> plane & 1 for offset in range(12)]


def summaries_needed(records):
    return max(1, -(-records // RECORDS_PER_SUMMARY))


def can_take_data(data, records, slots):
    return (data + 1) + summaries_needed(records + 1) <= slots


def can_take_record(data, records, slots):
    return data + summaries_needed(records + 1) <= slots


def bucket(count, capacity):
    return min(63, 64 * count // capacity)


def bucket_thresholds(capacity):
    return [-(-b * capacity // 64) for b in range(1, 64)]


def weight(b):
    return (2 * 65536 * (127 - 2 * b) + (129 + 2 * b)) // (2 * (129 + 2 * b))


def pacing_grant(victim_capacity, count, free, gc_start):
    margin = (gc_start - free) * (victim_capacity >> 6) if free < gc_start else 0
    return max(0, victim_capacity - (count + (count >> 3)) - margin)


@dataclass
class DieWordLine:
    """Slot assignment inside one die word line: data from the low positions, summaries from the top."""

    positions: list
    data: list = field(default_factory=list)
    records: int = 0
    padded: bool = False

    @property
    def slots(self):
        return len(self.positions)

    def take_data(self):
        if self.padded or not can_take_data(len(self.data), self.records, self.slots):
            return None
        position = self.positions[len(self.data)]
        self.data.append(position)
        self.records += 1
        return position

    def take_record(self):
        if self.padded or not can_take_record(len(self.data), self.records, self.slots):
            return False
        self.records += 1
        return True

    @property
    def full(self):
        return self.padded or not (
            can_take_data(len(self.data), self.records, self.slots)
            or can_take_record(len(self.data), self.records, self.slots)
        )

    @property
    def summary_positions(self):
        return self.positions[::-1][: summaries_needed(self.records)]

    @property
    def padding_positions(self):
        used = set(self.data) | set(self.summary_positions)
        return [position for position in self.positions if position not in used]


def stream_order(members, wls):
    """Die word lines of a superblock in stream order: word line by word line, dies in increasing order."""
    order = []
    for wl in range(wls):
        for die in sorted(members):
            if members[die]:
                order.append((wl, die))
    return order


def open_record_wordline(wls):
    """The OPEN records of the successor go to the first die word line of word line W-2."""
    return wls - 2


# host-visible state


@dataclass(eq=False)
class Version:
    kind: str
    tag: int | None
    order: int
    completed: int | None = None
    durable: bool = False
    lost: str | None = None
    dram_poison: bool = False
    first_seq: int | None = None
    max_seq: int | None = None
    outcomes: frozenset | None = None

    def read_outcomes(self):
        if self.outcomes is not None:
            return set(self.outcomes)
        if self.kind == "trim":
            allowed = {(STATUS_UNWRITTEN, None)}
        elif self.kind == "poison":
            allowed = {(STATUS_POISONED, None)}
        else:
            allowed = {(STATUS_OK, self.tag)}
            if self.lost:
                allowed |= {(STATUS_UNCORRECTABLE, None), (STATUS_POISONED, None)}
                if self.lost == "sticky":
                    allowed.discard((STATUS_OK, self.tag))
        if self.dram_poison:
            allowed.add((STATUS_POISONED, None))
        return allowed

    def entry_outcomes(self):
        """What the map entry may hold at a quiet point: 'unmapped', 'poisoned' or ('data', tag)."""
        allowed = set()
        for status, tag in self.read_outcomes():
            if status == STATUS_UNWRITTEN:
                allowed.add("unmapped")
            elif status == STATUS_POISONED or status == STATUS_UNCORRECTABLE:
                allowed.add("poisoned")
            else:
                allowed.add(("data", tag))
        if self.lost == "transient":
            allowed.add(("data", self.tag))
        return allowed


NEVER_WRITTEN = Version("trim", None, -1, durable=True)


@dataclass
class FlushToken:
    cycle: int
    covered: list


class ReferenceModel:
    """Transaction-level model of what the host may observe and what DRAM and NAND must hold."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.history = {}
        self.order = 0
        self.errors = []
        self.pending_completion = []
        self.host_blocks_written = 0

    def fail(self, message):
        self.errors.append(message)
        raise ModelError(message)

    def current(self, lba):
        history = self.history.get(lba)
        return history[-1] if history else NEVER_WRITTEN

    def _append(self, lba, version):
        history = self.history.setdefault(lba, [])
        history.append(version)
        self._prune(history)

    @staticmethod
    def _prune(history):
        # versions older than the newest durable one can never be observed again
        for index in range(len(history) - 1, 0, -1):
            if history[index].durable:
                del history[:index]
                return

    # host commands, applied in acceptance order
    def accept_write(self, lba, tags):
        self.order += 1
        versions = []
        for offset, tag in enumerate(tags):
            version = Version("write", tag, self.order)
            self._append(lba + offset, version)
            versions.append(version)
        self.host_blocks_written += len(tags)
        return versions

    def accept_trim(self, lba, count):
        self.order += 1
        versions = []
        for offset in range(count):
            version = Version("trim", None, self.order)
            self._append(lba + offset, version)
            versions.append(version)
        return versions

    def accept_read(self, lba, count):
        self.order += 1
        return [self.current(lba + offset) for offset in range(count)]

    def complete(self, versions, cycle):
        for version in versions:
            version.completed = cycle

    def accept_flush(self, cycle):
        covered = [
            version
            for history in self.history.values()
            for version in history
            if version.completed is not None and version.completed <= cycle and not version.durable
        ]
        return FlushToken(cycle, covered)

    def flush_done(self, token):
        for version in token.covered:
            version.durable = True
        for history in self.history.values():
            self._prune(history)

    # media and DRAM events
    def media_loss(self, lba, tag, sticky):
        for version in self.history.get(lba, []):
            if version.kind == "write" and version.tag == tag:
                if version.lost != "sticky":
                    version.lost = "sticky" if sticky else "transient"

    def dram_poison(self, lbas):
        """A map fill with an error response poisons the entries of the failing beat."""
        for lba in lbas:
            if lba >= self.geometry.lbas:
                continue
            history = self.history.setdefault(lba, [])
            if history:
                history[-1].dram_poison = True
            else:
                history.append(Version("trim", None, 0, durable=True, dram_poison=True))

    def observe_data_slot(self, lba, tag, seq):
        """A program slot beat maps LBA to data with this sequence; a stale copy must never be newer."""
        history = self.history.get(lba, [])
        index = next((i for i, version in enumerate(history) if version.kind == "write" and version.tag == tag), None)
        if index is None:
            return
        version = history[index]
        if version.first_seq is None:
            version.first_seq = seq
        if version.max_seq is None or seq_newer(seq, version.max_seq):
            version.max_seq = seq
        for newer in history[index + 1 :]:
            if newer.first_seq is not None and seq_newer(seq, newer.first_seq):
                self.fail(
                    f"LBA {lba:#x}: data tag {tag:#x} mapped again with sequence {seq:#x}, after the newer "
                    f"write of tag {newer.tag:#x} took sequence {newer.first_seq:#x}"
                )
        for older in history[:index]:
            if older.max_seq is not None and seq_newer(older.max_seq, seq):
                self.fail(
                    f"LBA {lba:#x}: older tag {older.tag:#x} holds sequence {older.max_seq:#x}, newer than "
                    f"sequence {seq:#x} of tag {tag:#x}"
                )

    # power cut
    def power_cut(self):
        """Every LBA may read its newest durable outcome or that of any later accepted write or trim."""
        for lba, history in self.history.items():
            start = max((i for i, version in enumerate(history) if version.durable), default=None)
            candidates = history[start:] if start is not None else [NEVER_WRITTEN] + history
            outcomes = set()
            for version in candidates:
                outcomes |= version.read_outcomes()
                if version.kind == "write":
                    outcomes.add((STATUS_UNCORRECTABLE, None))
                    outcomes.add((STATUS_POISONED, None))
            self.history[lba] = [Version("uncertain", None, 0, durable=True, outcomes=frozenset(outcomes))]

    def settle(self, lba, status, tag):
        """The first read after a cut fixes the outcome of an uncertain LBA."""
        version = self.current(lba)
        if version.kind == "uncertain":
            version.outcomes = frozenset({(status, tag)})

    # checks
    def check_result(self, version, status, tag, where):
        allowed = version.read_outcomes()
        if (status, tag if status == STATUS_OK else None) not in allowed:
            shown = ", ".join(sorted(f"{s}/{t if t is None else hex(t)}" for s, t in allowed))
            got = f"{status}/{tag if tag is None else hex(tag)}"
            self.fail(f"{where}: read gave {got}, expected one of {shown}")

    def check_invariants(self, entries, bitmap, slot_content, counts=None, lbas=None):
        """entries: LBA -> map entry; bitmap: set of bit indices; slot_content(ppa) -> (data, oob_lba, oob_seq) or None."""
        problems = []
        owners = {}
        lbas = range(self.geometry.lbas) if lbas is None else lbas
        for lba in lbas:
            entry = entries[lba]
            version = self.current(lba)
            allowed = version.entry_outcomes()
            if entry == 0:
                if "unmapped" not in allowed:
                    problems.append(f"LBA {lba:#x} is unmapped, expected {sorted(map(str, allowed))}")
                continue
            if entry_poisoned(entry):
                if "poisoned" not in allowed:
                    problems.append(f"LBA {lba:#x} is poisoned, expected {sorted(map(str, allowed))}")
                continue
            ppa = Ppa.unpack(entry)
            if ppa.die >= self.geometry.dies or ppa.plane >= self.geometry.planes or ppa.block < 2:
                problems.append(f"LBA {lba:#x} maps to {ppa}, outside the data superblocks")
                continue
            if ppa in owners:
                problems.append(f"LBA {lba:#x} and LBA {owners[ppa]:#x} map to one slot {ppa}")
            owners[ppa] = lba
            if ppa.bitmap_index not in bitmap:
                problems.append(f"LBA {lba:#x} maps to {ppa}, whose bitmap bit is clear")
            content = slot_content(ppa)
            if content is None or content[0] is None:
                problems.append(f"LBA {lba:#x} maps to {ppa}, which holds no data")
                continue
            data, oob_lba, _ = content
            if oob_lba != lba:
                problems.append(f"LBA {lba:#x} maps to {ppa}, whose out-of-band LBA is {oob_lba:#x}")
            if ("data", data.tag) not in allowed:
                problems.append(f"LBA {lba:#x} maps to {ppa} holding tag {data.tag}, expected {sorted(map(str, allowed))}")
        population = {}
        for index in bitmap:
            ppa = Ppa.from_bitmap_index(index)
            population[ppa.block] = population.get(ppa.block, 0) + 1
            if ppa in owners:
                continue
            content = slot_content(ppa)
            if content is not None and content[0] is not None and content[1] in entries:
                data, oob_lba, _ = content
                orphan = any(
                    version.dram_poison and version.tag == data.tag for version in self.history.get(oob_lba, [])
                )
                if orphan and entry_poisoned(entries[oob_lba]):
                    continue
            problems.append(f"bitmap bit of {ppa} is set but no mapped LBA or known orphan holds it")
        if counts is not None:
            for sb in range(self.geometry.sbs):
                if counts.get(sb, 0) != population.get(sb, 0):
                    problems.append(
                        f"superblock {sb} count is {counts.get(sb, 0)}, bitmap holds {population.get(sb, 0)} set bits"
                    )
        return problems


def entry_word(ppa, poison=False):
    return ppa.pack() | (ENTRY_POISON if poison else 0)

