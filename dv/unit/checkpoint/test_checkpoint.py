import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from tb.runner import run_unit
SEED = 11

# one image superblock at full membership in "wide", three in "narrow"
GEOMETRIES = {
    "wide": {"NUM_DIES": 4, "NUM_PLANES": 2, "NUM_SBS": 16, "NUM_WLS": 4, "NUM_LBAS": 300000},
    "narrow": {"NUM_DIES": 2, "NUM_PLANES": 1, "NUM_SBS": 16, "NUM_WLS": 2, "NUM_LBAS": 100000},
}

PAGE = 4096
ENTRY = 16
MAP_PAGE = 0x1000
BITMAP_PAGE = 0x4000
BAD_BLOCK_PAGE = 0x0800
READ_COUNT_PAGE = 0x0900
SCRATCH_PAGE = 0x0A00
ROOT_STAGING = (SCRATCH_PAGE + 0x1FE) * PAGE

# interface specification formats
ROOT_MAGIC = 0xD5F2
EXCLUDE_ENTRY = 94
STREAMS = 3
CHECKPOINT_SBS = 4
DIE_PROGRAM, DIE_ERASE = 1, 2
SOURCE_DRAM, SOURCE_PAD = 1, 2
UNIT_CKPT = 4
OK, PROGRAM_FAIL, ERASE_FAIL = 0, 1, 2
SB_UPDATE_STATE, SB_UPDATE_UNPROTECT = 0, 2
SB_GATED, SB_CLOSED, SB_OPEN = 4, 2, 1
SB_OP_CLOSE, SB_OP_PROTECT = 3, 4


def geometry():
    return {name: int(os.environ[name]) for name in GEOMETRIES["wide"]}


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def ceil_div(value, unit):
    return (value + unit - 1) // unit


def image_slots(g, fresh):
    """DRAM address of every image slot in image order (Checkpoint image)."""
    slots = []
    if not fresh:
        slots += [MAP_PAGE * PAGE + PAGE * j for j in range(ceil_div(g["NUM_LBAS"], 1024))]
        for block in range(g["NUM_SBS"]):
            base = BITMAP_PAGE * PAGE + block * 256 * 1024
            slots += [base + PAGE * j for j in range(ceil_div(3 * g["NUM_WLS"], 32))]
    slots += [BAD_BLOCK_PAGE * PAGE + PAGE * j for j in range(ceil_div(g["NUM_SBS"], 128))]
    slots += [READ_COUNT_PAGE * PAGE + PAGE * j for j in range(ceil_div(g["NUM_SBS"], 8))]
    slots += [SCRATCH_PAGE * PAGE + PAGE * j for j in range(ceil_div(g["NUM_SBS"], 512))]
    return slots


def pack_cursor(root_sb, wl, die, full, excluded, root_seq):
    return (root_sb << 113) | (wl << 103) | (die << 97) | (full << 96) | (excluded << 32) | root_seq


def unpack_cursor(value):
    return {
        "root_sb": field(value, 113, 113),
        "wl": field(value, 112, 103),
        "die": field(value, 102, 97),
        "full": field(value, 96, 96),
        "excluded": field(value, 95, 32),
        "root_seq": field(value, 31, 0),
    }


def pack_position(sb, wl, die, valid, members):
    return (sb << 273) | (wl << 263) | (die << 257) | (valid << 256) | members


def pack_committed(s0, sbs, streams):
    value = s0
    value = (value << 3) | len(sbs)
    padded = list(sbs) + [0] * (CHECKPOINT_SBS - len(sbs))
    for sb in reversed(padded):
        value = (value << 10) | sb
    for position in reversed(streams):
        value = (value << 283) | pack_position(*position)
    return value


def unpack_committed(value):
    streams = []
    for stream in range(STREAMS):
        position = field(value, 283 * stream + 282, 283 * stream)
        streams.append((field(position, 282, 273), field(position, 272, 263), field(position, 262, 257),
                        field(position, 256, 256), field(position, 255, 0)))
    base = 283 * STREAMS
    sbs = [field(value, base + 10 * index + 9, base + 10 * index) for index in range(CHECKPOINT_SBS)]
    used = field(value, base + 42, base + 40)
    s0 = field(value, base + 74, base + 43)
    return {"s0": s0, "sbs": sbs[:used], "streams": streams}


