import heapq
import random
from collections import deque
from dataclasses import dataclass, field

from .buffers import SlotData
from .formats import (
    DIE_ERASE,
    DIE_ERASE_FAIL,
    DIE_ERASED,
    DIE_HEADER,
    DIE_OK,
    DIE_PROGRAM,
    DIE_PROGRAM_FAIL,
    DIE_READ,
    DIE_SLOT,
    DIE_STATUS,
    DIE_UNCORRECTABLE,
    OOB_NONE,
    SLOT_BYTES,
    SOURCE_DRAM,
    SOURCE_HANDLE,
    SOURCE_PAD,
    UNIT_FRONTEND,
    Ppa,
)

BLOCK_SHIFT = 13
CHANNELS = 16
ERASED_SLOT = bytes(SLOT_BYTES)
LEVELS = 3
SLOTS_PER_PAGE = 4


class NandError(AssertionError):
    pass


@dataclass(frozen=True)
class Timing:
    read: int
    program: int
    erase: int
    suspend: int
    transfer: int


NOMINAL = Timing(read=16_667, program=500_000, erase=1_166_667, suspend=6_667, transfer=854)
SCALED = Timing(read=100, program=1_500, erase=3_500, suspend=20, transfer=8)

# A 20 us array time lifts the NAND model alone above 4.5 M random reads per second under the ideal
# FTL, so that the channels and the block, not the planes, bound the capacity run.
CAPACITY = Timing(read=6_667, program=500_000, erase=1_166_667, suspend=6_667, transfer=854)


@dataclass
class Page:
    uncorrectable: bool = False
    slots: list = field(default_factory=lambda: [None] * SLOTS_PER_PAGE)


@dataclass(frozen=True)
class SlotRead:
    result: int
    data: SlotData | None = None
    oob_lba: int = 0
    oob_seq: int = 0
    corrected: int = 0


