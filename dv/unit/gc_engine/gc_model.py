"""Reference model of the GC engine, written from the design specification (Garbage collection)."""

from dataclasses import dataclass, field

LEVELS = 3
SLOTS_PER_PAGE = 4
MAX_PLANES = 4
WORD_DIES = 8
GRANT_MAX = (1 << 26) - 1

FREE, OPEN, CLOSED, COLLECTING, GATED, CHECKPOINT, ROOT, QUARANTINE = range(8)

RELOCATE, ORPHAN, LOST = "relocate", "orphan", "lost"
OK, UNCORRECTABLE, ERASED = 0, 3, 4


def ppa(die, plane, block, page, slot):
    return (die << 25) | (plane << 23) | (block << 13) | (page << 2) | slot


def ppa_fields(value):
    return ((value >> 25) & 0x3F, (value >> 23) & 0x3, (value >> 13) & 0x3FF, (value >> 2) & 0x7FF,
            value & 0x3)


def bit_index(value):
    die, plane, block, page, slot = ppa_fields(value)
    return (block << 21) | (page << 10) | (die << 4) | (plane << 2) | slot


@dataclass
class Geometry:
    dies: int
    planes: int
    sbs: int
    wls: int
    lbas: int

    @property
    def pages(self):
        return LEVELS * self.wls

    @property
    def plane_slots(self):
        return LEVELS * SLOTS_PER_PAGE * self.wls

    def slots(self):
        for page in range(self.pages):
            for die in range(self.dies):
                for plane in range(self.planes):
                    for slot in range(SLOTS_PER_PAGE):
                        yield die, plane, page, slot


def read_plan(geometry, sb, valid):
    """Reads of a walk over the bitmap `valid` (a set of PPAs): per die, in page order, one read
    per (plane, page) with the mask of its valid slots."""
    plan = {die: [] for die in range(geometry.dies)}
    for page in range(geometry.pages):
        for die in range(geometry.dies):
            for plane in range(geometry.planes):
                mask = 0
                for slot in range(SLOTS_PER_PAGE):
                    if ppa(die, plane, sb, page, slot) in valid:
                        mask |= 1 << slot
                if mask:
                    plan[die].append((plane, page, mask))
    return plan


def classify(geometry, result, oob_lba):
    """What the engine does with one slot read."""
    if result != OK:
        return LOST
    if oob_lba >= geometry.lbas:
        return ORPHAN
    return RELOCATE


def member_planes(geometry, bad_bits):
    """Good member planes of a superblock from its 256 bad-block bits (bit 4d + p, 1 = bad)."""
    return sum(1 for die in range(geometry.dies) for plane in range(geometry.planes)
               if not (bad_bits >> (die * MAX_PLANES + plane)) & 1)


def grant(geometry, members, count, free, gc_start):
    """Host slots granted at one victim selection."""
    capacity = members * geometry.plane_slots
    margin = (gc_start - free) * (capacity >> 6) if free < gc_start else 0
    return max(0, capacity - (count + (count >> 3)) - margin)


def end_state(count):
    """A victim whose count is zero after its walk goes to the gate, any other is quarantined."""
    return GATED if count == 0 else QUARANTINE


@dataclass
class Pacing:
    """Start and stop with hysteresis, and the grant counter that host streams draw from."""

    active: bool = False
    counter: int = 0

    def step(self, enable, free, gc_start, gc_stop, walking, full_walked=False, low=False):
        """full_walked: the last victim, walked and done, had no stale slot. low: the pool is at
        the low-water mark where host streams stop."""
        if not enable:
            self.active = False
        elif not self.active:
            self.active = free <= gc_start or low
        elif not walking and (free >= gc_stop or (full_walked and free > gc_start)):
            self.active = False
        if not self.active:
            self.counter = 0

    def add(self, amount):
        if self.active:
            self.counter = min(GRANT_MAX, self.counter + amount)

    def take(self, amount):
        assert amount <= self.counter, "host took more slots than were granted"
        self.counter -= amount


@dataclass
class RefreshQueue:
    """Pending refresh requests, merged per superblock, oldest first."""

    entries: list = field(default_factory=list)

    def request(self, sb, generation, collecting_sb=None):
        if sb == collecting_sb:
            return
        for entry in self.entries:
            if entry[0] == sb:
                entry[1] = generation
                return
        self.entries.append([sb, generation])

    def decide(self, state, generation):
        """Outcome for the head given the tracker's view of its superblock."""
        sb, wanted = self.entries[0]
        if generation == wanted and state == CLOSED:
            self.entries.pop(0)
            return "start"
        if generation == wanted and state == OPEN:
            self.entries.append(self.entries.pop(0))
            return "defer"
        self.entries.pop(0)
        return "drop"