def members_of(g, bad):
    """Member mask of a superblock from its bad (die, plane) set."""
    mask = 0
    for die in range(g["NUM_DIES"]):
        for plane in range(g["NUM_PLANES"]):
            if (die, plane) not in bad:
                mask |= 1 << (4 * die + plane)
    return mask


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.g = geometry()
        self.rng = random.Random(SEED)
        zero = (
            "request", "gc_request", "stream_open", "dwl_open_valid", "dwl_open", "dwl_done_valid", "dwl_done",
            "clean_done", "writeback_fail", "pool_grant_valid", "pool_grant_sb", "sb_event_valid", "sb_event_op",
            "sb_event_previous", "sb_event", "barrier_done", "cursor_load", "cursor_in", "committed_load",
            "committed_in", "mount_root_valid", "mount_checkpoint_valid", "mount_positions", "format_valid", "status_valid", "status", "read_error",
            "write_error", "seq_next", "enable", "pool_req_ready", "stream_sb", "table_read_ready",
            "table_report_valid", "table_report", "gc_active", "no_victim",
        )
        for name in zero:
            getattr(dut, name).value = 0
        dut.map_page.value = MAP_PAGE
        dut.bitmap_page.value = BITMAP_PAGE
        dut.bad_block_page.value = BAD_BLOCK_PAGE
        dut.read_count_page.value = READ_COUNT_PAGE
        dut.scratch_page.value = SCRATCH_PAGE
        dut.checkpoint_opens.value = 0
        dut.span_ok.value = 1
        dut.tracker_idle.value = 1
        dut.sb_update_ready.value = 1
        dut.barrier_ready.value = 1
        dut.die_ready.value = (1 << 64) - 1
        dut.die_idle.value = (1 << 64) - 1
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.bad = {}
        # member mask of each stream superblock as the allocator opened it
        self.open_members = {}
        self.pool = []
        self.fail_programs = set()
        self.fail_erases = set()
        self.clean_delay = 20
        # superblock records the tracker would report, 42 bits each
        self.sb_info = {sb: self.rng.getrandbits(42) for sb in range(self.g["NUM_SBS"])}
        self.reports = []
        self.writeback_fail_in_clean = False
        self.reset_log()
        cocotb.start_soon(self.monitor())

    def reset_log(self):
        self.nand = {}
        self.erases = []
        self.programs = []
        self.updates = []
        self.barriers = []
        self.events = []
        self.s0_loads = []
        self.media_failures = []
        self.open_command = {}
        self.statuses = []
        self.status_current = None
        self.pending_clean = None
        self.pending_barrier = None
        self.grant_next = None
        self.cycle = 0

    def event(self, name, value=None):
        self.events.append((self.cycle, name, value))

    def names(self):
        return [name for _, name, _ in self.events]

    def write_bad_blocks(self):
        """Bad-block table rows (DRAM layout, bit j = b x 256 + d x 4 + p)."""
        for block in range(self.g["NUM_SBS"]):
            row = 0
            for die, plane in self.bad.get(block, set()):
                row |= 1 << (4 * die + plane)
            self.ram.write(BAD_BLOCK_PAGE * PAGE + 32 * block, row.to_bytes(32, "little"))

    def fill_image_sources(self, fresh):
        for address in image_slots(self.g, fresh):
            if address >= BAD_BLOCK_PAGE * PAGE and address < (BAD_BLOCK_PAGE + 1) * PAGE:
                continue
            self.ram.write(address, self.rng.randbytes(PAGE))
        self.write_bad_blocks()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)

    # die side
    def take_beat(self, die, first, last, beat):
        if first:
            kind = field(beat, 127, 126)
            command = {
                "kind": kind, "die": field(beat, 125, 120), "unit": field(beat, 119, 117),
                "index": field(beat, 116, 104), "planes": field(beat, 101, 98), "block": field(beat, 97, 88),
                "page": field(beat, 87, 77), "slots": [], "cycle": self.cycle,
            }
            assert command["die"] == die, "header die differs from the beat die"
            assert command["unit"] == UNIT_CKPT, "checkpoint command with another context unit"
            self.open_command[die] = command
        else:
            assert die in self.open_command, f"slot beat for die {die} with no header"
            self.open_command[die]["slots"].append(
                (field(beat, 127, 126), field(beat, 125, 92), field(beat, 75, 44), field(beat, 43, 12)))
        if last:
            command = self.open_command.pop(die)
            self.finish_command(command)

    def finish_command(self, command):
        die, block = command["die"], command["block"]
        result = OK
        # a failure names the lowest plane of the command
        lowest = command["planes"] & -command["planes"]
        if command["kind"] == DIE_ERASE:
            self.erases.append((die, block, command["planes"]))
            for key in [key for key in self.nand if key[0] == die and key[2] == block and
                        (command["planes"] >> key[1]) & 1]:
                del self.nand[key]
            if (die, block) in self.fail_erases:
                result = ERASE_FAIL
        else:
            assert command["kind"] == DIE_PROGRAM, "checkpoint read"
            wl = command["page"] // 3
            assert command["page"] == 3 * wl, "program page is not a lower page"
            planes = [plane for plane in range(4) if (command["planes"] >> plane) & 1]
            assert len(command["slots"]) == 12 * len(planes), "program slot count"
            self.programs.append((die, block, wl, command["planes"]))
            index = 0
            for plane in planes:
                for level in range(3):
                    for slot in range(4):
                        source, address, lba, seq = command["slots"][index]
                        index += 1
                        assert lba == 0xFFFF_FFFF and seq == 0, "checkpoint slot with an out-of-band LBA"
                        data = self.ram.read(address, PAGE) if source == SOURCE_DRAM else None
                        assert source in (SOURCE_DRAM, SOURCE_PAD), "checkpoint slot from a buffer"
                        self.nand[(die, plane, block, 3 * wl + level, slot)] = data
            if (die, block, wl) in self.fail_programs:
                result = PROGRAM_FAIL
        status = (UNIT_CKPT << 117) | (command["index"] << 104) | (die << 98) | (result << 95) | (1 << 92)
        if result != OK:
            status |= lowest << 88
        self.statuses.append((self.cycle + self.rng.randint(2, 12), status))

    async def monitor(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not dut.rst_n.value:
                self.open_command = {}
                self.statuses = []
                self.status_current = None
                continue

            # one-cycle pulses end here
            dut.clean_done.value = 0
            dut.writeback_fail.value = 0
            dut.barrier_done.value = 0
            dut.pool_grant_valid.value = 0
            if self.grant_next is not None:
                dut.pool_grant_valid.value = 1
                dut.pool_grant_sb.value = self.grant_next
                self.grant_next = None
            if self.pending_clean is not None:
                if self.writeback_fail_in_clean and self.cycle == self.pending_clean - 5:
                    dut.writeback_fail.value = 1
                if self.cycle >= self.pending_clean:
                    dut.clean_done.value = 1
                    self.event("clean_done")
                    self.pending_clean = None
            if self.pending_barrier is not None and self.cycle >= self.pending_barrier:
                dut.barrier_done.value = 1
                self.event("barrier_done")
                self.pending_barrier = None
            dut.pool_req_ready.value = int(bool(self.pool))
            read_ready = int(self.rng.random() < 0.7)
            dut.table_read_ready.value = read_ready
            dut.table_report_valid.value = 0
            if self.reports and self.reports[0][0] <= self.cycle:
                _, sb = self.reports.pop(0)
                dut.table_report_valid.value = 1
                dut.table_report.value = (sb << 42) | self.sb_info[sb]
            dut.sb_update_ready.value = int(self.rng.random() < 0.7)
            ready = 0
            for die in range(64):
                if self.rng.random() < 0.8:
                    ready |= 1 << die
            dut.die_ready.value = ready

            if self.status_current is None:
                due = [item for item in self.statuses if item[0] <= self.cycle]
                if due:
                    self.status_current = due[0]
                    self.statuses.remove(due[0])
            if self.status_current is not None:
                dut.status_valid.value = 1
                dut.status.value = self.status_current[1]
            else:
                dut.status_valid.value = 0

            await ReadOnly()
            if self.status_current is not None and dut.status_ready.value:
                self.status_current = None
            if dut.die_valid.value:
                die = int(dut.die_id.value)
                assert (ready >> die) & 1, "beat for a die that is not ready"
                self.take_beat(die, int(dut.die_first.value), int(dut.die_last.value), int(dut.die_beat.value))
            if dut.table_read_valid.value and read_ready:
                self.reports.append((self.cycle + 2, int(dut.table_read_sb.value)))
            if dut.clean_start.value:
                self.event("clean_start")
                self.pending_clean = self.cycle + self.clean_delay
            if dut.pool_req_valid.value and self.pool:
                sb = self.pool.pop(0)
                self.grant_next = sb
                self.event("pool", sb)
            if dut.sb_update_valid.value and self.sb_update_ready_value():
                value = int(dut.sb_update.value)
                self.updates.append((field(value, 14, 13), field(value, 12, 3), field(value, 2, 0)))
                self.event("update", self.updates[-1])
            if dut.barrier_valid.value:
                self.barriers.append(int(dut.barrier_target.value))
                self.event("barrier", self.barriers[-1])
                self.pending_barrier = self.cycle + 15
            if dut.s0_load.value:
                self.s0_loads.append(int(dut.s0.value))
            if dut.media_fail_valid.value:
                value = int(dut.media_fail.value)
                self.media_failures.append((int(dut.media_fail_erase.value), field(value, 29, 24), field(value, 23, 14),
                                            field(value, 13, 4), field(value, 3, 0)))
            for name in ("done", "fail", "root_done", "root_fail"):
                if getattr(dut, name).value:
                    self.event(name)

    def sb_update_ready_value(self):
        return int(self.dut.sb_update_ready.value)

    async def pulse(self, name, value=None, value_name=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        if value_name is not None:
            getattr(dut, value_name).value = value
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def handshake(self, valid, ready):
        dut = self.dut
        await FallingEdge(dut.clk)
        getattr(dut, valid).value = 1
        while True:
            await ReadOnly()
            taken = int(getattr(dut, ready).value)
            await FallingEdge(dut.clk)
            if taken:
                break
        getattr(dut, valid).value = 0

    async def wait_event(self, names, limit=40000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            for _, name, _ in self.events:
                if name in names:
                    await ClockCycles(self.dut.clk, 40)
                    return name
        raise AssertionError(f"none of {names} within {limit} cycles")

    async def idle(self, limit=2000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not self.dut.checkpointing.value and not self.statuses and self.status_current is None:
                await FallingEdge(self.dut.clk)
                return
        raise AssertionError("checkpoint unit did not return to idle")

    # checks from the specification
    def expected_image_pages(self, sbs, fresh):
        """(die, plane, block, page, slot) -> DRAM address or None for padding, in image order."""
        g = self.g
        slots = image_slots(g, fresh)
        layout = {}
        index = 0
        for block in sbs:
            bad = self.bad.get(block, set())
            for wl in range(g["NUM_WLS"]):
                for die in range(g["NUM_DIES"]):
                    planes = [plane for plane in range(g["NUM_PLANES"]) if (die, plane) not in bad]
                    if not planes or index >= len(slots):
                        continue
                    for plane in planes:
                        for level in range(3):
                            for slot in range(4):
                                key = (die, plane, block, 3 * wl + level, slot)
                                layout[key] = slots[index] if index < len(slots) else None
                                index += 1
        return layout, index >= len(slots)

    def check_table(self):
        """Superblock table at SCRATCH_BASE + 8b (DRAM layout), written before the image."""
        for sb in range(self.g["NUM_SBS"]):
            word = int.from_bytes(self.ram.read(SCRATCH_PAGE * PAGE + 8 * sb, 8), "little")
            assert word == self.sb_info[sb], f"superblock table word {sb} is {word:#x}"

    def check_image(self, sbs, fresh):
        layout, complete = self.expected_image_pages(sbs, fresh)
        assert complete, "the image does not fit the superblocks given"
        for key, address in layout.items():
            assert key in self.nand, f"image slot {key} not programmed"
            if address is None:
                assert self.nand[key] is None, f"slot {key} past the image end is not padding"
            else:
                assert self.nand[key] == self.ram.read(address, PAGE), f"slot {key} differs from DRAM {address:#x}"
        programmed = {key for key in self.nand if key[2] in sbs}
        assert programmed == set(layout), "slots programmed outside the image die word lines"

    def root_slot(self, root_sb, wl, die):
        assert (die, 0, root_sb, 3 * wl, 0) in self.nand, f"no root at superblock {root_sb} wl {wl} die {die}"
        for level in range(3):
            for slot in range(4):
                if (level, slot) != (0, 0):
                    assert self.nand[(die, 0, root_sb, 3 * wl + level, slot)] is None, "root padding"
        for plane in range(1, 4):
            assert (die, plane, root_sb, 3 * wl, 0) not in self.nand, "root program on a plane other than 0"
        data = self.nand[(die, 0, root_sb, 3 * wl, 0)]
        return [int.from_bytes(data[ENTRY * n:ENTRY * (n + 1)], "little") for n in range(PAGE // ENTRY)]

    def check_root(self, entries, root_seq, s0, sbs, fresh, streams, excluded):
        g = self.g
        header = entries[0]
        assert field(header, 127, 112) == ROOT_MAGIC, "root magic"
        assert field(header, 111, 80) == root_seq, f"root sequence {field(header, 111, 80)}, expected {root_seq}"
        assert field(header, 79, 48) == s0, f"root S0 {field(header, 79, 48)}, expected {s0}"
        assert field(header, 47, 41) == g["NUM_DIES"] and field(header, 40, 38) == g["NUM_PLANES"]
        assert field(header, 37, 27) == g["NUM_SBS"] and field(header, 26, 17) == g["NUM_WLS"]
        assert field(header, 16, 14) == len(sbs), "checkpoint superblock count"
        assert field(header, 13, 13) == int(fresh), "fresh flag"
        assert field(header, 12, 0) == 0
        for index in range(CHECKPOINT_SBS):
            entry = entries[1 + 3 * index]
            if index < len(sbs):
                assert field(entry, 127, 118) == sbs[index] and field(entry, 101, 101) == 1
                assert field(entry, 117, 102) == 0, "checkpoint superblock entry with a word line or die"
                mask = entries[2 + 3 * index] | (entries[3 + 3 * index] << 128)
                assert mask == members_of(g, self.bad.get(sbs[index], set())), "checkpoint member mask"
            else:
                assert entry == 0 and entries[2 + 3 * index] == 0 and entries[3 + 3 * index] == 0
        for stream, (sb, wl, die) in enumerate(streams):
            entry = entries[13 + 3 * stream]
            assert field(entry, 127, 118) == sb, f"stream {stream} superblock {field(entry, 127, 118)}, expected {sb}"
            assert field(entry, 117, 108) == wl, f"stream {stream} word line {field(entry, 117, 108)}, expected {wl}"
            assert field(entry, 107, 102) == die, f"stream {stream} die"
            assert field(entry, 101, 101) == 1
            mask = entries[14 + 3 * stream] | (entries[15 + 3 * stream] << 128)
            expected = self.open_members.get(sb, members_of(g, self.bad.get(sb, set())))
            assert mask == expected, f"stream {stream} member mask {mask:#x}, expected {expected:#x}"
        for index in range(22, 94):
            assert entries[index] == 0, f"root entry {index} of a checkpoint root is not zero"
        assert entries[EXCLUDE_ENTRY] == excluded, f"exclusion mask {entries[EXCLUDE_ENTRY]:#x}, expected {excluded:#x}"
        for index in range(95, 256):
            assert entries[index] == 0, f"root entry {index} is not zero"

    def set_streams(self, streams_sb):
        """Current superblock of each stream and its member mask, taken at its first open."""
        members = 0
        for stream, sb in enumerate(streams_sb):
            self.open_members.setdefault(sb, members_of(self.g, self.bad.get(sb, set())))
            members |= self.open_members[sb] << (256 * stream)
        self.dut.stream_sb.value = streams_sb[0] | (streams_sb[1] << 10) | (streams_sb[2] << 20)
        self.dut.stream_members.value = members

    async def format(self, pool, streams_sb=(2, 3, 4)):
        dut = self.dut
        dut.seq_next.value = 1
        self.set_streams(streams_sb)
        self.pool = list(pool)
        self.fill_image_sources(fresh=True)
        await self.handshake("format_valid", "format_ready")
        assert await self.wait_event(("root_done", "root_fail")) == "root_done", "format root failed"
        await self.idle()


def next_root(g, wl, die, excluded):
    """Die word line after (wl, die) in root order, skipping excluded dies, or None when full."""
    for candidate_wl in range(wl, g["NUM_WLS"]):
        first = die + 1 if candidate_wl == wl else 0
        for candidate in range(first, g["NUM_DIES"]):
            if not (excluded >> candidate) & 1:
                return candidate_wl, candidate
    return None


def root_target(g, bad, cursor):
    """Where the next root goes: the cursor, or word line 0 of the other root superblock."""
    if not cursor["full"]:
        return cursor["root_sb"], cursor["wl"], cursor["die"]
    other = 1 - cursor["root_sb"]
    die = min(d for d in range(g["NUM_DIES"]) if (d, 0) not in bad.get(other, set()))
    return other, 0, die


def taken_superblocks(bench):
    return [value for _, name, value in bench.events if name == "pool"]


def root_erase_expected(g, bad, block):
    return sorted((die, block, 1) for die in range(g["NUM_DIES"]) if (die, 0) not in bad.get(block, set()))


async def formatted(dut):
    bench = Bench(dut)
    g = bench.g
    bench.bad = {0: {(1, 0)}, 1: {(g["NUM_DIES"] - 1, 0)}, 3: {(0, g["NUM_PLANES"] - 1)}}
    await bench.reset()
    await bench.format([5])
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def format_commits_root_one(dut):
    bench = await formatted(dut)
    g = bench.g

    # both root superblocks erased on plane 0 of the dies good there, superblock 1 first
    root_erases = [erase for erase in bench.erases if erase[1] < 2]
    assert sorted(root_erases[:len(root_erase_expected(g, bench.bad, 1))]) == root_erase_expected(g, bench.bad, 1)
    assert sorted(root_erases[len(root_erase_expected(g, bench.bad, 1)):]) == root_erase_expected(g, bench.bad, 0)

    # the fresh image in superblock 5, erased on its members first
    members = members_of(g, bench.bad.get(5, set()))
    assert sorted(e for e in bench.erases if e[1] == 5) == sorted(
        (die, 5, (members >> (4 * die)) & 0xF) for die in range(g["NUM_DIES"]) if (members >> (4 * die)) & 0xF)
    bench.check_image([5], fresh=True)
    bench.check_table()

    # root 1 in superblock 0, word line 0, first die not excluded (die 0)
    excluded = 1 << 1
    entries = bench.root_slot(0, 0, 0)
    bench.check_root(entries, 1, 1, [5], True, [(2, 0, 0), (3, 0, 0), (4, 0, 0)], excluded)
    assert bench.s0_loads == [1]
    assert bench.barriers == [1], "format barrier target is not the next sequence number"
    assert bench.updates == [], "format sent a state update with no previous checkpoint"
    assert "done" not in bench.names() and "fail" not in bench.names()

    cursor = unpack_cursor(int(dut.cursor_out.value))
    wl, die = next_root(g, 0, 0, excluded)
    assert cursor == {"root_sb": 0, "wl": wl, "die": die, "full": 0, "excluded": excluded, "root_seq": 1}
    committed = unpack_committed(int(dut.committed_out.value))
    assert committed["s0"] == 1 and committed["sbs"] == [5]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def checkpoint_image_root_and_protection(dut):
    bench = await formatted(dut)
    g = bench.g
    bench.reset_log()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 1
    dut.seq_next.value = 100

    # two superblocks close protected before the start and one after the capture
    async def close(sb, protected=1):
        await FallingEdge(dut.clk)
        dut.sb_event_valid.value = 1
        dut.sb_event_op.value = SB_OP_CLOSE << (len(dut.sb_event_op) - 3)
        dut.sb_event_previous.value = (SB_OPEN << 17) | (protected << 16)
        dut.sb_event.value = (sb << 42) | (SB_CLOSED << 17) | (protected << 16)
        await FallingEdge(dut.clk)
        dut.sb_event_valid.value = 0

    await close(9)
    await close(11, protected=0)
    await close(10)
    bench.pool = [7, 8, 9, 10]
    target = root_target(g, bench.bad, unpack_cursor(int(dut.cursor_out.value)))
    await bench.pulse("request")
    while "clean_start" not in bench.names():
        await RisingEdge(dut.clk)
    await close(12)
    dut.seq_next.value = 150
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()

    names = bench.names()
    assert names.index("clean_start") < names.index("clean_done") < names.index("pool")
    assert names.index("barrier") > names.index("pool")
    taken = taken_superblocks(bench)
    bench.check_image(taken, fresh=False)
    bench.check_table()
    assert bench.barriers == [150], f"barrier target {bench.barriers}"
    entries = bench.root_slot(*target)
    bench.check_root(entries, 2, 100, taken, False, [(2, 0, 0), (3, 0, 0), (4, 0, 0)],
                     unpack_cursor(int(dut.cursor_out.value))["excluded"])
    assert bench.s0_loads == [100]
    assert bench.updates == [(SB_UPDATE_STATE, 5, SB_GATED), (SB_UPDATE_UNPROTECT, 9, SB_CLOSED),
                             (SB_UPDATE_UNPROTECT, 10, SB_CLOSED)], f"state updates {bench.updates}"
    committed = unpack_committed(int(dut.committed_out.value))
    assert committed["s0"] == 100 and committed["sbs"] == taken

    # the next checkpoint ends the protection of superblock 12 and gates the previous image
    bench.reset_log()
    bench.pool = [11, 12, 13, 14]
    dut.seq_next.value = 200
    target = root_target(g, bench.bad, unpack_cursor(int(dut.cursor_out.value)))
    await bench.pulse("gc_request")
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    assert bench.updates == [(SB_UPDATE_STATE, sb, SB_GATED) for sb in taken] + [
        (SB_UPDATE_UNPROTECT, 12, SB_CLOSED)], f"state updates {bench.updates}"
    bench.root_slot(*target)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def stream_positions_follow_unconfirmed_word_lines(dut):
    bench = await formatted(dut)
    g = bench.g
    bench.reset_log()
    dut.enable.value = 1
    dut.seq_next.value = 40

    async def dwl(name, stream, die, sb, wl, ok=1):
        await FallingEdge(dut.clk)
        value = (stream << 26) | (die << 20) | (sb << 10) | wl
        getattr(dut, name + "_valid").value = 1
        getattr(dut, name).value = value if name == "dwl_open" else (value << 1) | ok
        await FallingEdge(dut.clk)
        getattr(dut, name + "_valid").value = 0

    # hot: word line 2 started on die 1, so positions start at word line 1
    for wl in range(3):
        for die in range(g["NUM_DIES"]):
            if wl == 2 and die > 1:
                break
            await dwl("dwl_open", 0, die, 2, wl)
    # cold: moved to superblock 6 while superblock 3 still waits for its last word line
    for die in range(g["NUM_DIES"]):
        await dwl("dwl_open", 1, die, 3, g["NUM_WLS"] - 1)
    await dwl("dwl_done", 1, 0, 3, g["NUM_WLS"] - 1)
    bench.set_streams((2, 6, 4))
    await dwl("dwl_open", 1, 0, 6, 0)
    # GC: everything confirmed, then the stream moved to superblock 13 with nothing started
    await dwl("dwl_open", 2, 0, 4, 0)
    await dwl("dwl_done", 2, 0, 4, 0)
    bench.set_streams((2, 6, 13))

    bench.pool = [7, 8, 9, 10]
    target = root_target(g, bench.bad, unpack_cursor(int(dut.cursor_out.value)))
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    entries = bench.root_slot(*target)
    expected = [(2, 1, 1), (3, g["NUM_WLS"] - 2, 0), (13, 0, 0)]
    bench.check_root(entries, 2, 40, taken_superblocks(bench), False, expected,
                     unpack_cursor(int(dut.cursor_out.value))["excluded"])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def stream_positions_keep_members_at_open(dut):
    bench = await formatted(dut)
    g = bench.g
    bench.reset_log()
    dut.enable.value = 1
    dut.seq_next.value = 90
    last = g["NUM_WLS"] - 1

    async def dwl(name, stream, die, sb, wl, ok=1):
        await FallingEdge(dut.clk)
        value = (stream << 26) | (die << 20) | (sb << 10) | wl
        getattr(dut, name + "_valid").value = 1
        getattr(dut, name).value = value if name == "dwl_open" else (value << 1) | ok
        await FallingEdge(dut.clk)
        getattr(dut, name + "_valid").value = 0

    # hot: word line 0 confirmed on every die, word line 1 started on die 0
    for die in range(g["NUM_DIES"]):
        await dwl("dwl_open", 0, die, 2, 0)
        await dwl("dwl_done", 0, die, 2, 0)
    await dwl("dwl_open", 0, 0, 2, min(1, last))
    # cold: superblock 3 waits for its last word line on every die while the stream moves to
    # superblock 6, which opened without die 0 plane 0
    for die in range(g["NUM_DIES"]):
        await dwl("dwl_open", 1, die, 3, last)
    bench.bad[6] = {(0, 0)}
    bench.write_bad_blocks()
    bench.set_streams((2, 6, 4))
    await dwl("dwl_open", 1, 1, 6, 0)

    # blocks of the last die retired after superblocks 2 and 3 opened, and die 1 of superblock 6
    retired = {(g["NUM_DIES"] - 1, plane) for plane in range(g["NUM_PLANES"])}
    bench.bad[2] = set(retired)
    bench.bad[3] = bench.bad[3] | retired
    bench.bad[6] = {(0, 0)} | {(1, plane) for plane in range(g["NUM_PLANES"])}
    bench.write_bad_blocks()
    assert bench.open_members[2] != members_of(g, bench.bad[2])

    bench.pool = [7, 8, 9, 10]
    target = root_target(g, bench.bad, unpack_cursor(int(dut.cursor_out.value)))
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    entries = bench.root_slot(*target)
    expected = [(2, 0, 0), (3, max(last - 1, 0), 0), (4, 0, 0)]
    bench.check_root(entries, 2, 90, taken_superblocks(bench), False, expected,
                     unpack_cursor(int(dut.cursor_out.value))["excluded"])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def root_retry_and_superblock_switch(dut):
    bench = Bench(dut)
    g = bench.g
    last = g["NUM_DIES"] - 1
    bench.bad = {1: {(0, 0)}}
    await bench.reset()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 1
    dut.seq_next.value = 500

    # the last word line of root superblock 0, two dies from its end
    await bench.pulse("cursor_load", pack_cursor(0, g["NUM_WLS"] - 1, last - 1, 0, 0, 10), "cursor_in")
    streams = [(2, 0, 0, 1, members_of(g, set())), (3, 0, 0, 1, members_of(g, set())),
               (4, 0, 0, 1, members_of(g, set()))]
    await bench.pulse("committed_load", pack_committed(300, [9], streams), "committed_in")
    bench.set_streams((2, 3, 4))

    bench.fail_programs = {(last - 1, 0, g["NUM_WLS"] - 1)}
    bench.pool = [6, 7, 8, 9]
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    assert bench.media_failures == [(0, last - 1, 0, g["NUM_WLS"] - 1, 1)], f"root failure reports {bench.media_failures}"

    first = taken_superblocks(bench)
    entries = bench.root_slot(0, g["NUM_WLS"] - 1, last)
    bench.check_root(entries, 11, 500, first, False, [(2, 0, 0), (3, 0, 0), (4, 0, 0)], 1 << (last - 1))
    assert bench.updates[0] == (SB_UPDATE_STATE, 9, SB_GATED)
    cursor = unpack_cursor(int(dut.cursor_out.value))
    assert cursor["full"] == 1 and cursor["root_seq"] == 11

    # the next root erases superblock 1 and starts it at word line 0 of its first good die
    bench.reset_log()
    bench.pool = [10, 11, 12, 13]
    dut.seq_next.value = 600
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    assert sorted(e for e in bench.erases if e[1] < 2) == root_erase_expected(g, bench.bad, 1)
    entries = bench.root_slot(1, 0, 1)
    bench.check_root(entries, 12, 600, taken_superblocks(bench), False, [(2, 0, 0), (3, 0, 0), (4, 0, 0)], 1)
    assert bench.updates[:len(first)] == [(SB_UPDATE_STATE, sb, SB_GATED) for sb in first]
    cursor = unpack_cursor(int(dut.cursor_out.value))
    wl, die = next_root(g, 0, 1, 1)
    assert (cursor["root_sb"], cursor["wl"], cursor["die"], cursor["full"], cursor["root_seq"]) == (1, wl, die, 0, 12)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def mount_root_fills_sequence_and_exclusion(dut):
    bench = Bench(dut)
    g = bench.g
    await bench.reset()
    excluded = 1 << (g["NUM_DIES"] - 1)
    await bench.pulse("cursor_load", pack_cursor(1, 1, 0, 0, excluded, 20), "cursor_in")
    streams = [(2, 1, 0, 1, 3), (3, 0, 1, 1, 5), (4, 1, 1, 1, 7)]
    await bench.pulse("committed_load", pack_committed(900, [6, 8], streams), "committed_in")
    body = [bench.rng.getrandbits(128) for _ in range(PAGE // ENTRY)]
    bench.ram.write(ROOT_STAGING, b"".join(entry.to_bytes(ENTRY, "little") for entry in body))
    await bench.handshake("mount_root_valid", "mount_root_ready")
    assert await bench.wait_event(("root_done", "root_fail")) == "root_done"
    await bench.idle()

    entries = bench.root_slot(1, 1, 0)
    seq_mask = ((1 << 32) - 1) << 80
    assert entries[0] == (body[0] & ~seq_mask) | (21 << 80), "mount root header"
    assert entries[EXCLUDE_ENTRY] == excluded, "mount root exclusion mask"
    for index in range(1, PAGE // ENTRY):
        if index != EXCLUDE_ENTRY:
            assert entries[index] == body[index], f"mount root entry {index} changed"
    assert bench.updates == [] and "clean_start" not in bench.names() and "pool" not in bench.names()
    assert bench.s0_loads == [900]
    assert [p for p in bench.programs if p[1] >= 2] == [] and bench.erases == []
    cursor = unpack_cursor(int(dut.cursor_out.value))
    following = next_root(g, 1, 0, excluded)
    assert (cursor["root_sb"], cursor["root_seq"], cursor["full"]) == (1, 21, int(following is None))
    if following is not None:
        assert (cursor["wl"], cursor["die"]) == following


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def checkpoint_for_mount(dut):
    """A checkpoint in place of a mount root runs while the unit is disabled, takes the stream
    positions that mount gives, gates the mounted checkpoint and ends with a root done pulse."""
    bench = await formatted(dut)
    g = bench.g
    bench.reset_log()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 0
    dut.seq_next.value = 300
    positions = [(6, 0, 0), (7, g["NUM_WLS"] - 1, 0), (8, 1, 0)]
    value = 0
    for stream, (sb, wl, die) in enumerate(positions):
        entry = (sb << 273) | (wl << 263) | (die << 257) | (1 << 256) | members_of(g, bench.bad.get(sb, set()))
        value |= entry << (283 * stream)
    dut.mount_positions.value = value
    bench.pool = [10, 11, 12, 13]
    target = root_target(g, bench.bad, unpack_cursor(int(dut.cursor_out.value)))
    await bench.handshake("mount_checkpoint_valid", "mount_root_ready")
    assert await bench.wait_event(("root_done", "root_fail")) == "root_done"
    await bench.idle()

    assert "done" not in bench.names() and "fail" not in bench.names(), bench.names()
    taken = taken_superblocks(bench)
    bench.check_image(taken, fresh=False)
    entries = bench.root_slot(*target)
    bench.check_root(entries, 2, 300, taken, False, positions, unpack_cursor(int(dut.cursor_out.value))["excluded"])
    assert bench.s0_loads == [300]
    assert bench.updates == [(SB_UPDATE_STATE, 5, SB_GATED)], f"state updates {bench.updates}"
    committed = unpack_committed(int(dut.committed_out.value))
    assert committed["s0"] == 300 and committed["sbs"] == taken


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def image_needing_a_fifth_superblock_is_abandoned(dut):
    bench = await formatted(dut)
    g = bench.g
    bench.reset_log()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 1
    dut.seq_next.value = 70

    # every superblock given keeps one good block, so four cannot hold the image
    only = {(die, plane) for die in range(g["NUM_DIES"]) for plane in range(g["NUM_PLANES"])} - {(0, 0)}
    for sb in (6, 7, 8, 9, 10):
        if sb < g["NUM_SBS"]:
            bench.bad[sb] = set(only)
    bench.write_bad_blocks()
    pool = [sb for sb in (6, 7, 8, 9, 10) if sb < g["NUM_SBS"]]
    bench.pool = list(pool)
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "fail"
    await bench.idle()
    taken = [value for _, name, value in bench.events if name == "pool"]
    assert taken == pool[:4], f"superblocks taken {taken}"
    assert bench.updates == [(SB_UPDATE_STATE, sb, SB_GATED) for sb in taken]
    assert not [p for p in bench.programs if p[1] < 2], "root programmed for an abandoned checkpoint"
    assert bench.s0_loads == [] and bench.barriers == []
    assert unpack_committed(int(dut.committed_out.value))["sbs"] == [5]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def image_program_failure_is_abandoned(dut):
    bench = await formatted(dut)
    bench.reset_log()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 1
    dut.seq_next.value = 80
    bench.fail_programs = {(0, 7, 0)}
    bench.pool = [7, 8, 9, 10]
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "fail"
    await bench.idle()
    planes = next(p[3] for p in bench.programs if p[:3] == (0, 7, 0))
    assert bench.media_failures == [(0, 0, 7, 0, planes & -planes)], f"image failure reports {bench.media_failures}"
    assert bench.updates[0] == (SB_UPDATE_STATE, 7, SB_GATED)
    assert all(update[2] == SB_GATED for update in bench.updates)
    assert not [p for p in bench.programs if p[1] < 2]
    assert bench.barriers == []


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def writeback_failure_in_clean_is_abandoned(dut):
    bench = await formatted(dut)
    bench.reset_log()
    dut.enable.value = 1
    bench.writeback_fail_in_clean = True
    bench.pool = [7, 8, 9, 10]
    await bench.pulse("request")
    assert await bench.wait_event(("done", "fail")) == "fail"
    await bench.idle()
    assert "pool" not in bench.names() and bench.programs == [] and bench.updates == []


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def triggers(dut):
    bench = await formatted(dut)
    bench.reset_log()

    async def started():
        for _ in range(200):
            await RisingEdge(dut.clk)
            if "clean_start" in bench.names():
                return True
        return False

    # nothing starts while unmounted
    dut.enable.value = 0
    dut.span_ok.value = 0
    assert not await started()
    dut.enable.value = 1
    assert await started(), "span mark did not start a checkpoint once mounted"
    dut.span_ok.value = 1
    bench.pool = [7, 8, 9, 10]
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()

    # superblock opens, counted since the last start
    bench.reset_log()
    dut.checkpoint_opens.value = 3
    for _ in range(2):
        await bench.pulse("stream_open")
    assert not await started()
    await bench.pulse("stream_open")
    assert await started(), "third open did not start a checkpoint"
    bench.pool = [11, 12, 13, 14]
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    dut.checkpoint_opens.value = 0

    # register requests while one runs are held as one
    bench.reset_log()
    bench.pool = list(range(6, 14))
    await bench.pulse("request")
    assert await started()
    await bench.pulse("request")
    await bench.pulse("request")
    for _ in range(40000):
        await RisingEdge(dut.clk)
        if bench.names().count("done") == 2:
            break
    await bench.idle()
    assert bench.names().count("clean_start") == 2, "requests during a checkpoint were not held as one"
    assert "fail" not in bench.names()
    bench.reset_log()
    assert not await started()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def protections_blocking_reclaim_start_a_checkpoint(dut):
    bench = await formatted(dut)
    bench.reset_log()
    bench.fill_image_sources(fresh=False)
    dut.enable.value = 1

    async def started():
        for _ in range(200):
            await RisingEdge(dut.clk)
            if "clean_start" in bench.names():
                return True
        return False

    async def close(sb):
        await FallingEdge(dut.clk)
        dut.sb_event_valid.value = 1
        dut.sb_event_op.value = SB_OP_CLOSE << (len(dut.sb_event_op) - 3)
        dut.sb_event_previous.value = (SB_OPEN << 17) | (1 << 16)
        dut.sb_event.value = (sb << 42) | (SB_CLOSED << 17) | (1 << 16)
        await FallingEdge(dut.clk)
        dut.sb_event_valid.value = 0

    # nothing protected, or GC not active, or a victim left: no start
    dut.gc_active.value = 1
    dut.no_victim.value = 1
    assert not await started(), "a checkpoint started with no protection to end"
    await close(9)
    dut.gc_active.value = 0
    assert not await started(), "a checkpoint started while GC was not active"
    dut.gc_active.value = 1
    dut.no_victim.value = 0
    assert not await started(), "a checkpoint started while a victim was eligible"

    # all three hold
    dut.no_victim.value = 1
    assert await started(), "protections blocking reclaim did not start a checkpoint"
    bench.pool = [7, 8, 9, 10]
    assert await bench.wait_event(("done", "fail")) == "done"
    await bench.idle()
    assert (SB_UPDATE_UNPROTECT, 9, SB_CLOSED) in bench.updates, f"state updates {bench.updates}"

    # the queue is empty again, so no further checkpoint follows
    bench.reset_log()
    assert not await started(), "a checkpoint started after the protections had ended"
    dut.gc_active.value = 0
    dut.no_victim.value = 0


@pytest.mark.parametrize("name", sorted(GEOMETRIES))
def test_checkpoint(name):
    parameters = GEOMETRIES[name]
    shell = Path(__file__).with_name("tb_checkpoint.sv")
    run_unit("tb_checkpoint", "test_checkpoint", f"unit_checkpoint/{name}", ["port.f", "checkpoint.f"], [shell],
             parameters, seed=SEED, extra_env={key: str(value) for key, value in parameters.items()}, expected=12)