class NandArray:
    """Media state per page, with factory bad blocks and injected failures."""

    def __init__(self, dies, planes, sbs, wls):
        self.dies = dies
        self.planes = planes
        self.sbs = sbs
        self.wls = wls
        self.pages = {}
        self.erase_failed = set()
        self.factory_bad = set()
        self.sticky_uncorrectable = set()
        self.transient_uncorrectable = set()
        self.corrected = {}
        self.program_failures = []
        self.erase_failures = []
        self.tear_choices = {}
        self.loss_listeners = []

    # injection
    def add_factory_bad(self, die, plane, block):
        self.factory_bad.add((die, plane, block))

    def fail_program(self, die, planes, block=None, wl=None, count=1):
        self.program_failures.append({"die": die, "planes": planes, "block": block, "wl": wl, "count": count})

    def fail_erase(self, die, planes, block=None, count=1):
        self.erase_failures.append({"die": die, "planes": planes, "block": block, "count": count})

    def choose_tear(self, die, plane, block, page, result):
        """Fixes what one page reads after the next cut that tears it: DIE_OK, DIE_UNCORRECTABLE or DIE_ERASED."""
        if result not in (DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED):
            raise ValueError(f"a torn page reads good, uncorrectable or erased, not result {result}")
        self.tear_choices[(die, plane, block, page)] = result

    def inject_uncorrectable(self, ppa, sticky=True):
        (self.sticky_uncorrectable if sticky else self.transient_uncorrectable).add(ppa.pack())

    def inject_corrected(self, ppa, value):
        if not 0 <= value <= 255:
            raise ValueError("corrected count is 8 bits")
        self.corrected[ppa.pack()] = value

    @staticmethod
    def _take(rules, die, block, wl=None):
        for rule in rules:
            if rule["die"] != die or rule["count"] == 0:
                continue
            if rule["block"] is not None and rule["block"] != block:
                continue
            if wl is not None and rule.get("wl") is not None and rule["wl"] != wl:
                continue
            rule["count"] -= 1
            return rule["planes"]
        return 0

    def store(self, ppa, data, oob_lba, oob_seq):
        """Back door that stores one programmed slot without timing or checks."""
        page = self.pages.setdefault((ppa.die, ppa.plane, ppa.block, ppa.page), Page())
        page.slots[ppa.slot] = (data, oob_lba, oob_seq)

    # media operations
    def read(self, ppa):
        key = (ppa.die, ppa.plane, ppa.block)
        if key in self.factory_bad:
            return SlotRead(DIE_ERASED)
        if key in self.erase_failed:
            return SlotRead(DIE_UNCORRECTABLE)
        page = self.pages.get((ppa.die, ppa.plane, ppa.block, ppa.page))
        if page is None:
            return SlotRead(DIE_ERASED)
        if page.uncorrectable:
            return SlotRead(DIE_UNCORRECTABLE)
        content = page.slots[ppa.slot]
        packed = ppa.pack()
        if packed in self.sticky_uncorrectable or packed in self.transient_uncorrectable:
            sticky = packed in self.sticky_uncorrectable
            self.transient_uncorrectable.discard(packed)
            data, oob_lba, _ = content
            for listener in self.loss_listeners:
                listener(ppa, data, oob_lba, sticky)
            return SlotRead(DIE_UNCORRECTABLE)
        data, oob_lba, oob_seq = content
        return SlotRead(DIE_OK, data, oob_lba, oob_seq, self.corrected.get(packed, 0))

    def peek(self, ppa):
        """What a read of the slot would return now, without consuming a transient injection or reporting a loss."""
        key = (ppa.die, ppa.plane, ppa.block)
        if key in self.factory_bad:
            return SlotRead(DIE_ERASED)
        if key in self.erase_failed:
            return SlotRead(DIE_UNCORRECTABLE)
        page = self.pages.get((ppa.die, ppa.plane, ppa.block, ppa.page))
        if page is None:
            return SlotRead(DIE_ERASED)
        packed = ppa.pack()
        if page.uncorrectable or packed in self.sticky_uncorrectable or packed in self.transient_uncorrectable:
            return SlotRead(DIE_UNCORRECTABLE)
        data, oob_lba, oob_seq = page.slots[ppa.slot]
        return SlotRead(DIE_OK, data, oob_lba, oob_seq, self.corrected.get(packed, 0))

    def slot(self, ppa):
        page = self.pages.get((ppa.die, ppa.plane, ppa.block, ppa.page))
        if page is None or page.uncorrectable:
            return None
        return page.slots[ppa.slot]

    def program(self, die, planes, block, wl, contents):
        """contents: per position k of the programmed planes, (data, oob_lba, oob_seq)."""
        failed = self._take(self.program_failures, die, block, wl)
        done = 0
        for plane in range(self.planes):
            if not planes >> plane & 1:
                continue
            if (die, plane, block) in self.factory_bad or (die, plane, block) in self.erase_failed:
                failed |= 1 << plane
            for level in range(LEVELS):
                key = (die, plane, block, 3 * wl + level)
                if key in self.pages:
                    raise NandError(f"program of die {die} plane {plane} block {block} page {key[3]}, which is not erased")
                if failed >> plane & 1:
                    self.pages[key] = Page(uncorrectable=True)
                    continue
                page = Page()
                for slot in range(SLOTS_PER_PAGE):
                    page.slots[slot] = contents[done]
                    done += 1
                self.pages[key] = page
            if failed >> plane & 1:
                done += LEVELS * SLOTS_PER_PAGE
        return failed & planes

    def erase(self, die, planes, block):
        failed = self._take(self.erase_failures, die, block)
        for plane in range(self.planes):
            if not planes >> plane & 1:
                continue
            if (die, plane, block) in self.factory_bad:
                failed |= 1 << plane
            if failed >> plane & 1:
                self.erase_failed.add((die, plane, block))
                continue
            self.erase_failed.discard((die, plane, block))
            for page in range(3 * self.wls):
                self.pages.pop((die, plane, block, page), None)
            self._clear_injections(Ppa(die, plane, block, 0, 0).pack() >> BLOCK_SHIFT)
        return failed & planes

    def _clear_injections(self, prefix):
        for packed in [packed for packed in self.sticky_uncorrectable if packed >> BLOCK_SHIFT == prefix]:
            self.sticky_uncorrectable.discard(packed)
        for packed in [packed for packed in self.corrected if packed >> BLOCK_SHIFT == prefix]:
            del self.corrected[packed]

    def tear_page(self, key, new_page, rng):
        """Power cut during a program: the page reads good, uncorrectable or erased."""
        # drawn even when the outcome was chosen, so that the other pages keep their draws
        draw = rng.randrange(3)
        draw = {DIE_OK: 0, DIE_UNCORRECTABLE: 1, DIE_ERASED: 2}.get(self.tear_choices.pop(key, None), draw)
        if draw == 0 and new_page is not None:
            self.pages[key] = new_page
        elif draw == 1:
            self.pages[key] = Page(uncorrectable=True)
        else:
            self.pages.pop(key, None)


