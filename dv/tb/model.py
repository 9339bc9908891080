import random
from dataclasses import dataclass, field

from .formats import (
    CONTROL_RECORD,
    DIE_ERASED,
    DIE_OK,
    ENTRY_POISON,
    POSITION,
    ROOT_HEADER,
    ROOT_MAGIC,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    STATUS_UNWRITTEN,
    Ppa,
    entry_poisoned,
    position_ppa,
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
    first_seq: int | None = None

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
        self.version_listeners = []
        self.relocations = []
        self.uncopied = {}

    def fail(self, message):
        self.errors.append(message)
        raise ModelError(message)

    def current(self, lba):
        history = self.history.get(lba)
        return history[-1] if history else NEVER_WRITTEN

    def _append(self, lba, version):
        history = self.history.setdefault(lba, [])
        history.append(version)
        for relocation in self.uncopied.values():
            if relocation["lba"] == lba:
                relocation["newer"].append(version)
        for listener in self.version_listeners:
            listener(lba, version)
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

    # relocation compare-and-swaps
    def relocation_read(self, lba, tag, handle, cycle):
        """A GC read returned the slot of (lba, tag) into a buffer, and its compare-and-swap follows."""
        history = self.history.get(lba, [])
        own = next((index for index in range(len(history) - 1, -1, -1) if history[index].kind == "write" and history[index].tag == tag), None)
        newer = list(history if own is None else history[own + 1 :])
        relocation = {"lba": lba, "read": cycle, "newer": newer}
        self.relocations.append(relocation)
        self.uncopied[handle] = relocation

    def relocation_copy(self, handle):
        """The GC copy of a read buffer reached the die, so its compare-and-swap was issued before any
        host change of the LBA accepted from now on."""
        self.uncopied.pop(handle, None)

    def relocation_outcomes(self):
        """Counts of the relocation compare-and-swaps that must succeed, must fail, or may do either.

        One fails for certain when a write or trim of its LBA completed before the GC read returned,
        because a write completes only once its map update has returned. One succeeds for certain when
        no host change of its LBA was accepted before its copy reached the die. The others raced a host
        change whose order at the map the ports do not show.
        """
        succeed = fail = either = 0
        for relocation in self.relocations:
            if any(version.completed is not None and version.completed <= relocation["read"] for version in relocation["newer"]):
                fail += 1
            elif not relocation["newer"]:
                succeed += 1
            else:
                either += 1
        return succeed, fail, either

    # media and DRAM events
    def media_loss(self, lba, tag, sticky):
        for version in self.history.get(lba, []):
            if version.kind == "write" and version.tag == tag:
                if version.lost != "sticky":
                    version.lost = "sticky" if sticky else "transient"
            # a cut leaves an uncertain version in place of the write whose slot this is
            elif version.kind == "uncertain" and (STATUS_OK, tag) in version.outcomes:
                outcomes = set(version.outcomes) | {(STATUS_UNCORRECTABLE, None), (STATUS_POISONED, None)}
                if sticky:
                    outcomes.discard((STATUS_OK, tag))
                version.outcomes = frozenset(outcomes)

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
            outcomes = {(status, tag)}
            # the health manager poisons an LBA after an uncorrectable read of it
            if status == STATUS_UNCORRECTABLE:
                outcomes.add((STATUS_POISONED, None))
            version.outcomes = frozenset(outcomes)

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



# write amplification trace run

STREAM_HOT, STREAM_COLD, STREAM_GC = range(3)
STREAM_NAMES = ("hot", "cold", "gc")
ROOT_SUPERBLOCKS = 2
CHECKPOINT_SUPERBLOCK_LIMIT = 4
OPEN_RECORDS = 4
GENERATIONS = 8
BUCKETS = 64


class TraceStall(ModelError):
    pass


@dataclass(frozen=True)
class Policy:
    reserve: int = 2
    gc_start: int = 6
    gc_stop: int = 8
    epoch_closes: int = 8
    checkpoint_opens: int = 64
    seq_span_mark: int = 0x0010_0000


def wa_geometry():
    """The test plan's write amplification geometry, with N giving 7% overprovisioning."""
    dies, planes, sbs, wls = 2, 2, 512, 4
    data_slots = (sbs - ROOT_SUPERBLOCKS) * dies * (12 * planes - 1) * wls
    return Geometry(dies, planes, sbs, wls, data_slots * 100 // 107)


def checkpoint_parts(geometry, fresh=False):
    """Slot counts of the image parts in image order: map, bitmap per superblock, bad blocks, read counts, superblock table."""
    parts = []
    if not fresh:
        parts.append(-(-geometry.lbas // 1024))
        parts += [-(-3 * geometry.wls // 32)] * geometry.sbs
    parts += [-(-geometry.sbs // 128), -(-geometry.sbs // 8), -(-geometry.sbs // 512)]
    return parts


def checkpoint_slots(geometry, fresh=False):
    return sum(checkpoint_parts(geometry, fresh))


def checkpoint_pages(geometry, fresh=False):
    """Pages of a checkpoint image; parts follow one another slot by slot."""
    return -(-checkpoint_slots(geometry, fresh) // 4)


def image_superblocks(geometry, fresh=False):
    """Superblocks that a checkpoint image fills with every plane good."""
    pages_per_sb = 3 * geometry.planes * geometry.dies * geometry.wls
    return -(-checkpoint_pages(geometry, fresh) // pages_per_sb)


def format_superblocks(geometry):
    """Superblocks that format takes with every plane good: the first of each stream and those of its image."""
    return len(STREAM_NAMES) + image_superblocks(geometry, fresh=True)


@dataclass(eq=False)
class TraceSuperblock:
    number: int
    state: str = "FREE"
    count: int = 0
    protected: bool = False
    close_epoch: int = 0
    confirmed_dwls: int = 0
    confirmed_order: int = 0
    bound: int = 0
    list_key: tuple | None = None


@dataclass(eq=False)
class TraceStream:
    index: int
    sb: TraceSuperblock | None = None
    next_dwl: int = 0
    dwl: DieWordLine | None = None
    dwl_index: int = 0
    successor: TraceSuperblock | None = None


@dataclass
class TraceResult:
    host_blocks: int
    slots: dict
    wa: float
    window_wa: float | None
    pool_min: int
    pool_min_window: int | None
    victims: int
    relocations: int
    checkpoints: int
    abandoned_checkpoints: int
    window_slots: dict | None = None
    window_blocks: int | None = None
    window_counts: dict | None = None
    checkpoint_unit: bool = True
    first_gc_block: int | None = None

    def by_source(self, slots=None):
        """Slots grouped as the NAND log shows them: from a handle, from DRAM, or padding."""
        slots = self.window_slots if slots is None else slots
        return {
            "handle": slots["data"] + slots["relocation"],
            "dram": slots["summary"] + slots["checkpoint"],
            "padding": slots["padding"],
        }


class WriteAmplificationRun:
    """Applies the allocation, pacing and victim rules to a host trace, one operation at a time.

    Walks, programs and checkpoints complete at once, and the erase gate timeout is not modelled.
    With checkpoint_unit False the run follows a build without the checkpoint unit: no superblock
    is protected, no checkpoint is written, and a closed superblock is listed once its last program
    is confirmed.
    """

    def __init__(self, geometry, policy=Policy(), checkpoint_unit=True):
        self.geometry = geometry
        self.policy = policy
        self.checkpoint_unit = checkpoint_unit
        self.positions = member_positions((1 << geometry.planes) - 1)
        self.dwl_slots = len(self.positions)
        self.dwls_per_sb = geometry.dies * geometry.wls
        self.sb_capacity = self.dwls_per_sb * self.dwl_slots
        self.nominal_capacity = geometry.capacity
        self.superblocks = [TraceSuperblock(number) for number in range(geometry.sbs)]
        for sb in self.superblocks[:ROOT_SUPERBLOCKS]:
            sb.state = "ROOT"
        self.pool = list(self.superblocks[ROOT_SUPERBLOCKS:])
        self.gate_queue = []
        self.streams = [TraceStream(index) for index in range(3)]
        self.mapping = {}
        self.valid = {sb.number: {} for sb in self.superblocks}
        self.slots = {"data": 0, "relocation": 0, "padding": 0, "summary": 0, "checkpoint": 0}
        self.host_blocks = 0
        self.programs = 0
        self.seq = 1
        self.committed_s0 = 1
        self.epoch = 0
        self.closes_since_epoch = 0
        self.opens_since_checkpoint = 0
        self.lists = {epoch: [dict() for _ in range(BUCKETS)] for epoch in range(1 - GENERATIONS, 1)}
        self.gc_active = False
        self.walking = False
        self.no_victim = False
        self.first_gc_block = None
        self.grant = 0
        self.checkpoint_sbs = []
        self.checkpoints = 0
        self.abandoned_checkpoints = 0
        self.checkpoint_problem = None
        self.abandon_reason = None
        self.confirm_counter = 0
        self.victims = 0
        self.victim_valid = 0
        self.relocations = 0
        self.opened = 0
        self.pool_min = len(self.pool)
        self.window = None
        self.format()

    # free pool
    @property
    def free(self):
        return len(self.pool)

    def may_take(self, stream):
        limit = self.policy.reserve if stream == STREAM_GC else self.policy.reserve + 1
        return self.free > limit

    def take(self):
        sb = self.pool.pop(0)
        if self.free < self.policy.reserve:
            raise ModelError(f"superblock {sb.number} taken with {self.free} left in the free pool, below the reserve")
        self.pool_min = min(self.pool_min, self.free)
        if self.window is not None:
            self.window["pool_min"] = min(self.window["pool_min"], self.free)
        return sb

    def open_superblock(self):
        sb = self.take()
        sb.state = "OPEN"
        sb.protected = self.checkpoint_unit
        sb.count = 0
        sb.confirmed_dwls = 0
        self.opens_since_checkpoint += 1
        self.opened += 1
        return sb

    def format(self):
        for stream in self.streams:
            stream.sb = self.open_superblock()
        self.opens_since_checkpoint = 0
        if self.checkpoint_unit and not self.checkpoint(fresh=True):
            raise TraceStall("format could not commit its checkpoint")

    # die word lines
    def assign(self, stream):
        """Starts the next die word line of the stream; False when a rule holds it back."""
        if stream.next_dwl == self.dwls_per_sb:
            if stream.successor is None:
                raise ModelError(f"{STREAM_NAMES[stream.index]} stream reached the end of superblock {stream.sb.number} without a successor")
            stream.sb = stream.successor
            stream.successor = None
            stream.next_dwl = 0
        open_dwl = stream.next_dwl == open_record_wordline(self.geometry.wls) * self.geometry.dies
        if open_dwl and stream.successor is None:
            if not self.may_take(stream.index):
                return False
        paced = stream.index != STREAM_GC and self.pacing
        if paced and self.grant < self.dwl_slots:
            return False
        if open_dwl and stream.successor is None:
            stream.successor = self.open_superblock()
        if paced:
            self.grant -= self.dwl_slots
        stream.dwl = DieWordLine(self.positions)
        stream.dwl_index = stream.next_dwl
        if open_dwl:
            for _ in range(OPEN_RECORDS):
                if not stream.dwl.take_record():
                    raise ModelError("a die word line has no room for the OPEN records")
        stream.next_dwl += 1
        if stream.next_dwl == self.dwls_per_sb:
            self.close(stream.sb)
        return True

    def take_slot(self, stream):
        while True:
            if stream.dwl is None and not self.assign(stream):
                return None
            position = stream.dwl.take_data()
            if position is not None:
                return (stream.sb.number, stream.dwl_index, position)
            self.program(stream)

    def program(self, stream, padded=False):
        dwl = stream.dwl
        if padded:
            dwl.padded = True
        data = len(dwl.data)
        summaries = summaries_needed(dwl.records)
        self.slots["relocation" if stream.index == STREAM_GC else "data"] += data
        self.slots["summary"] += summaries
        self.slots["padding"] += dwl.slots - data - summaries
        self.programs += 1
        stream.dwl = None
        sb = stream.sb
        sb.confirmed_dwls += 1
        if sb.confirmed_dwls == self.dwls_per_sb:
            self.confirm_counter += 1
            sb.confirmed_order = self.confirm_counter
            if not sb.protected and sb.state == "CLOSED" and sb.count:
                self.enlist(sb, sb.close_epoch)
        self.release_gated()

    def close(self, sb):
        sb.state = "CLOSED"
        sb.close_epoch = self.epoch
        self.closes_since_epoch += 1
        if self.closes_since_epoch >= self.policy.epoch_closes:
            self.closes_since_epoch = 0
            self.advance_epoch()
        if sb.count == 0:
            self.gate(sb)

    # valid counts and the erase gate
    def set_slot(self, slot, lba):
        sb = self.superblocks[slot[0]]
        self.valid[sb.number][slot] = lba
        self.count_change(sb, +1)

    def clear_slot(self, slot):
        sb = self.superblocks[slot[0]]
        del self.valid[sb.number][slot]
        self.count_change(sb, -1)

    def count_change(self, sb, delta):
        sb.count += delta
        if sb.list_key is not None:
            epoch, old = sb.list_key
            if not sb.count:
                self.unlist(sb)
            elif bucket(sb.count, self.nominal_capacity) != old:
                self.unlist(sb)
                self.enlist(sb, epoch)
        if sb.count == 0 and sb.state == "CLOSED":
            self.gate(sb)

    def gate(self, sb):
        if sb.list_key is not None:
            self.unlist(sb)
        sb.state = "GATED"
        if not sb.protected:
            self.queue_gate(sb)
        self.release_gated()

    def queue_gate(self, sb):
        sb.bound = self.seq
        self.gate_queue.append(sb)

    @property
    def durable_seq(self):
        """The lowest sequence number whose record is not yet programmed."""
        held = [stream.dwl.first_seq for stream in self.streams if stream.dwl is not None and stream.dwl.first_seq is not None]
        return min(held, default=self.seq)

    def note_record(self, stream):
        if stream.dwl.first_seq is None:
            stream.dwl.first_seq = self.seq

    def release_gated(self):
        # only the head of the gate queue is examined, and its bound covers every clearing record
        while self.gate_queue and self.durable_seq >= self.gate_queue[0].bound:
            sb = self.gate_queue.pop(0)
            if sb.state != "GATED" or sb.protected:
                continue
            sb.state = "FREE"
            self.pool.append(sb)
        self.update_gc()

    # victim lists
    def enlist(self, sb, epoch):
        epoch = max(epoch, self.epoch - GENERATIONS + 1)
        b = bucket(sb.count, self.nominal_capacity)
        self.lists[epoch][b][sb.number] = sb
        sb.list_key = (epoch, b)
        self.no_victim = False

    def unlist(self, sb):
        epoch, b = sb.list_key
        del self.lists[epoch][b][sb.number]
        sb.list_key = None

    def advance_epoch(self):
        oldest = self.epoch - GENERATIONS + 1
        younger = oldest + 1
        for b in range(BUCKETS):
            merged = dict(self.lists[oldest][b])
            merged.update(self.lists[younger][b])
            self.lists[younger][b] = merged
            for sb in merged.values():
                sb.list_key = (younger, b)
        del self.lists[oldest]
        self.epoch += 1
        self.lists[self.epoch] = [dict() for _ in range(BUCKETS)]

    def choose_victim(self):
        best = None
        for epoch, buckets in self.lists.items():
            b = next((b for b in range(BUCKETS) if buckets[b]), None)
            if b is None:
                continue
            age = self.epoch - epoch + 1
            key = (weight(b) * age, age, -b)
            if best is None or key > best[0]:
                best = (key, buckets[b])
        if best is None:
            return None
        return next(iter(best[1].values()))

    # garbage collection
    @property
    def pacing(self):
        return self.gc_active and not self.no_victim

    def update_gc(self):
        if not self.gc_active and self.free <= self.policy.gc_start:
            self.gc_active = True
            self.grant = 0
            if self.first_gc_block is None:
                self.first_gc_block = self.host_blocks
        elif self.gc_active and not self.walking and self.free >= self.policy.gc_stop:
            self.gc_active = False
            self.grant = 0

    def collect(self):
        """Selects one victim and walks it; False when none is eligible even after a checkpoint."""
        victim = self.choose_victim()
        if victim is None:
            # one checkpoint request for each time the lists run empty
            if self.no_victim:
                return False
            self.no_victim = True
            self.checkpoint()
            victim = self.choose_victim()
            if victim is None:
                return False
        self.unlist(victim)
        victim.state = "COLLECTING"
        self.walking = True
        self.grant += pacing_grant(self.sb_capacity, victim.count, self.free, self.policy.gc_start)
        self.victims += 1
        self.victim_valid += victim.count
        gc = self.streams[STREAM_GC]
        dies = self.geometry.dies

        def bitmap_order(item):
            _, dwl_index, position = item[0]
            plane, rest = divmod(position, 12)
            level, slot = divmod(rest, 4)
            return (dwl_index // dies, level, dwl_index % dies, plane, slot)

        slots = sorted(self.valid[victim.number].items(), key=bitmap_order)
        for old, lba in slots:
            new = self.take_slot(gc)
            if new is None:
                raise TraceStall(f"GC stream found no superblock with {self.free} free")
            self.mapping[lba] = new
            self.note_record(gc)
            self.set_slot(new, lba)
            self.clear_slot(old)
            self.seq += 1
            self.relocations += 1
            if gc.dwl.full:
                self.program(gc)
        if victim.count:
            raise ModelError(f"victim {victim.number} ends its walk with count {victim.count}")
        self.walking = False
        self.gate(victim)
        return True

    # checkpoint
    def checkpoint(self, fresh=False):
        """Runs one checkpoint at once; True when its root commits."""
        if not self.checkpoint_unit:
            self.checkpoint_problem = "the build has no checkpoint unit"
            return False
        pages = checkpoint_pages(self.geometry, fresh)
        pages_per_dwl = 3 * self.geometry.planes
        pages_per_sb = pages_per_dwl * self.dwls_per_sb
        needed = image_superblocks(self.geometry, fresh)
        taken = min(needed, CHECKPOINT_SUPERBLOCK_LIMIT)
        if self.free - taken <= self.policy.reserve:
            self.checkpoint_problem = f"the free pool holds {self.free}, too few for {taken} checkpoint superblocks"
            return False
        self.opens_since_checkpoint = 0
        s0 = self.seq
        closed = [sb for sb in self.superblocks if sb.protected and sb.confirmed_dwls == self.dwls_per_sb]
        sbs = [self.take() for _ in range(taken)]
        for sb in sbs:
            sb.state = "CHECKPOINT"
        programmed_pages = min(pages, taken * pages_per_sb)
        self.slots["checkpoint"] += 12 * self.geometry.planes * -(-programmed_pages // pages_per_dwl)
        for stream in self.streams:
            if stream.dwl is not None and stream.dwl.records:
                self.program(stream, padded=True)
        if needed > CHECKPOINT_SUPERBLOCK_LIMIT:
            self.abandoned_checkpoints += 1
            self.abandon_reason = f"the image of {pages} pages needs {needed} superblocks"
            self.checkpoint_problem = self.abandon_reason
            for sb in sbs:
                sb.state = "GATED"
                self.queue_gate(sb)
            self.release_gated()
            return False
        self.checkpoints += 1
        self.committed_s0 = s0
        for sb in self.checkpoint_sbs:
            sb.state = "GATED"
            self.queue_gate(sb)
        self.checkpoint_sbs = sbs
        for sb in sorted(closed, key=lambda sb: sb.confirmed_order):
            sb.protected = False
            if sb.state == "CLOSED" and sb.count:
                self.enlist(sb, sb.close_epoch)
            elif sb.state == "GATED":
                self.queue_gate(sb)
        self.release_gated()
        return True

    def checkpoint_due(self):
        if not self.checkpoint_unit:
            return False
        if self.policy.checkpoint_opens and self.opens_since_checkpoint >= self.policy.checkpoint_opens:
            return True
        return self.seq - self.committed_s0 >= self.policy.seq_span_mark

    # host trace
    def write(self, lba):
        hot = self.streams[STREAM_HOT]
        while True:
            if self.gc_active and hot.dwl is None:
                self.collect()
            paced = self.pacing
            slot = self.take_slot(hot)
            if slot is not None:
                break
            if self.gc_active and self.collect():
                continue
            # pacing ends while no superblock is eligible, so the host may go on without a grant
            if paced and not self.pacing:
                continue
            cause = "GC is idle" if not self.gc_active else "no superblock is eligible as a victim"
            if self.gc_active and self.checkpoint_problem:
                cause += f", and the checkpoint that would end protections cannot commit: {self.checkpoint_problem}"
            if self.abandoned_checkpoints:
                cause += f" ({self.abandoned_checkpoints} checkpoints abandoned because {self.abandon_reason})"
            raise TraceStall(f"host write {self.host_blocks} (LBA {lba}) stalls with {self.free} free: {cause}")
        old = self.mapping.get(lba)
        self.mapping[lba] = slot
        self.note_record(hot)
        self.set_slot(slot, lba)
        if old is not None:
            self.clear_slot(old)
        self.seq += 1
        self.host_blocks += 1
        if hot.dwl.full:
            self.program(hot)
        if self.checkpoint_due():
            self.checkpoint()

    def counts(self):
        return {
            "free": self.free,
            "programs": self.programs,
            "victims": self.victims,
            "victim_valid": self.victim_valid,
            "relocations": self.relocations,
            "opened": self.opened,
        }

    def start_window(self):
        self.window = {"slots": dict(self.slots), "host_blocks": self.host_blocks, "pool_min": self.free, "counts": self.counts()}

    def run(self, trace, window_start=None, check_every=None):
        for index, lba in enumerate(trace):
            if index == window_start:
                self.start_window()
            self.write(lba)
            if check_every and (index + 1) % check_every == 0:
                problems = self.check()
                if problems:
                    raise ModelError(f"after host write {index + 1}: " + "; ".join(problems[:4]))
        return self.result()

    def programmed_slots(self, slots=None):
        return sum((slots or self.slots).values())

    def result(self):
        wa = self.programmed_slots() / self.host_blocks if self.host_blocks else 0.0
        window_wa = None
        pool_min_window = None
        window_slots = None
        window_counts = None
        blocks = None
        if self.window is not None:
            blocks = self.host_blocks - self.window["host_blocks"]
            slots = self.programmed_slots() - self.programmed_slots(self.window["slots"])
            window_wa = slots / blocks if blocks else None
            pool_min_window = self.window["pool_min"]
            window_slots = {kind: self.slots[kind] - self.window["slots"][kind] for kind in self.slots}
            window_counts = {name: value - self.window["counts"][name] for name, value in self.counts().items()}
            window_counts["free"] = self.window["counts"]["free"]
        return TraceResult(
            self.host_blocks,
            dict(self.slots),
            wa,
            window_wa,
            self.pool_min,
            pool_min_window,
            self.victims,
            self.relocations,
            self.checkpoints,
            self.abandoned_checkpoints,
            window_slots,
            blocks,
            window_counts,
            self.checkpoint_unit,
            self.first_gc_block,
        )

    def check(self):
        """Counts against the mapping, states against the pool and the lists."""
        problems = []
        mapped = {}
        for lba, slot in self.mapping.items():
            mapped.setdefault(slot[0], []).append(lba)
            if self.valid[slot[0]].get(slot) != lba:
                problems.append(f"LBA {lba} maps to {slot}, which is not valid for it")
        for sb in self.superblocks:
            if sb.count != len(self.valid[sb.number]) or sb.count != len(mapped.get(sb.number, [])):
                problems.append(f"superblock {sb.number} count {sb.count}, valid slots {len(self.valid[sb.number])}")
            if sb.state == "FREE" and (sb.count or sb not in self.pool):
                problems.append(f"free superblock {sb.number} has count {sb.count} or is missing from the pool")
            if sb.state == "GATED" and sb.count:
                problems.append(f"gated superblock {sb.number} has count {sb.count}")
            listed = sb.list_key is not None
            confirmed = sb.confirmed_dwls == self.dwls_per_sb
            eligible = sb.state == "CLOSED" and confirmed and not sb.protected and sb.count > 0
            if listed != eligible:
                problems.append(f"superblock {sb.number} listed {listed}, eligible {eligible}")
            if listed and sb.list_key[1] != bucket(sb.count, self.nominal_capacity):
                problems.append(f"superblock {sb.number} is in bucket {sb.list_key[1]} with count {sb.count}")
        if sum(sb.count for sb in self.superblocks) != len(self.mapping):
            problems.append("counts do not sum to the mapped LBAs")
        if len(self.pool) != sum(sb.state == "FREE" for sb in self.superblocks):
            problems.append("free pool and FREE states differ")
        return problems


def overwrite_trace(geometry, overwrites, seed=1):
    """Sequential fill of every LBA, then uniform random 4 KiB overwrites."""
    rng = random.Random(seed)
    trace = list(range(geometry.lbas))
    trace += [rng.randrange(geometry.lbas) for _ in range(overwrites)]
    return trace


def write_amplification(geometry=None, policy=Policy(), overwrite_factor=3, window_factor=2, seed=1, check_every=None):
    """The model's figure for the test plan's run: fill, then overwrite_factor x N random overwrites."""
    geometry = geometry or wa_geometry()
    trace = overwrite_trace(geometry, overwrite_factor * geometry.lbas, seed)
    run = WriteAmplificationRun(geometry, policy)
    result = run.run(trace, window_start=len(trace) - window_factor * geometry.lbas, check_every=check_every)
    return run, result


# mount reads

ROOT_CHECKPOINT_ENTRY = 1
ROOT_STREAM_ENTRY = 13
ROOT_RESUME_ENTRY = 22
RESUME_POSITIONS = 8
CONTROL_OPEN = 1
OPEN_CHUNKS = 4


def slot_entries(data):
    raw = data.as_bytes()
    return [int.from_bytes(raw[16 * i : 16 * i + 16], "little") for i in range(len(raw) // 16)]


def die_planes(mask, die):
    return mask >> 4 * die & 0xF


@dataclass(frozen=True)
class Position:
    sb: int
    wl: int
    die: int
    mask: int


def root_position(entries, index, always=False):
    fields = POSITION.unpack(entries[index])
    if not (fields.valid or always):
        return None
    return Position(fields.sb, fields.wl, fields.die, entries[index + 1] | entries[index + 2] << 128)


def page_key(ppa):
    return (ppa.die, ppa.plane, ppa.block, ppa.page)


@dataclass
class MountReads:
    """Pages that a mount may read, each with the slots it may select."""

    probe_limit: int
    checkpoint: dict = field(default_factory=dict)
    summaries: dict = field(default_factory=dict)
    tails: dict = field(default_factory=dict)
    records: int = 0

    @property
    def tail_pages(self):
        return len(self.tails)

    @property
    def checkpoint_reads(self):
        return sum(len(masks) for masks in self.checkpoint.values())

    def allowed(self, key):
        mask = self.summaries.get(key, 0) | self.tails.get(key, 0)
        for part in self.checkpoint.get(key, []):
            mask |= part
        return mask

    def tally(self, reads):
        """Page reads of one mount by kind; a page that is both a summary and a tail page counts as a summary."""
        counts = {"probes": 0, "image": 0, "summary": 0, "tail": 0, "other": 0}
        for read in reads:
            key = (read.die, read.plane, read.block, read.page)
            if read.block < ROOT_SUPERBLOCKS:
                counts["probes"] += 1
            elif key in self.checkpoint:
                counts["image"] += 1
            elif read.slots & ~self.summaries.get(key, 0) == 0:
                counts["summary"] += 1
            elif key in self.tails:
                counts["tail"] += 1
            else:
                counts["other"] += 1
        return counts

    def check(self, reads):
        """reads: the page reads of one mount, each with die, plane, block, page and slots."""
        problems = []
        probes = 0
        done = {}
        for read in reads:
            key = (read.die, read.plane, read.block, read.page)
            done.setdefault(key, []).append(read.slots)
            if read.block < ROOT_SUPERBLOCKS and read.plane == 0 and read.slots == 1:
                probes += 1
                continue
            if read.slots & ~self.allowed(key):
                problems.append(
                    f"read of die {read.die} plane {read.plane} block {read.block} page {read.page} "
                    f"slots {read.slots:#x} is outside the roots, the checkpoint, the summaries and the tails"
                )
        if probes > self.probe_limit:
            problems.append(f"{probes} root probes, more than the {self.probe_limit} of a root search")
        for key, masks in self.checkpoint.items():
            for mask in masks:
                if mask not in done.get(key, []):
                    problems.append(f"checkpoint page {key} slots {mask:#x} was not read")
        for kind, pages in (("summary", self.summaries), ("tail", self.tails)):
            for key, mask in pages.items():
                seen = 0
                for slots in done.get(key, []):
                    seen |= slots
                if mask & ~seen:
                    problems.append(f"{kind} page {key} slots {mask & ~seen:#x} were not read")
        return problems


def newest_root(geometry, read):
    best = None
    for block in range(ROOT_SUPERBLOCKS):
        for wl in range(geometry.wls):
            for die in range(geometry.dies):
                outcome = read(Ppa(die, 0, block, 3 * wl, 0))
                if outcome.result != DIE_OK or outcome.data is None:
                    continue
                entries = slot_entries(outcome.data)
                header = ROOT_HEADER.unpack(entries[0])
                if header.magic == ROOT_MAGIC and (best is None or header.root_seq > best[0].root_seq):
                    best = (header, entries)
    return best


def checkpoint_reads(geometry, header, entries):
    """Reads of the image: one per part on every page that the part touches."""
    pages = []
    for index in range(header.checkpoint_sbs):
        position = root_position(entries, ROOT_CHECKPOINT_ENTRY + 3 * index, always=True)
        for wl in range(geometry.wls):
            for die in range(geometry.dies):
                planes = die_planes(position.mask, die)
                for plane in range(geometry.planes):
                    if planes >> plane & 1:
                        pages += [(die, plane, position.sb, 3 * wl + level) for level in range(3)]
    reads = {}
    start = 0
    for slots in checkpoint_parts(geometry, header.fresh):
        end = start + slots
        if -(-end // 4) > len(pages):
            raise ModelError(f"the checkpoint image needs more than the {len(pages)} pages of its superblocks")
        for page in range(start // 4, -(-end // 4)):
            mask = 0
            for slot in range(max(start, 4 * page) - 4 * page, min(end, 4 * page + 4) - 4 * page):
                mask |= 1 << slot
            reads.setdefault(pages[page], []).append(mask)
        start = end
    return reads


def expected_mount_reads(geometry, read):
    """What a mount may read from the media as it stands after a cut. read(ppa) must not change the media."""
    found = newest_root(geometry, read)
    if found is None:
        raise ModelError("no readable root")
    header, entries = found
    # word line 0, the search, the last word line and the one before it, and the newest root again,
    # where a die of the search or of the last word line may take three pages to read erased
    search_steps = max(1, (geometry.wls - 1).bit_length())
    probes = 1 + 3 * (search_steps + 1) + 2
    expected = MountReads(probe_limit=ROOT_SUPERBLOCKS * geometry.dies * probes)
    expected.checkpoint = checkpoint_reads(geometry, header, entries)

    def note(pages, ppa):
        pages[page_key(ppa)] = pages.get(page_key(ppa), 0) | 1 << ppa.slot

    def read_summary(ppa):
        note(expected.summaries, ppa)
        return read(ppa)

    def tail(die, sb, wl, planes):
        for plane in range(geometry.planes):
            if planes >> plane & 1:
                for level in range(3):
                    expected.tails[(die, plane, sb, 3 * wl + level)] = 0xF

    def scan(position, first_wl, stream):
        found = {}
        opens = {}
        dies = [die for die in range(geometry.dies) if die_planes(position.mask, die)]
        for wl in range(first_wl, geometry.wls):
            erased = True
            for die in dies:
                positions = member_positions(die_planes(position.mask, die))
                outcome = read_summary(position_ppa(die, position.sb, wl, positions[-1]))
                if outcome.result == DIE_ERASED:
                    continue
                erased = False
                summary = None
                if outcome.result == DIE_OK and outcome.data is not None:
                    summary = slot_entries(outcome.data)
                    if SUMMARY_HEADER.get(summary[0], "magic") != SUMMARY_MAGIC:
                        summary = None
                found.setdefault(die, []).append((wl, summary is not None))
                if summary is None:
                    continue
                summaries = [summary]
                for index in range(1, SUMMARY_HEADER.get(summary[0], "summaries")):
                    more = read_summary(position_ppa(die, position.sb, wl, positions[-1 - index]))
                    if more.result == DIE_OK and more.data is not None:
                        summaries.append(slot_entries(more.data))
                for entries_of_slot in summaries:
                    records = SUMMARY_HEADER.get(entries_of_slot[0], "records")
                    expected.records += records
                    for word in entries_of_slot[1 : 1 + records]:
                        record = CONTROL_RECORD.unpack(word)
                        if record.control and record.kind == CONTROL_OPEN and record.stream == stream:
                            opens.setdefault(record.sb, {})[record.chunk] = record.payload
            if erased:
                break

        # tail check
        for die, written in found.items():
            planes = die_planes(position.mask, die)
            wl, readable = written[-1]
            tail(die, position.sb, wl, planes)
            if not readable and len(written) > 1:
                tail(die, position.sb, written[-2][0], planes)

        # the word lines below the first one scanned count as written
        highest = max([first_wl - 1] + [written[-1][0] for written in found.values()])
        for sb, chunks in opens.items():
            if len(chunks) == OPEN_CHUNKS:
                mask = sum(chunks[chunk] << 64 * chunk for chunk in range(OPEN_CHUNKS))
                return Position(sb, 0, 0, mask), highest
        return None, highest

    for stream in range(len(STREAM_NAMES)):
        starts = [root_position(entries, ROOT_STREAM_ENTRY + 3 * stream)]
        starts += [
            root_position(entries, ROOT_RESUME_ENTRY + 3 * (RESUME_POSITIONS * stream + index))
            for index in range(RESUME_POSITIONS)
        ]
        reached = set()
        resume = None
        for start in starts:
            if start is None or start.sb in reached:
                continue
            position, first_wl = start, start.wl
            while position is not None and position.sb not in reached:
                reached.add(position.sb)
                successor, highest = scan(position, first_wl, stream)
                resume = (position, highest)
                position, first_wl = successor, 0

        # pad check: the word line of the mount pad, on every member die, where the stream resumes
        if resume is not None and resume[1] + 2 <= geometry.wls - 2:
            position, highest = resume
            for die in range(geometry.dies):
                if die_planes(position.mask, die):
                    tail(die, position.sb, highest + 1, die_planes(position.mask, die))
    return expected