@dataclass
class DieCommand:
    header: dict
    arrival: int
    epoch: int
    beats: list = field(default_factory=list)
    expected_beats: int = 0
    contents: list | None = None
    started: bool = False
    applied: bool = False
    discard: bool = False
    status_pending: int = 0

    @property
    def kind(self):
        return self.header["kind"]

    @property
    def die(self):
        return self.header["die"]

    @property
    def priority(self):
        return self.kind == DIE_READ and self.header["priority_read"] == 1

    @property
    def plane(self):
        return (self.header["planes"] & -self.header["planes"]).bit_length() - 1


@dataclass
class LongOp:
    command: DieCommand
    phase: str
    remaining: int
    phase_start: int
    token: int = 0
    suspended: bool = False
    suspend_requested: bool = False


@dataclass
class DieState:
    queue: deque = field(default_factory=deque)
    partial: DieCommand | None = None
    plane_busy_until: list = field(default_factory=lambda: [0] * 4)
    reads_active: int = 0
    priority_active: int = 0
    long: LongOp | None = None
    statuses: int = 0


@dataclass
class Status:
    fields: dict
    command: DieCommand
    on_transfer: object = None

    @property
    def word(self):
        return DIE_STATUS.pack(**self.fields)


@dataclass
class PageRead:
    cycle: int
    die: int
    plane: int
    block: int
    page: int
    slots: int
    unit: int
    to_dram: bool


@dataclass
class ProgramRecord:
    cycle: int
    die: int
    planes: int
    block: int
    wl: int
    unit: int
    handles: int
    dram_slots: int
    padding: int


class ChannelControllers:
    """The 16 channel controllers with their per-die queues, seen from the die command and status ports."""

    def __init__(self, geometry, nand, buffers, dram, timing=SCALED, rng=None, log=None):
        self.geometry = geometry
        self.dies = geometry.dies
        self.nand = nand
        self.buffers = buffers
        self.dram = dram
        self.timing = timing
        self.rng = rng or random.Random(1)
        self.log = log
        self.die_state = [DieState(plane_busy_until=[0] * geometry.planes) for _ in range(self.dies)]
        self.channel_free = [0] * CHANNELS
        self.events = []
        self.event_order = 0
        self.statuses = []
        self.presenting = None
        self.epoch = 0
        self.cycle = 0
        self.token = 0
        self.ready_probability = 1.0
        self.status_probability = 1.0
        self.queue_limit = 4
        self.held_dies = set()
        # ids of die commands whose statuses are kept back from the status port
        self.held_statuses = set()
        self.ready_driven = 0
        self.idle_driven = (1 << self.dies) - 1
        self.inputs_stale = True
        self.input_settings = None
        self.ready_open = 0
        self.idle_now = 0
        self.ready_since = [0] * self.dies
        self.all_idle_since_reset = True
        self.unconfirmed = []
        self.page_reads = []
        self.programs = []
        self.erases = []
        self.die_commands = []
        self.beats = 0
        self.errors = []
        self.listeners = {"command": [], "status": []}

    def fail(self, message):
        self.errors.append(message)
        raise NandError(message)

    # timing
    def at(self, time, action, *args):
        self.event_order += 1
        heapq.heappush(self.events, (time, self.event_order, action, args))

    def channel_reserve(self, die, now, duration):
        channel = die % CHANNELS
        start = max(now, self.channel_free[channel])
        self.channel_free[channel] = start + duration
        return start + duration

    def advance(self, cycle):
        self.cycle = cycle
        while self.events and self.events[0][0] <= cycle:
            _, _, action, args = heapq.heappop(self.events)
            action(*args)
            self.inputs_stale = True

    # die command port
    def sample_beat(self, valid, die, first, last, beat):
        if not valid:
            return
        self.inputs_stale = True
        if die >= 64 or not self.ready_driven >> die & 1:
            self.fail(f"die beat for die {die} while its ready bit was low")
        if not self.all_idle_since_reset:
            self.fail(f"die beat for die {die} before every die reported idle after reset")
        if die >= self.dies:
            self.fail(f"die beat for die {die}, beyond NUM_DIES")
        self.beats += 1
        state = self.die_state[die]
        if first:
            if state.partial is not None:
                self.fail(f"die {die}: header beat while a program still expects slot beats")
            header = DIE_HEADER.unpack(beat)
            command = DieCommand(header, self.cycle, self.epoch)
            self.check_header(die, command)
            if command.kind == DIE_PROGRAM:
                command.expected_beats = 12 * bin(header["planes"]).count("1")
                if last:
                    self.fail(f"die {die}: program header marked last")
                state.partial = command
                return
            if not last:
                self.fail(f"die {die}: read or erase header not marked last")
            self.enqueue(command)
            return
        command = state.partial
        if command is None:
            self.fail(f"die {die}: slot beat without a program header")
        slot = DIE_SLOT.unpack(beat)
        self.check_slot(die, command, slot)
        command.beats.append(slot)
        if len(command.beats) == command.expected_beats:
            if not last:
                self.fail(f"die {die}: final slot beat of a program not marked last")
            state.partial = None
            self.enqueue(command)
        elif last:
            self.fail(f"die {die}: program marked last after {len(command.beats)} of {command.expected_beats} slot beats")

    def check_header(self, die, command):
        header = command.header
        geometry = self.geometry
        if header["die"] != die:
            self.fail(f"header die {header['die']} differs from o_die_id {die}")
        if header["kind"] not in (DIE_READ, DIE_PROGRAM, DIE_ERASE):
            self.fail(f"die {die}: command kind {header['kind']}")
        if header["reserved"] != 0:
            self.fail(f"die {die}: reserved header bits set")
        planes = header["planes"]
        if planes == 0 or planes >> geometry.planes:
            self.fail(f"die {die}: plane mask {planes:#x} outside the build")
        if header["block"] >= geometry.sbs:
            self.fail(f"die {die}: block {header['block']} beyond NUM_SBS")
        if header["unit"] > 6:
            self.fail(f"die {die}: context unit {header['unit']}")
        kind = header["kind"]
        if kind == DIE_READ:
            if planes & (planes - 1):
                self.fail(f"die {die}: read names planes {planes:#x}")
            if header["slots"] == 0:
                self.fail(f"die {die}: read with an empty slot mask")
            if header["page"] >= 3 * geometry.wls:
                self.fail(f"die {die}: read of page {header['page']} beyond the word lines")
            if header["to_dram"] and header["dram_addr"] & 0xFFF:
                self.fail(f"die {die}: read to an unaligned DRAM address {header['dram_addr']:#x}")
            if not header["to_dram"] and header["dram_addr"]:
                self.fail(f"die {die}: read to a buffer with a DRAM address")
            if header["priority_read"] and header["unit"] != UNIT_FRONTEND:
                self.fail(f"die {die}: priority read from unit {header['unit']}")
            if header["unit"] == UNIT_FRONTEND:
                if not header["priority_read"] or header["to_dram"] or bin(header["slots"]).count("1") != 1:
                    self.fail(f"die {die}: host read must be one slot, priority, to a buffer")
        else:
            if header["slots"] or header["priority_read"] or header["to_dram"] or header["dram_addr"]:
                self.fail(f"die {die}: program or erase with read-only fields set")
            if kind == DIE_PROGRAM and (header["page"] % 3 or header["page"] >= 3 * geometry.wls):
                self.fail(f"die {die}: program page {header['page']} is not a lower page of a word line")
            if kind == DIE_ERASE and header["page"]:
                self.fail(f"die {die}: erase with page {header['page']}")

    def check_slot(self, die, command, slot):
        source = slot["source"]
        if slot["reserved"]:
            self.fail(f"die {die}: reserved slot beat bits set")
        if source == SOURCE_HANDLE:
            if slot["dram_addr"]:
                self.fail(f"die {die}: handle slot with a DRAM address")
            if slot["oob_lba"] != OOB_NONE and slot["oob_lba"] >= self.geometry.lbas:
                self.fail(f"die {die}: data slot with out-of-band LBA {slot['oob_lba']:#x}")
        elif source == SOURCE_DRAM:
            if slot["handle"] or slot["dram_addr"] & 0xFFF:
                self.fail(f"die {die}: DRAM slot with a handle or an unaligned address")
        elif source == SOURCE_PAD:
            if slot["handle"] or slot["dram_addr"]:
                self.fail(f"die {die}: padding slot with a source")
        else:
            self.fail(f"die {die}: slot source {source}")
        if source != SOURCE_HANDLE and slot["oob_lba"] != OOB_NONE:
            self.fail(f"die {die}: slot without a handle carries out-of-band LBA {slot['oob_lba']:#x}")
        if slot["oob_lba"] == OOB_NONE and slot["oob_seq"]:
            self.fail(f"die {die}: out-of-band sequence without an LBA")

    def enqueue(self, command):
        self.inputs_stale = True
        self.die_commands.append(command)
        for listener in self.listeners["command"]:
            listener(command, self.cycle)
        if command.kind == DIE_PROGRAM:
            self.unconfirmed.append(command)
        elif command.kind == DIE_ERASE:
            self.unconfirmed.append(command)
        self.die_state[command.die].queue.append(command)
        self.try_start(command.die)

    # per-die scheduling
    def try_start(self, die):
        state = self.die_state[die]
        now = self.cycle
        while True:
            priority = next((command for command in state.queue if command.priority), None)
            if priority is not None:
                if state.long is not None and not state.long.suspended:
                    self.request_suspend(die)
                    return
                plane = priority.plane
                if state.plane_busy_until[plane] > now:
                    self.at(state.plane_busy_until[plane], self.try_start, die)
                    return
                state.queue.remove(priority)
                self.start_read(priority)
                continue
            if state.long is not None:
                if state.long.suspended and state.priority_active == 0:
                    self.resume(die)
                return
            if not state.queue:
                return
            head = state.queue[0]
            if head.kind == DIE_READ:
                plane = head.plane
                if state.plane_busy_until[plane] > now:
                    self.at(state.plane_busy_until[plane], self.try_start, die)
                    return
                state.queue.popleft()
                self.start_read(head)
                continue
            if state.reads_active:
                return
            state.queue.popleft()
            self.start_long(head)
            return

    def start_read(self, command):
        state = self.die_state[command.die]
        command.started = True
        plane = command.plane
        state.plane_busy_until[plane] = self.cycle + self.timing.read
        state.reads_active += 1
        if command.priority:
            state.priority_active += 1
        self.at(self.cycle + self.timing.read, self.read_array_done, command)

    def read_array_done(self, command):
        header = command.header
        die = command.die
        plane = command.plane
        self.page_reads.append(
            PageRead(self.cycle, die, plane, header["block"], header["page"], header["slots"], header["unit"], bool(header["to_dram"]))
        )
        selected = [slot for slot in range(SLOTS_PER_PAGE) if header["slots"] >> slot & 1]
        done = self.cycle
        for rank, slot in enumerate(selected):
            outcome = self.nand.read(Ppa(die, plane, header["block"], header["page"], slot))
            done = self.channel_reserve(die, done, self.timing.transfer)
            self.at(done, self.read_slot_done, command, slot, rank, outcome, rank == len(selected) - 1)
        self.try_start(die)

    def read_slot_done(self, command, slot, rank, outcome, last):
        header = command.header
        state = self.die_state[command.die]
        handle = 0
        if outcome.result == DIE_OK:
            if header["to_dram"]:
                # a padding slot was programmed with no data and reads as zeros
                data = outcome.data.as_bytes() if outcome.data is not None else bytes(SLOT_BYTES)
                self.dram.write(header["dram_addr"] + SLOT_BYTES * rank, data)
            elif not command.discard and command.epoch == self.epoch:
                handle = self.buffers.alloc_channel(outcome.data)
        fields = {
            "unit": header["unit"],
            "index": header["index"],
            "die": command.die,
            "result": outcome.result,
            "slot": slot,
            "last": int(last),
            "failed_planes": 0,
            "corrected": outcome.corrected if outcome.result == DIE_OK else 0,
            "handle": handle,
            "oob_lba": outcome.oob_lba if outcome.result == DIE_OK else 0,
            "oob_seq": outcome.oob_seq if outcome.result == DIE_OK else 0,
        }
        if last:
            state.reads_active -= 1
            if command.priority:
                state.priority_active -= 1
        self.post_status(command, fields)
        self.try_start(command.die)

    def start_long(self, command):
        state = self.die_state[command.die]
        command.started = True
        self.token += 1
        if command.kind == DIE_PROGRAM:
            command.contents = [self.fetch(command, beat) for beat in command.beats]
            end = self.channel_reserve(command.die, self.cycle, self.timing.transfer * len(command.beats))
            state.long = LongOp(command, "transfer", self.timing.program, self.cycle, self.token)
            self.at(end, self.transfer_done, command.die, self.token)
        else:
            state.long = LongOp(command, "array", self.timing.erase, self.cycle, self.token)
            self.at(self.cycle + self.timing.erase, self.long_done, command.die, self.token)

    def fetch(self, command, beat):
        source = beat["source"]
        if source == SOURCE_HANDLE:
            data = self.buffers.fetch(beat["handle"])
        elif source == SOURCE_DRAM:
            payload = self.dram.read(beat["dram_addr"], SLOT_BYTES)
            # share all-zero slots, which make up most of a checkpoint image at full size
            data = SlotData(payload=ERASED_SLOT if payload == ERASED_SLOT else payload)
        else:
            data = None
        return (data, beat["oob_lba"], beat["oob_seq"])

    def transfer_done(self, die, token):
        long = self.die_state[die].long
        if long is None or long.token != token:
            return
        long.phase = "array"
        long.phase_start = self.cycle
        self.token += 1
        long.token = self.token
        self.at(self.cycle + long.remaining, self.long_done, die, long.token)
        if long.suspend_requested:
            long.suspend_requested = False
            self.request_suspend(die)

    def retime(self, timing):
        """Switches to other timings, cutting the array time left to each running program or erase to the new one's."""
        self.timing = timing
        for die, state in enumerate(self.die_state):
            long = state.long
            if long is None:
                continue
            limit = timing.program if long.command.kind == DIE_PROGRAM else timing.erase
            if long.phase != "array" or long.suspended:
                long.remaining = min(long.remaining, limit)
                continue
            left = long.remaining - (self.cycle - long.phase_start)
            long.remaining = max(0, min(left, limit))
            long.phase_start = self.cycle
            self.token += 1
            long.token = self.token
            self.at(self.cycle + long.remaining, self.long_done, die, long.token)
            # a suspend already asked for was scheduled under the old token
            if long.suspend_requested:
                self.at(self.cycle + timing.suspend, self.suspend, die, long.token)

    def request_suspend(self, die):
        long = self.die_state[die].long
        if long.suspend_requested or long.suspended:
            return
        long.suspend_requested = True
        if long.phase == "array":
            self.at(self.cycle + self.timing.suspend, self.suspend, die, long.token)

    def suspend(self, die, token):
        long = self.die_state[die].long
        if long is None or long.token != token:
            return
        long.remaining -= self.cycle - long.phase_start
        long.suspended = True
        long.suspend_requested = False
        self.token += 1
        long.token = self.token
        self.try_start(die)

    def resume(self, die):
        long = self.die_state[die].long
        long.suspended = False
        long.phase_start = self.cycle
        self.token += 1
        long.token = self.token
        self.at(self.cycle + long.remaining, self.long_done, die, long.token)

    def long_done(self, die, token):
        state = self.die_state[die]
        long = state.long
        if long is None or long.token != token:
            return
        command = long.command
        header = command.header
        state.long = None
        command.applied = True
        if command.kind == DIE_PROGRAM:
            wl = header["page"] // 3
            failed = self.nand.program(die, header["planes"], header["block"], wl, command.contents)
            self.programs.append(
                ProgramRecord(
                    self.cycle,
                    die,
                    header["planes"],
                    header["block"],
                    wl,
                    header["unit"],
                    sum(beat["source"] == SOURCE_HANDLE for beat in command.beats),
                    sum(beat["source"] == SOURCE_DRAM for beat in command.beats),
                    sum(beat["source"] == SOURCE_PAD for beat in command.beats),
                )
            )
            result = DIE_PROGRAM_FAIL if failed else DIE_OK
        else:
            failed = self.nand.erase(die, header["planes"], header["block"])
            self.erases.append((self.cycle, die, header["planes"], header["block"], header["unit"], failed))
            result = DIE_ERASE_FAIL if failed else DIE_OK
        fields = {
            "unit": header["unit"],
            "index": header["index"],
            "die": die,
            "result": result,
            "slot": 0,
            "last": 1,
            "failed_planes": failed,
            "corrected": 0,
            "handle": 0,
            "oob_lba": 0,
            "oob_seq": 0,
        }
        self.post_status(command, fields)
        self.try_start(die)

    # die status port
    def post_status(self, command, fields):
        if command.discard or command.epoch != self.epoch:
            return
        command.status_pending += 1
        self.die_state[command.die].statuses += 1
        self.statuses.append(Status(fields, command))

    def status_word(self, in_reset):
        """Returns (valid, word) to drive for the coming cycle."""
        if in_reset:
            return 0, 0
        if self.presenting is None and self.statuses and self.rng.random() < self.status_probability:
            candidates = []
            seen = set()
            for index, status in enumerate(self.statuses):
                if id(status.command) not in seen and id(status.command) not in self.held_statuses:
                    candidates.append(index)
                seen.add(id(status.command))
            if candidates:
                self.presenting = self.statuses.pop(self.rng.choice(candidates))
        if self.presenting is None:
            return 0, 0
        return 1, self.presenting.word

    def sample_status(self, ready):
        if self.presenting is None or not ready:
            return
        status = self.presenting
        self.presenting = None
        self.inputs_stale = True
        command = status.command
        command.status_pending -= 1
        self.die_state[command.die].statuses -= 1
        if status.fields["handle"]:
            self.buffers.channel_to_block(status.fields["handle"])
        if command.kind != DIE_READ and command in self.unconfirmed:
            self.unconfirmed.remove(command)
        for listener in self.listeners["status"]:
            listener(status, self.cycle)

    # ready and idle inputs
    def die_idle(self, die):
        state = self.die_state[die]
        return not (state.queue or state.partial or state.long or state.reads_active or state.statuses)

    def random_mask(self, probability):
        """Each of the die bits is set with the probability, quantized to 1/16."""
        everything = (1 << self.dies) - 1
        if probability >= 1.0:
            return everything
        steps = int(probability * 16 + 0.5)
        mask = 0
        for bit in range(4):
            draw = self.rng.getrandbits(self.dies)
            mask = (mask | draw) if steps >> bit & 1 else (mask & draw)
        return mask

    def drive_die_inputs(self):
        # the per-die scan runs only after the queues changed, because at full size it dominates each cycle
        settings = (self.queue_limit, frozenset(self.held_dies))
        if self.inputs_stale or settings != self.input_settings:
            self.inputs_stale = False
            self.input_settings = settings
            previous = self.ready_open
            self.ready_open = 0
            self.idle_now = 0
            for die, state in enumerate(self.die_state):
                if len(state.queue) + (state.partial is not None) < self.queue_limit and die not in self.held_dies:
                    self.ready_open |= 1 << die
                    if not previous >> die & 1:
                        self.ready_since[die] = self.cycle
                if not (state.queue or state.partial or state.long or state.reads_active or state.statuses):
                    self.idle_now |= 1 << die
        idle = self.idle_now
        ready = self.ready_open & self.random_mask(self.ready_probability)
        self.ready_driven = ready
        self.idle_driven = idle
        if idle == (1 << self.dies) - 1:
            self.all_idle_since_reset = True
        return ready, idle

    def all_idle(self):
        return all(self.die_idle(die) for die in range(self.dies)) and self.presenting is None

    # reset and power cut
    def reset(self):
        """The channel controllers reset with the block: partial and queued commands go, running ones finish silently."""
        self.epoch += 1
        self.inputs_stale = True
        for state in self.die_state:
            if state.partial is not None and state.partial in self.unconfirmed:
                self.unconfirmed.remove(state.partial)
            state.partial = None
            for command in state.queue:
                if command in self.unconfirmed:
                    self.unconfirmed.remove(command)
            state.queue.clear()
            if state.long is not None:
                state.long.command.discard = True
        for status in self.statuses + ([self.presenting] if self.presenting else []):
            if status.fields["handle"]:
                self.buffers.channel_drop(status.fields["handle"])
            status.command.status_pending -= 1
            self.die_state[status.command.die].statuses -= 1
        self.statuses.clear()
        self.presenting = None
        for command in self.die_commands:
            if command.started and not command.applied:
                command.discard = True
        for die in range(self.dies):
            self.try_start(die)
        self.all_idle_since_reset = False

    def power_cut(self):
        """Loses every unconfirmed program and erase as the interface specification describes."""
        self.inputs_stale = True
        for command in self.unconfirmed:
            if not command.started:
                continue
            header = command.header
            die = command.die
            if command.kind == DIE_PROGRAM:
                wl = header["page"] // 3
                done = 0
                for plane in range(self.geometry.planes):
                    if not header["planes"] >> plane & 1:
                        continue
                    for level in range(LEVELS):
                        page = Page(slots=[command.contents[done + slot] for slot in range(SLOTS_PER_PAGE)])
                        done += SLOTS_PER_PAGE
                        self.nand.tear_page((die, plane, header["block"], 3 * wl + level), page, self.rng)
            else:
                for plane in range(self.geometry.planes):
                    if not header["planes"] >> plane & 1:
                        continue
                    for page in range(3 * self.geometry.wls):
                        self.nand.tear_page((die, plane, header["block"], page), None, self.rng)
        self.unconfirmed.clear()
        self.events.clear()

        # read buffers not yet passed to the block go with the power
        for status in self.statuses + ([self.presenting] if self.presenting else []):
            if status.fields["handle"]:
                self.buffers.channel_drop(status.fields["handle"])
        self.statuses.clear()
        self.presenting = None
        self.epoch += 1
        for index in range(self.dies):
            self.die_state[index] = DieState(plane_busy_until=[0] * self.geometry.planes)
        self.channel_free = [0] * CHANNELS
        self.all_idle_since_reset = False
