import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from tb.runner import run_unit
SEED = 7

GEOMETRIES = {
    "small": {"NUM_DIES": 4, "NUM_PLANES": 2, "NUM_SBS": 16, "NUM_WLS": 8, "NUM_LBAS": 100000},
}

PAGE = 4096
ENTRY = 16
MAP_PAGE = 0x100
BITMAP_PAGE = 0x400
BAD_BLOCK_PAGE = 0x080
READ_COUNT_PAGE = 0xA00
SORT_PAGE = 0xC00
SORT_SIZE = 4
SCRATCH_PAGE = 0x1000
# working pages of the scratch region (interface specification, DRAM layout)
ROOT_PAGE = SCRATCH_PAGE + 0x1FC
SUMMARY_PAGE = SCRATCH_PAGE + 0x1FD
PROGRESS_CYCLES = 10_000
MOUNT_ID = 0b1_100_00
MOUNT_UNIT = 5
ROOT_MAGIC = 0xD5F2
DIE_READ = 0
OK, UNCORRECTABLE, ERASED = 0, 3, 4
FATAL_NO_ROOT = 3
FATAL_ROOT_PARAMETERS = 4
FATAL_CHECKPOINT_READ = 5
FATAL_ROOT_WRITE = 6
FATAL_SEQ_REPEATED = 8
DIE_PROGRAM = 1
DIE_ERASE = 2
PROGRAM_FAIL = 1
ERASE_FAIL = 2
FATAL_NO_OPEN_PLACE = 1
FATAL_NO_SUPERBLOCK = 2
SOURCE_DRAM, SOURCE_PAD = 1, 2
STAGING_PAGE = SCRATCH_PAGE + 0x1FE
SB_FREE, SB_OPEN, SB_CLOSED, SB_COLLECTING, SB_CHECKPOINT, SB_ROOT, SB_QUARANTINE = 0, 1, 2, 3, 5, 6, 7
SUMMARY_MAGIC = 0xD5F1
CONTROL_OPEN, CONTROL_RETIRE = 1, 2


def geometry():
    return {name: int(os.environ[name]) for name in GEOMETRIES["small"]}


RESUME_W = 1 + 10 + 10 + 256 + 64


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# root slot (interface specification, Root slot)
def root_header(root_seq, s0, g, checkpoint_sbs, fresh=False):
    return (
        (ROOT_MAGIC << 112) | (root_seq << 80) | (s0 << 48) | (g["NUM_DIES"] << 41) | (g["NUM_PLANES"] << 38)
        | (g["NUM_SBS"] << 27) | (g["NUM_WLS"] << 17) | (checkpoint_sbs << 14) | (int(fresh) << 13)
    )


def position_entries(sb, wl, die, valid, members):
    entry = (sb << 118) | (wl << 108) | (die << 102) | (int(valid) << 101)
    return [entry, members & ((1 << 128) - 1), members >> 128]


def members_of(pairs):
    mask = 0
    for die, plane in pairs:
        mask |= 1 << (die * 4 + plane)
    return mask


def root_slot(root_seq, g, checkpoint, excluded):
    entries = [0] * 256
    entries[0] = root_header(root_seq, checkpoint["s0"], g, len(checkpoint["sbs"]), checkpoint.get("fresh", False))
    for index, (sb, members) in enumerate(checkpoint["sbs"]):
        entries[1 + 3 * index:4 + 3 * index] = position_entries(sb, 0, 0, True, members)
    for stream, position in enumerate(checkpoint["streams"]):
        entries[13 + 3 * stream:16 + 3 * stream] = position_entries(*position)
    for stream, positions in checkpoint.get("resume", {}).items():
        for index, position in enumerate(positions):
            first = 22 + 24 * stream + 3 * index
            entries[first:first + 3] = position_entries(*position)
    entries[94] = excluded
    return b"".join(value.to_bytes(ENTRY, "little") for value in entries)


# checkpoint image (interface specification, Checkpoint image)
def image_parts(g, fresh=False):
    parts = []
    if not fresh:
        parts.append(("map", MAP_PAGE * PAGE, -(-g["NUM_LBAS"] // 1024)))
        for sb in range(g["NUM_SBS"]):
            parts.append((f"bitmap{sb}", BITMAP_PAGE * PAGE + sb * 256 * 1024, -(-3 * g["NUM_WLS"] // 32)))
    parts.append(("bad blocks", BAD_BLOCK_PAGE * PAGE, -(-g["NUM_SBS"] // 128)))
    parts.append(("read counts", READ_COUNT_PAGE * PAGE, -(-g["NUM_SBS"] // 8)))
    parts.append(("superblock table", SCRATCH_PAGE * PAGE, -(-g["NUM_SBS"] // 512)))
    return parts


def image_pages(g, checkpoint_sbs):
    """Pages of the image in order: superblock list, die word line in stream order, member planes, level."""
    for sb, members in checkpoint_sbs:
        for wl in range(g["NUM_WLS"]):
            for die in range(g["NUM_DIES"]):
                for plane in range(g["NUM_PLANES"]):
                    if members >> (die * 4 + plane) & 1:
                        for level in range(3):
                            yield die, plane, sb, 3 * wl + level


class Nand:
    """Slots by (die, plane, block, page, slot): ('ok', data) or ('uncorrectable',); absent slots read erased."""

    def __init__(self):
        self.slots = {}

    def program(self, die, plane, block, page, slot, data):
        self.slots[(die, plane, block, page, slot)] = ("ok", data)

    def spoil(self, die, plane, block, page, slot):
        self.slots[(die, plane, block, page, slot)] = ("uncorrectable",)

    def read(self, key):
        return self.slots.get(key, ("erased",))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.g = geometry()
        self.nand = Nand()
        for name, value in (
            ("map_page", MAP_PAGE), ("bitmap_page", BITMAP_PAGE), ("bad_block_page", BAD_BLOCK_PAGE),
            ("read_count_page", READ_COUNT_PAGE), ("sort_page", SORT_PAGE), ("sort_size", SORT_SIZE),
            ("scratch_page", SCRATCH_PAGE),
        ):
            getattr(dut, name).value = value
        for name in ("start", "ar_hold", "die_ready", "die_ready_bits", "die_open", "status_valid", "status", "rebuild_ready", "mount_root_ready",
                     "root_done", "root_fail", "no_superblock",
                     "replay_ready"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        # a generator of its own keeps the scenario draws independent of the pauses
        self.stalls = random.Random(SEED + 1)
        for channel in (self.ram.read_if.ar_channel, self.ram.read_if.r_channel, self.ram.write_if.aw_channel,
                        self.ram.write_if.w_channel, self.ram.write_if.b_channel):
            channel.set_pause_generator(self.pauses())
        self.cycle = 0
        self.reads = []
        self.dram_reads = []
        self.reads_open = []
        self.overlapped_bitmap_reads = 0
        self.pending = []
        self.events = []
        self.cursors = []
        self.committed = []
        self.rebuilt = []
        self.programs = []
        self.erases = []
        self.erase_failures = set()
        self.program_failures = {}
        self.pad_failures = []
        self.open_programs = {}
        self.root_requests = []
        self.checkpoint_requests = []
        self.answer_at = None
        self.root_answer = "done"
        self.seq_loads = []
        self.replays = []
        self.resumes = []
        self.resume_masks = []
        self.lost = 0
        self.start_cycle = None
        self.done_cycle = None
        self.last_progress = 0
        self.ready_probability = 0.7
        cocotb.start_soon(self.monitor())

    def pauses(self):
        while True:
            yield self.stalls.random() < 0.3

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles, rising=False)
        self.dut.rst_n.value = 1
        self.pending = []
        await FallingEdge(self.dut.clk)

    async def monitor(self):
        dut = self.dut
        status_up = None
        accepted = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if accepted:
                status_up = None
                dut.status_valid.value = 0
            ready_bits = 0
            for die in range(self.g["NUM_DIES"]):
                if random.random() < self.ready_probability:
                    ready_bits |= 1 << die
            dut.die_ready_bits.value = ready_bits
            dut.die_ready.value = 1
            dut.rebuild_ready.value = int(random.random() < 0.5)
            dut.mount_root_ready.value = int(random.random() < 0.3)
            dut.root_done.value = 0
            dut.root_fail.value = 0
            # the valid tracker holds no_superblock for as long as the checkpoint's request waits
            if self.root_answer == "no_superblock":
                dut.no_superblock.value = int(self.answer_at is not None and self.cycle >= self.answer_at)
            elif self.answer_at == self.cycle:
                getattr(dut, "root_" + self.root_answer).value = 1
            dut.replay_ready.value = int(random.random() < 0.6)
            dut.ar_hold.value = int(self.stalls.random() < 0.3)

            # present the oldest due status, after its slot is in DRAM
            if status_up is None:
                due = [item for item in self.pending if item[0] <= self.cycle]
                if due:
                    status_up = due[0]
                    self.pending.remove(status_up)
                    _, value, write = status_up
                    if write is not None:
                        self.ram.mem.write(*write)
                    dut.status.value = value
                    dut.status_valid.value = 1
            await ReadOnly()
            accepted = status_up is not None and bool(int(dut.status_ready.value))
            handshakes = (
                accepted,
                int(dut.die_valid.value),
                int(dut.axi_arvalid.value) and int(dut.axi_arready.value),
                int(dut.axi_wvalid.value) and int(dut.axi_wready.value),
                int(dut.replay_valid.value) and int(dut.replay_ready.value),
                int(dut.rebuild_valid.value) and int(dut.rebuild_ready.value),
                int(dut.mount_root_valid.value) and int(dut.mount_root_ready.value),
                int(dut.mount_checkpoint_valid.value) and int(dut.mount_root_ready.value),
            )
            if any(handshakes):
                self.last_progress = self.cycle
            if not int(dut.rst_n.value):
                assert not int(dut.die_valid.value), "die command in reset"
                assert not int(dut.axi_arvalid.value), "DRAM read in reset"
                self.reads_open = []
                accepted = True
                continue
            if int(dut.die_valid.value):
                self.take_command(ready_bits)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                addr, length = int(dut.axi_araddr.value), int(dut.axi_arlen.value) + 1
                assert int(dut.axi_arid.value) == MOUNT_ID, "wrong AXI id"
                assert int(dut.axi_arsize.value) == 4 and int(dut.axi_arburst.value) == 1, "read not INCR of 16 bytes"
                assert addr % ENTRY == 0 and addr // PAGE == (addr + ENTRY * length - 1) // PAGE, (
                    f"read at {addr:#x} of {length} beats"
                )
                self.dram_reads.append((addr, length))
                if self.is_bitmap(addr) and any(self.is_bitmap(older) for older in self.reads_open):
                    self.overlapped_bitmap_reads += 1
                self.reads_open.append(addr)
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value) and self.reads_open:
                # one ID, so bursts complete in the order they were issued
                self.reads_open.pop(0)
            if int(dut.mount_root_valid.value) and int(dut.mount_root_ready.value):
                page = self.ram.mem.read(STAGING_PAGE * PAGE, PAGE)
                self.root_requests.append((self.cycle, page))
                self.events.append("mount_root")
                self.answer_at = self.cycle + 30
            if int(dut.mount_checkpoint_valid.value) and int(dut.mount_root_ready.value):
                self.checkpoint_requests.append((self.cycle, int(dut.mount_positions.value)))
                self.events.append("mount_checkpoint")
                self.answer_at = self.cycle + 30
            if int(dut.mounted.value):
                assert (self.root_requests or self.checkpoint_requests) and self.root_answer == "done", (
                    "mounted before the root programmed"
                )
            for name in ("done", "fail", "cursor_load", "committed_load", "seq_load", "resume_load"):
                if int(getattr(dut, name).value):
                    self.events.append(name)
            if int(dut.done.value) and self.done_cycle is None:
                self.done_cycle = self.cycle
            if int(dut.cursor_load.value):
                self.cursors.append(int(dut.cursor.value))
            if int(dut.committed_load.value):
                self.committed.append(int(dut.committed.value))
            if int(dut.fail.value):
                self.fail_cause = int(dut.fail_cause.value)
            if int(dut.rebuild_valid.value) and int(dut.rebuild_ready.value):
                value = int(dut.rebuild.value)
                self.rebuilt.append((field(value, 51, 42), field(value, 41, 20), field(value, 19, 17),
                                     field(value, 16, 16), field(value, 15, 0)))
            self.lost += int(dut.summary_lost.value)
            if int(dut.pad_fail_valid.value):
                value = int(dut.pad_fail.value)
                self.pad_failures.append((field(value, 29, 24), field(value, 23, 14), field(value, 13, 4),
                                          field(value, 3, 0)))
            if int(dut.replay_valid.value) and int(dut.replay_ready.value):
                value = int(dut.replay.value)
                clear, set_ = field(value, 63, 63), field(value, 31, 31)
                self.replays.append((clear, field(value, 62, 32) if clear else 0, set_,
                                     field(value, 30, 0) if set_ else 0))
            if int(dut.seq_load.value):
                self.seq_loads.append(int(dut.seq_start.value))
            if int(dut.resume_load.value):
                value = int(dut.resume.value)
                # resume_position_t: open, wl, sb, member mask, skipped dies
                self.resumes.append([(field(value, RESUME_W * s + 340, RESUME_W * s + 340),
                                      field(value, RESUME_W * s + 329, RESUME_W * s + 320),
                                      field(value, RESUME_W * s + 339, RESUME_W * s + 330)) for s in range(3)])
                self.resume_masks.append([(field(value, RESUME_W * s + 319, RESUME_W * s + 64),
                                           field(value, RESUME_W * s + 63, RESUME_W * s)) for s in range(3)])

    def is_bitmap(self, addr):
        return BITMAP_PAGE * PAGE <= addr < BITMAP_PAGE * PAGE + self.g["NUM_SBS"] * 256 * 1024

    def take_command(self, ready_bits):
        dut = self.dut
        die = int(dut.die_id.value)
        beat = int(dut.die_data.value)
        first, last = int(dut.die_first.value), int(dut.die_last.value)
        assert die < self.g["NUM_DIES"], f"command to absent die {die}"
        if first:
            assert ready_bits >> die & 1, f"command to die {die} while its ready bit was low"
            assert die not in self.open_programs, f"new command on die {die} inside a program"
        if not first or field(beat, 127, 126) == DIE_PROGRAM:
            self.take_program_beat(die, first, last, beat)
            return
        if field(beat, 127, 126) == DIE_ERASE:
            assert first and last, "an erase is one beat"
            assert field(beat, 119, 117) == MOUNT_UNIT, "wrong context unit on an erase"
            planes, block = field(beat, 101, 98), field(beat, 97, 88)
            self.erases.append((die, planes, block))
            for key in [key for key in self.nand.slots if key[0] == die and key[2] == block and planes >> key[1] & 1]:
                del self.nand.slots[key]
            result = ERASE_FAIL if (die, block) in self.erase_failures else OK
            value = (MOUNT_UNIT << 117) | (die << 98) | (result << 95) | (1 << 92)
            self.pending.append((self.cycle + random.randint(20, 60), value, None))
            self.pending.sort(key=lambda item: item[0])
            return
        assert first and last, "mount read is not one beat"
        assert field(beat, 127, 126) == DIE_READ, "mount sent something other than a read or program"
        assert field(beat, 125, 120) == die, "header die differs from the beat's die"
        assert field(beat, 119, 117) == MOUNT_UNIT, "wrong context unit"
        assert field(beat, 102, 102) == 1, "mount read without to_dram"
        assert field(beat, 103, 103) == 0, "mount read with the priority flag"
        planes = field(beat, 101, 98)
        assert planes in (1, 2, 4, 8), f"read of plane set {planes:#x}"
        plane = planes.bit_length() - 1
        block, page, slots = field(beat, 97, 88), field(beat, 87, 77), field(beat, 76, 73)
        addr = field(beat, 72, 39)
        assert slots and addr % PAGE == 0, "empty slot mask or unaligned address"
        self.reads.append((die, plane, block, page, slots, addr))
        when = self.cycle + random.randint(3, 40)
        selected = [slot for slot in range(4) if slots >> slot & 1]
        for order, slot in enumerate(selected):
            kind = self.nand.read((die, plane, block, page, slot))
            result = {"ok": OK, "uncorrectable": UNCORRECTABLE, "erased": ERASED}[kind[0]]
            value = (MOUNT_UNIT << 117) | (field(beat, 116, 104) << 104) | (die << 98) | (result << 95)
            value |= (slot << 93) | (int(slot == selected[-1]) << 92)
            write = (addr + PAGE * order, kind[1]) if kind[0] == "ok" else None
            self.pending.append((when + order, value, write))
        self.pending.sort(key=lambda item: item[0])

    def take_program_beat(self, die, first, last, beat):
        if first:
            assert field(beat, 119, 117) == MOUNT_UNIT, "wrong context unit on a program"
            self.open_programs[die] = {"header": beat, "slots": []}
            assert not last, "program without slot beats"
            return
        assert die in self.open_programs, f"slot beat on die {die} with no program open"
        program = self.open_programs[die]
        program["slots"].append(beat)
        if last:
            del self.open_programs[die]
            summaries = [slot for slot in program["slots"] if field(slot, 127, 126) == SOURCE_DRAM]
            assert len(summaries) == 1, "a mount pad has exactly one summary slot"
            address = field(summaries[0], 125, 92)
            program["summary"] = int.from_bytes(self.ram.mem.read(address, ENTRY), "little")
            program["summary_position"] = program["slots"].index(summaries[0])
            self.programs.append(program)
            failed = self.program_failures.pop((die, field(program["header"], 97, 88)), 0)
            value = (MOUNT_UNIT << 117) | (die << 98) | ((PROGRAM_FAIL if failed else OK) << 95) | (1 << 92)
            value |= failed << 88
            self.pending.append((self.cycle + random.randint(20, 60), value, None))
            self.pending.sort(key=lambda item: item[0])

    async def run(self, until, limit=400_000):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = 1
        self.start_cycle = self.cycle
        self.done_cycle = None
        await FallingEdge(dut.clk)
        dut.start.value = 0
        self.last_progress = self.cycle
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if until():
                return
            # progress watchdog: a hung mount ends here, long before the overall limit
            if self.cycle - self.last_progress > PROGRESS_CYCLES:
                raise AssertionError(
                    f"mount made no progress for {PROGRESS_CYCLES} cycles (no die, DRAM, replay, rebuild or root "
                    f"handshake), events {self.events}"
                )
        raise AssertionError(f"mount did not get there, events {self.events}")


def decode_cursor(value):
    return {
        "root_sb": field(value, 113, 113), "wl": field(value, 112, 103), "die": field(value, 102, 97),
        "full": field(value, 96, 96), "excluded": field(value, 95, 32), "root_seq": field(value, 31, 0),
    }


def decode_committed(value):
    streams = []
    for stream in range(3):
        position = field(value, 283 * stream + 282, 283 * stream)
        streams.append((field(position, 282, 273), field(position, 272, 263), field(position, 262, 257),
                        field(position, 256, 256), field(position, 255, 0)))
    sbs = [field(value, 849 + 10 * index + 9, 849 + 10 * index) for index in range(4)]
    return {"s0": field(value, 923, 892), "sbs_used": field(value, 891, 889), "sbs": sbs, "streams": streams}


def reference_root(g, roots, excluded_dies):
    """Newest readable root and the cursor, from the Root search and root cursor rules.

    roots maps (root_sb, wl, die) to a root sequence or to "torn"; excluded_dies gives each root
    superblock's excluded dies, whose slots are never written."""
    readable = {key: seq for key, seq in roots.items() if seq != "torn"}
    newest = max(readable, key=lambda key: readable[key])
    root_sb = newest[0]
    mask = excluded_dies[root_sb]
    used = [key for key in roots if key[0] == root_sb and key[2] not in mask]
    last_wl = max(wl for _, wl, _ in used)
    last_die = max(die for _, wl, die in used if wl == last_wl)
    later = [die for die in range(g["NUM_DIES"]) if die > last_die and die not in mask]
    if later:
        wl, die, full = last_wl, later[0], 0
    else:
        wl = last_wl + 1
        die = min(die for die in range(g["NUM_DIES"]) if die not in mask)
        full = int(wl == g["NUM_WLS"])
    excluded = sum(1 << die for die in mask)
    return newest, readable[newest], {"root_sb": root_sb, "wl": wl, "die": die, "full": full,
                                      "excluded": excluded, "root_seq": readable[newest]}


def place_roots(bench, roots, excluded_dies, checkpoint, spoil_excluded):
    g = bench.g
    for (root_sb, wl, die), seq in roots.items():
        if seq == "torn":
            bench.nand.spoil(die, 0, root_sb, 3 * wl, 0)
        else:
            mask = sum(1 << d for d in excluded_dies[root_sb])
            bench.nand.program(die, 0, root_sb, 3 * wl, 0, root_slot(seq, g, checkpoint, mask))
    # an excluded die reads uncorrectable everywhere, so probing it would look like data
    for root_sb, dies in excluded_dies.items():
        if root_sb in spoil_excluded:
            for die in dies:
                for wl in range(g["NUM_WLS"]):
                    bench.nand.spoil(die, 0, root_sb, 3 * wl, 0)


def bitmap_count(g, image, sb):
    """Set bits of a superblock's bitmap in the configured dies and word lines."""
    base = BITMAP_PAGE * PAGE + sb * 256 * 1024
    count = 0
    for page in range(3 * g["NUM_WLS"]):
        for group in range(-(-g["NUM_DIES"] // 8)):
            address = base + 128 * page + 16 * group
            slot_base = address - (address - base) % PAGE
            data = image.get(slot_base, bytes(PAGE))
            count += sum(bin(byte).count("1") for byte in data[address - slot_base:address - slot_base + 16])
    return count


def place_image(bench, checkpoint, zero_parts=(), map_entries=None, table_states=None, table_offsets=None,
                bad_blocks=()):
    """Program the image. With table_states the superblock table holds those states and each
    superblock's bitmap count, plus any of table_offsets. bad_blocks lists (sb, die, plane)."""
    g = bench.g
    expected = {}
    flat = []
    for name, base, slots in image_parts(g, checkpoint.get("fresh", False)):
        for index in range(slots):
            data = bytes(PAGE) if name in zero_parts else random.randbytes(PAGE)
            if name == "bad blocks" and bad_blocks:
                page = bytearray(data)
                for sb, die, plane in bad_blocks:
                    bit = sb * 256 + die * 4 + plane - 8 * PAGE * index
                    if 0 <= bit < 8 * PAGE:
                        page[bit // 8] |= 1 << (bit % 8)
                data = bytes(page)
            if name == "superblock table" and table_states is not None:
                page = bytearray(PAGE)
                for sb in range(512 * index, min(512 * (index + 1), g["NUM_SBS"])):
                    count = bitmap_count(g, expected, sb) + (table_offsets or {}).get(sb, 0)
                    record = (count << 20) | (table_states.get(sb, SB_FREE) << 17)
                    page[8 * (sb % 512):8 * (sb % 512) + 8] = record.to_bytes(8, "little")
                data = bytes(page)
            if name == "map" and map_entries is not None:
                page = bytearray(PAGE)
                for lba, entry in map_entries.items():
                    if lba // 1024 == index:
                        page[4 * (lba % 1024):4 * (lba % 1024) + 4] = entry.to_bytes(4, "little")
                data = bytes(page)
            expected[base + PAGE * index] = data
            flat.append(data)
    pages = list(image_pages(g, checkpoint["sbs"]))
    needed = -(-len(flat) // 4)
    assert needed <= len(pages), "image does not fit the checkpoint superblocks"
    for number, (die, plane, sb, page) in enumerate(pages[:needed]):
        for slot in range(4):
            position = 4 * number + slot
            data = flat[position] if position < len(flat) else bytes(PAGE)
            bench.nand.program(die, plane, sb, page, slot, data)
    return expected, pages[:needed]


def standard_checkpoint(g):
    return {
        "s0": 1000,
        # the first superblock has one member plane, so the image runs on into the second
        "sbs": [(5, members_of([(2, 1)])), (9, members_of([(0, 0), (0, 1), (1, 1), (3, 0)]))],
        "streams": [
            (11, 3, 1, True, members_of([(d, p) for d in range(4) for p in range(2)])),
            (12, 0, 0, True, members_of([(0, 0), (1, 0), (2, 1), (3, 1)])),
            (13, 6, 2, True, members_of([(1, 1), (2, 0)])),
        ],
    }


def standard_roots():
    """Old roots fill root superblock 0 (die 3 excluded); superblock 1 is current with die 1 excluded,
    and its last word line holds only a torn root."""
    roots = {}
    seq = 1
    for wl in range(8):
        for die in (0, 1, 2):
            roots[(0, wl, die)] = seq
            seq += 1
    for wl in range(3):
        for die in (0, 2, 3):
            roots[(1, wl, die)] = seq
            seq += 1
    roots[(1, 3, 0)] = "torn"
    return roots, {0: {3}, 1: {1}}


async def start(dut):
    bench = Bench(dut)
    random.seed(SEED)
    await bench.reset()
    return bench


def check_root_reads(bench, excluded_dies):
    root_reads = [read for read in bench.reads if read[2] in (0, 1) and read[5] == ROOT_PAGE * PAGE]
    assert root_reads, "no root probes"
    for index, (die, plane, block, page, slots, addr) in enumerate(root_reads):
        assert plane == 0 and slots == 1, "a root probe reads slot 0 of one page on plane 0"
        if page % 3:
            # a middle or upper page only right after the page below it on the same die word line
            assert index and root_reads[index - 1][:4] == (die, 0, block, page - 1), (
                f"die {die} page {page} of root sb {block} probed without the page below it just before"
            )
        if page:
            assert die not in excluded_dies[block], f"excluded die {die} probed at page {page} of root sb {block}"
    # a binary search probes far fewer word lines than a linear walk
    pages = {(block, page) for _, _, block, page, _, _ in root_reads}
    return pages


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def newest_root_and_cursor(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint)
    _, newest_seq, cursor = reference_root(g, roots, excluded)
    assert newest_seq == 33

    await bench.run(lambda: "committed_load" in bench.events or "fail" in bench.events)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    assert len(bench.cursors) == 1, "one cursor load"
    assert decode_cursor(bench.cursors[0]) == cursor, (decode_cursor(bench.cursors[0]), cursor)
    check_root_reads(bench, excluded)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def committed_checkpoint(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint)
    await bench.run(lambda: "committed_load" in bench.events or "fail" in bench.events)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    info = decode_committed(bench.committed[0])
    assert info["s0"] == checkpoint["s0"]
    assert info["sbs_used"] == len(checkpoint["sbs"])
    assert info["sbs"][:2] == [sb for sb, _ in checkpoint["sbs"]]
    assert info["streams"] == [tuple(int(x) for x in position) for position in checkpoint["streams"]]


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def checkpoint_load_page_by_page(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    expected, pages = place_image(bench, checkpoint)
    checkpoint_blocks = {sb for sb, _ in checkpoint["sbs"]}

    def loaded():
        image_reads = [read for read in bench.reads if read[2] in checkpoint_blocks]
        read_pages = {(die, plane, block, page) for die, plane, block, page, _, _ in image_reads}
        return read_pages == set(pages) and not bench.pending

    await bench.run(lambda: loaded() or "fail" in bench.events)
    await ClockCycles(bench.dut.clk, 100, rising=False)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    for addr, data in expected.items():
        assert bench.ram.mem.read(addr, PAGE) == data, f"slot for {addr:#x} not loaded"

    # every read stays within one part and the pages shared by parts are read once per part
    image_reads = [read for read in bench.reads if read[2] in checkpoint_blocks]
    shared = 0
    for die, plane, block, page, slots, addr in image_reads:
        assert (die, plane, block, page) in pages, f"read outside the image at {(die, plane, block, page)}"
        selected = [slot for slot in range(4) if slots >> slot & 1]
        assert selected == list(range(selected[0], selected[-1] + 1)), "slot mask with a gap"
        index = pages.index((die, plane, block, page)) * 4 + selected[0]
        assert addr in expected and expected[addr] == bench.nand.read((die, plane, block, page, selected[0]))[1], (
            f"slot {index} sent to {addr:#x}"
        )
    per_page = {}
    for die, plane, block, page, slots, addr in image_reads:
        per_page.setdefault((die, plane, block, page), []).append(slots)
    for key, masks in per_page.items():
        total = 0
        for mask in masks:
            assert not total & mask, f"slot read twice on page {key}"
            total |= mask
        shared += len(masks) > 1
    assert shared > 0, "no page was shared by two parts"


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def reset_during_load(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    expected, pages = place_image(bench, checkpoint)
    checkpoint_blocks = {sb for sb, _ in checkpoint["sbs"]}

    def image_reads():
        return [read for read in bench.reads if read[2] in checkpoint_blocks]

    await bench.run(lambda: len(image_reads()) >= 6)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    assert not int(dut.busy.value), "busy in reset"
    for addr in expected:
        bench.ram.mem.write(addr, bytes(PAGE))
    bench.reads = []
    bench.events = []
    bench.pending = []

    # start in the first cycle after reset
    dut.rst_n.value = 1
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(400_000):
        await FallingEdge(dut.clk)
        done = {(d, p, b, pg) for d, p, b, pg, _, _ in image_reads()} == set(pages) and not bench.pending
        if done or "fail" in bench.events:
            break
    await ClockCycles(dut.clk, 100, rising=False)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    assert bench.events[:2] == ["cursor_load", "committed_load"], bench.events
    for addr, data in expected.items():
        assert bench.ram.mem.read(addr, PAGE) == data, f"slot for {addr:#x} not loaded after the reset"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def no_readable_root(dut):
    bench = await start(dut)
    g = bench.g
    for die in range(g["NUM_DIES"]):
        bench.nand.spoil(die, 0, 0, 0, 0)
    await bench.run(lambda: "fail" in bench.events or "cursor_load" in bench.events)
    assert "fail" in bench.events and bench.fail_cause == FATAL_NO_ROOT
    assert not bench.cursors, "cursor loaded without a root"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def root_of_other_geometry(dut):
    bench = await start(dut)
    g = dict(bench.g)
    checkpoint = standard_checkpoint(g)
    other = dict(g, NUM_WLS=g["NUM_WLS"] + 1)
    bench.nand.program(0, 0, 1, 0, 0, root_slot(4, other, checkpoint, 0))
    await bench.run(lambda: "fail" in bench.events or "cursor_load" in bench.events)
    assert "fail" in bench.events and bench.fail_cause == FATAL_ROOT_PARAMETERS


# records and summaries (interface specification, Records and summaries)
def map_record(seq, lba, previous, desired):
    return (seq << 96) | (lba << 64) | (previous << 32) | desired


def control_record(kind, stream=0, sb=0, chunk=0, die=0, plane=0, payload=0, seq=0):
    return ((seq << 96) | (1 << 95) | (kind << 91) | (stream << 89) | (sb << 79) | (chunk << 77) | (die << 71)
            | (plane << 69) | payload)


def summary_header(stream, sb, wl, die, records, index, summaries, first_seq, mount_pad=False, dropped=False):
    return ((SUMMARY_MAGIC << 112) | (stream << 110) | (int(mount_pad) << 109) | (int(dropped) << 108) | (sb << 98)
            | (wl << 88) | (die << 82) | (records << 74) | (index << 68) | (summaries << 62) | (first_seq << 30))


def good_positions(members, die):
    """Positions k of a die word line on member planes, as (plane, level, slot), highest first."""
    found = []
    for plane in range(4):
        if members >> (die * 4 + plane) & 1:
            for level in range(3):
                for slot in range(4):
                    found.append((plane, level, slot))
    return list(reversed(found))


class Journal:
    """Die word lines written into the NAND model from the record and summary formats."""

    def __init__(self, bench):
        self.bench = bench
        self.kept = []
        self.dropped = []

    def write(self, stream, sb, members, wl, die, records, kept=True, mount_pad=False, dropped=False,
              spoil=None, summary_unreadable=False, media_error=None):
        nand = self.bench.nand
        positions = good_positions(members, die)
        chunks = [records[i:i + 255] for i in range(0, len(records), 255)] or [[]]
        for index, chunk in enumerate(chunks):
            map_seqs = [record >> 96 for record in chunk if not record >> 95 & 1]
            header = summary_header(stream, sb, wl, die, len(chunk), index, len(chunks),
                                    chunk[0] >> 96 if chunk else 0, mount_pad, dropped)
            body = [header] + chunk + [0] * (255 - len(chunk))
            plane, level, slot = positions[index]
            nand.program(die, plane, sb, 3 * wl + level, slot,
                         b"".join(value.to_bytes(ENTRY, "little") for value in body))
            del map_seqs
        for plane, level, slot in positions[len(chunks):]:
            nand.program(die, plane, sb, 3 * wl + level, slot, random.randbytes(PAGE))
        if spoil is not None:
            plane, level = spoil
            for slot in range(4):
                nand.spoil(die, plane, sb, 3 * wl + level, slot)
        if summary_unreadable:
            plane, level, slot = positions[0]
            nand.spoil(die, plane, sb, 3 * wl + level, slot)
        if media_error is not None:
            plane, level, slot = media_error
            nand.spoil(die, plane, sb, 3 * wl + level, slot)
        maps = [record for record in records if not record >> 95 & 1]
        (self.kept if kept else self.dropped).extend(maps)


def open_records(stream, successor, members):
    return [control_record(CONTROL_OPEN, stream=stream, sb=successor, chunk=chunk,
                           payload=(members >> (64 * chunk)) & ((1 << 64) - 1)) for chunk in range(4)]


def scan_scenario(bench, s0):
    """Three chains written from the formats. Returns the journal and the expected outcome."""
    all_members = members_of([(d, p) for d in range(4) for p in range(2)])
    successor_members = members_of([(d, p) for d in range(4) for p in range(2) if (d, p) != (3, 1)])
    cold_members = members_of([(0, 0), (1, 0), (2, 1), (3, 1)])
    journal = Journal(bench)
    seq = iter(range(s0 - 6, s0 + 400))
    lba = iter(range(1, 10_000))

    def records(count, skip=()):
        made = []
        for _ in range(count):
            value = next(seq)
            if value in skip:
                continue
            made.append(map_record(value, next(lba), 0, random.randrange(1, 1 << 31)))
        return made

    # hot stream: superblock 11 from word line 3, then its successor 14
    for wl in (3, 4, 5):
        for die in range(4):
            extra = open_records(0, 14, successor_members) if (wl, die) == (5, 2) else []
            # a hole: sequence s0 + 20 is never written
            journal.write(0, 11, all_members, wl, die, records(3, skip={s0 + 20}) + extra)
    journal.write(0, 11, all_members, 6, 1, records(2))
    # die 0's last word line is torn: one page reads uncorrectable, so its records are dropped
    journal.write(0, 11, all_members, 6, 0, records(2), kept=False, spoil=(1, 1))
    retire = control_record(CONTROL_RETIRE, sb=14, die=1, plane=1)
    journal.write(0, 14, successor_members, 0, 0, records(2) + [retire])
    journal.write(0, 14, successor_members, 0, 1, records(2))
    # die 1's tail in superblock 14 reads good but its block is retired, so its records go
    journal.write(0, 14, successor_members, 1, 1, records(2), kept=False)
    journal.write(0, 14, successor_members, 0, 2, records(3), kept=False)
    # die 2 resumed after a dropped tail: the mount pad drops word line 0 of that die
    journal.write(0, 14, successor_members, 1, 2, [], mount_pad=True, dropped=True)

    # LBA 3 is mapped to MAPPED_PPA in the image, and two records change it from another PPA
    journal.write(1, 12, cold_members, 0, 2, [map_record(next(seq), 3, STALE_PPA, FIRST_PPA),
                                              map_record(next(seq), 3, FIRST_PPA, 0),
                                              map_record(next(seq), 4, 0, FIRST_PPA + 4)])

    # cold stream: superblock 12, with an unreadable summary and a word line of two summary slots
    journal.write(1, 12, cold_members, 0, 0, records(2), kept=False, summary_unreadable=True)
    journal.write(1, 12, cold_members, 0, 1, records(2))
    journal.write(1, 12, cold_members, 0, 3, records(2))
    # One slot of die 3's lower page reads uncorrectable beside three good ones. A cut spoils whole pages,
    # so this is a media error and the tail keeps its records.
    journal.write(1, 12, cold_members, 1, 3, records(300), media_error=(1, 0, 1))
    # die 1's tail is torn, so its mount pad carries PREV_DROPPED
    journal.write(1, 12, cold_members, 1, 1, records(2), kept=False, spoil=(0, 1))
    # The hot and cold streams last wrote word line 1 of 14 and 12 and continue at word line 3. GC wrote
    # nothing in 13 after its position at word line 2, so word line 1 counts as its highest written one,
    # and it continues at word line 3 too, each after a mount pad.
    resume = [(1, 14, 3), (1, 12, 3), (1, 13, 3)]
    # Mount pads (design specification, Resume) as (stream, sb, wl, die, planes, previous dropped): die 1 of
    # superblock 14 has a retired block and gets none.
    pads = [(0, 14, 2, 0, 0b11, 0), (0, 14, 2, 2, 0b11, 0), (0, 14, 2, 3, 0b01, 0),
            (1, 12, 2, 0, 0b01, 0), (1, 12, 2, 1, 0b01, 1), (1, 12, 2, 2, 0b10, 0), (1, 12, 2, 3, 0b10, 0),
            (2, 13, 2, 1, 0b10, 0), (2, 13, 2, 2, 0b01, 0)]
    # die 1 of superblock 14 is skipped, and the others keep their member planes
    resume_masks = [(successor_members, 1 << 1), (cold_members, 0), (members_of([(1, 1), (2, 0)]), 0)]
    return journal, {"resume": resume, "resume_masks": resume_masks, "scanned": {11, 14, 12, 13}, "lost": 1,
                     "pads": pads}


MAPPED_PPA = 0x0123_4567
STALE_PPA = 0x0200_0010
FIRST_PPA = 0x0300_0020


def mapped(entry):
    return entry != 0 and not entry >> 31


def reference_replay(records, image):
    """Replay in sequence order (design specification, Replay): the bitmap operations and the final map."""
    entries = dict(image)
    operations = []
    for record in sorted(records, key=lambda value: value >> 96):
        lba, previous, desired = record >> 64 & (2**31 - 1), record >> 32 & (2**32 - 1), record & (2**32 - 1)
        current = entries.get(lba, 0)
        if mapped(previous):
            operations.append((1, previous & (2**31 - 1), 0, 0))
        if mapped(current) or mapped(desired):
            operations.append((int(mapped(current)), current & (2**31 - 1) if mapped(current) else 0,
                               int(mapped(desired)), desired & (2**31 - 1) if mapped(desired) else 0))
        entries[lba] = desired
    return operations, entries


def scan_checkpoint():
    return {
        "s0": 1000,
        "sbs": [(5, members_of([(2, 1)])), (9, members_of([(0, 0), (0, 1), (1, 1), (3, 0)]))],
        "streams": [
            (11, 3, 1, True, members_of([(d, p) for d in range(4) for p in range(2)])),
            (12, 0, 0, True, members_of([(0, 0), (1, 0), (2, 1), (3, 1)])),
            (13, 2, 2, True, members_of([(1, 1), (2, 0)])),
        ],
    }


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def scan_chains_tails_and_sort_area(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = scan_checkpoint()
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    image_map = {3: MAPPED_PPA}
    # superblock 8 is a GC victim whose table count is one above its bitmap, as after an orphan clear
    # that the walk made between the table write and the bitmap's image program
    expected_image, _ = place_image(bench, checkpoint, zero_parts=("bad blocks", "bitmap3", "bitmap10"),
                                    map_entries=image_map,
                                    table_states={7: SB_QUARANTINE, 8: SB_COLLECTING, 10: SB_QUARANTINE},
                                    table_offsets={8: 1})
    s0 = checkpoint["s0"]
    journal, outcome = scan_scenario(bench, s0)

    # stale entries in the sort area, one of them matching its index
    sort_base = SORT_PAGE * PAGE
    entries = SORT_SIZE * 256
    bench.ram.mem.write(sort_base, random.randbytes(entries * ENTRY))
    bench.ram.mem.write(sort_base + 5 * ENTRY, map_record(s0 + 5, 77, 0, 1234).to_bytes(ENTRY, "little"))
    sorted_kept = {record >> 96: record for record in journal.kept if 0 <= (record >> 96) - s0 < entries}
    dropped_in_range = [record >> 96 for record in journal.dropped if 0 <= (record >> 96) - s0 < entries]
    assert len(sorted_kept) > 300 and len(dropped_in_range) >= 6, "scenario lost its kept or dropped records"
    assert s0 + 20 not in sorted_kept and s0 + 5 in sorted_kept and not set(dropped_in_range) & set(sorted_kept)

    staging_fill = random.randbytes(PAGE)
    bench.ram.mem.write(STAGING_PAGE * PAGE, staging_fill)
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    assert bench.lost == outcome["lost"], f"{bench.lost} summaries reported lost"
    dut._log.info(f"mount took {bench.done_cycle - bench.start_cycle} cycles for {len(journal.kept)} kept and "
                  f"{len(journal.dropped)} dropped records")

    image = bench.ram.mem.read(sort_base, entries * ENTRY)
    for index in range(entries):
        value = int.from_bytes(image[index * ENTRY:(index + 1) * ENTRY], "little")
        seq = s0 + index
        if seq in sorted_kept:
            assert value == sorted_kept[seq], f"sort entry {index} is {value:#x}"
        else:
            is_record = not value >> 95 & 1 and value >> 96 == seq
            assert not is_record, f"sort entry {index} holds record {value:#x} that should be a hole"

    # the sequence resumes one past the newest record read, dropped ones included
    newest = max(record >> 96 for record in journal.kept + journal.dropped)
    assert bench.seq_loads == [newest + 1], (bench.seq_loads, newest)
    assert bench.resumes == [outcome["resume"]], bench.resumes
    # Each stream keeps the mask its superblock was opened with and skips the dies that got no mount
    # pad, so the next mount scans what it writes.
    assert bench.resume_masks == [outcome["resume_masks"]], bench.resume_masks

    # replay in sequence order over the holes, records below S0 left out
    operations, entries = reference_replay(sorted_kept.values(), image_map)
    assert bench.replays == operations, "replay bitmap operations differ"
    assert any(op[0] and op[1] == MAPPED_PPA for op in operations), "the orphan case was not exercised"
    map_image = bench.ram.mem.read(MAP_PAGE * PAGE, 4 * 2048)
    for lba in range(2048):
        got = int.from_bytes(map_image[4 * lba:4 * lba + 4], "little")
        assert got == entries.get(lba, 0), f"map entry of LBA {lba} is {got:#x}"

    # rebuild (design specification, Rebuild): the testbench has no valid tracker, so the replayed operations
    # never reach the bitmap, and each count is that of the loaded bitmap. Only superblocks that replay
    # touched or that the table shows COLLECTING have their bitmap read.
    touched = {ppa >> 13 & 0x3FF for operation in operations
               for flag, ppa in ((operation[0], operation[1]), (operation[2], operation[3])) if flag}
    recounted = {sb for sb in range(g["NUM_SBS"]) if sb in touched or sb == 8}
    assert recounted - {0, 1, 8} and set(range(2, g["NUM_SBS"])) - recounted, "scenario recounts too few or all"
    bitmap_reads = {(addr - BITMAP_PAGE * PAGE) // (256 * 1024) for addr, _ in bench.dram_reads
                    if BITMAP_PAGE * PAGE <= addr < BITMAP_PAGE * PAGE + g["NUM_SBS"] * 256 * 1024}
    assert bitmap_reads == recounted, f"bitmaps of {sorted(bitmap_reads)} read, {sorted(recounted)} expected"
    assert bench.overlapped_bitmap_reads, "each bitmap page read waited for the one before"
    states = []
    for sb in range(g["NUM_SBS"]):
        count = bitmap_count(g, expected_image, sb)
        resume_open = {sb_ for open_, sb_, _ in outcome["resume"] if open_}
        if sb < 2:
            state, protected = SB_ROOT, 0
        elif sb in {5, 9}:
            state, protected = SB_CHECKPOINT, 0
        elif sb in outcome["scanned"]:
            state, protected = (SB_OPEN if sb in resume_open else SB_CLOSED), 1
        elif sb in (7, 10):
            state, protected = SB_QUARANTINE, 0
        else:
            state, protected = (SB_CLOSED if count else SB_FREE), 0
        states.append((sb, count, state, protected, 0))
    assert bench.rebuilt == states, bench.rebuilt
    assert any(state == SB_FREE for _, _, state, _, _ in states), "no free superblock in the rebuild"

    # mount pads, one die word line at a time
    seen = []
    for program in bench.programs:
        header = program["header"]
        die, planes, block, page = field(header, 125, 120), field(header, 101, 98), field(header, 97, 88), \
            field(header, 87, 77)
        assert page % 3 == 0, "a program names the lower page of its word line"
        summary = program["summary"]
        assert field(summary, 127, 112) == SUMMARY_MAGIC and field(summary, 109, 109) == 1
        assert (field(summary, 107, 98), field(summary, 97, 88), field(summary, 87, 82)) == (block, page // 3, die)
        assert field(summary, 81, 74) == 0 and field(summary, 73, 68) == 0 and field(summary, 67, 62) == 1
        seen.append((field(summary, 111, 110), block, page // 3, die, planes, field(summary, 108, 108)))
        assert len(program["slots"]) == 12 * bin(planes).count("1"), "slot beats do not cover the member planes"
        assert program["summary_position"] == len(program["slots"]) - 1, "summary not at the highest position"
        for slot in program["slots"][:-1]:
            assert field(slot, 127, 126) == SOURCE_PAD and field(slot, 75, 44) == 0xFFFF_FFFF
            assert field(slot, 43, 12) == 0
    assert seen == outcome["pads"], seen

    # the mount root: a copy of the mounted root with root_seq left 0, and no resume position because
    # every stream continues in place
    assert len(bench.root_requests) == 1, "one mount root request"
    staged = bench.root_requests[0][1]
    mounted_root = bytearray(root_slot(33, g, checkpoint, 0b0010))
    mounted_root[10:14] = bytes(4)
    mounted_root[94 * ENTRY:95 * ENTRY] = staging_fill[94 * ENTRY:95 * ENTRY]
    for entry in range(256):
        got = staged[entry * ENTRY:(entry + 1) * ENTRY]
        assert got == bytes(mounted_root[entry * ENTRY:(entry + 1) * ENTRY]), f"staged root entry {entry} differs"
    order = [name for name in bench.events if name in ("seq_load", "mount_root", "done", "resume_load")]
    assert order[:2] == ["seq_load", "mount_root"] and set(order[2:]) == {"resume_load", "done"}, order
    assert int(dut.mounted.value) and not int(dut.busy.value)

    # the retire mark reached the bad-block table
    bit = 14 * 256 + 1 * 4 + 1
    table = bench.ram.mem.read(BAD_BLOCK_PAGE * PAGE, g["NUM_SBS"] * 32)
    assert table[bit // 8] >> (bit % 8) & 1, "RETIRE did not mark the block bad"
    assert sum(bin(byte).count("1") for byte in table) == 1, "other bad-block bits changed"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def mount_root_program_fails(dut):
    bench = await start(dut)
    checkpoint = scan_checkpoint()
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks",))
    scan_scenario(bench, checkpoint["s0"])
    bench.root_answer = "fail"
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert bench.events.count("mount_root") == 1, "no mount root request"
    assert "fail" in bench.events and bench.fail_cause == FATAL_ROOT_WRITE, "root failure not reported"
    assert "done" not in bench.events and not int(dut.mounted.value), "mounted without a root"
    assert not int(dut.busy.value), "busy after the failure"


def pads_programmed(bench, first=0):
    """(stream, sb, wl, die, planes, previous dropped) of the mount pads from program index first on."""
    seen = []
    for program in bench.programs[first:]:
        header, summary = program["header"], program["summary"]
        seen.append((field(summary, 111, 110), field(header, 97, 88), field(header, 87, 77) // 3,
                     field(header, 125, 120), field(header, 101, 98), field(summary, 108, 108)))
    return seen


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def mount_pad_fails(dut):
    """The first mount pad fails on plane 1 of die 0: mount reports the die word line and plane for
    retirement and fails. A second mount without a reset marks the block bad again after the load and
    pads around it."""
    bench = await start(dut)
    g = bench.g
    checkpoint = scan_checkpoint()
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks",))
    _, outcome = scan_scenario(bench, checkpoint["s0"])
    stream, sb, wl, die, planes, _ = outcome["pads"][0]
    bench.program_failures[(die, sb)] = 0b10
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert "fail" in bench.events and bench.fail_cause == FATAL_NO_OPEN_PLACE, (bench.events, bench.fail_cause)
    assert pads_programmed(bench) == outcome["pads"][:1], pads_programmed(bench)
    assert bench.pad_failures == [(die, sb, wl, 0b10)], bench.pad_failures

    # the second load puts back the image's bad-block table, which lacks the failed block
    programs = len(bench.programs)
    bench.events.clear()
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert "done" in bench.events and int(dut.mounted.value), (bench.events, bench.fail_cause)
    expected = [pad for pad in outcome["pads"] if (pad[1], pad[3]) != (sb, die)]
    assert pads_programmed(bench, programs) == expected, pads_programmed(bench, programs)
    table = bench.ram.mem.read(BAD_BLOCK_PAGE * PAGE, g["NUM_SBS"] * 32)
    marked = [bit for bit in range(8 * len(table)) if table[bit // 8] >> (bit % 8) & 1]
    assert marked == [sb * 256 + die * 4 + 1, 14 * 256 + 1 * 4 + 1], marked



@cocotb.test(timeout_time=80000, timeout_unit="us")
async def mount_pads_fail_across_resets(dut):
    """The first pad fails, and after a reset the first pad on another die fails too. The mount after
    a second reset, with DRAM kept, marks both blocks bad again and pads around both."""
    bench = await start(dut)
    g = bench.g
    checkpoint = scan_checkpoint()
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks",))
    _, outcome = scan_scenario(bench, checkpoint["s0"])
    failed = []
    for attempt in range(2):
        programs = len(bench.programs)
        left = [pad for pad in outcome["pads"] if (pad[1], pad[3]) not in failed]
        stream, sb, wl, die, planes, _ = left[0]
        bench.program_failures[(die, sb)] = 0b01
        bench.events.clear()
        await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
        await ClockCycles(dut.clk, 20, rising=False)
        assert "fail" in bench.events and bench.fail_cause == FATAL_NO_OPEN_PLACE, (attempt, bench.events, bench.fail_cause)
        assert pads_programmed(bench, programs) == left[:1], (attempt, pads_programmed(bench, programs))
        failed.append((sb, die))
        await bench.reset()

    programs = len(bench.programs)
    bench.events.clear()
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert "done" in bench.events and int(dut.mounted.value), (bench.events, bench.fail_cause)
    expected = [pad for pad in outcome["pads"] if (pad[1], pad[3]) not in failed]
    assert pads_programmed(bench, programs) == expected, pads_programmed(bench, programs)
    table = bench.ram.mem.read(BAD_BLOCK_PAGE * PAGE, g["NUM_SBS"] * 32)
    marked = [bit for bit in range(8 * len(table)) if table[bit // 8] >> (bit % 8) & 1]
    want = sorted([sb * 256 + die * 4 for sb, die in failed] + [14 * 256 + 1 * 4 + 1])
    assert marked == want, (marked, want)

def redrive_scenario(bench, s0, retire):
    """Records of a die word line in cold superblock 12 journaled again in hot superblock 11.

    The cold copy sits on die 1's tail and reads back whole. With retire set, the GC stream, which is
    scanned after the cold one, holds the RETIRE record of that die's block."""
    all_members = members_of([(d, p) for d in range(4) for p in range(2)])
    cold_members = members_of([(0, 0), (1, 0), (2, 1), (3, 1)])
    gc_members = members_of([(1, 1), (2, 0)])
    journal = Journal(bench)
    lbas = [40, 41, 42]
    failed = [map_record(s0 + 1 + index, lba, 0, FIRST_PPA + index) for index, lba in enumerate(lbas)]
    again = [map_record(s0 + 1 + index, lba, 0, STALE_PPA + index) for index, lba in enumerate(lbas)]
    journal.write(0, 11, all_members, 3, 0, again + [map_record(s0 + 4, 43, 0, STALE_PPA + 3)])
    journal.write(1, 12, cold_members, 0, 1, failed, kept=False)
    if retire:
        journal.write(2, 13, gc_members, 0, 2, [control_record(CONTROL_RETIRE, sb=12, die=1, plane=0)])
    return journal


async def mount_redrive(dut, retire):
    bench = await start(dut)
    checkpoint = scan_checkpoint()
    # GC starts at word line 0, so it has room for a mount pad after the RETIRE record
    checkpoint["streams"][2] = (13, 0, 1, True, members_of([(1, 1), (2, 0)]))
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks", "map"))
    journal = redrive_scenario(bench, checkpoint["s0"], retire)
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    return bench, journal


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retire_after_tail_check(dut):
    bench, journal = await mount_redrive(dut, retire=True)
    s0 = scan_checkpoint()["s0"]
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    sort_image = bench.ram.mem.read(SORT_PAGE * PAGE, 8 * ENTRY)
    kept = {record >> 96: record for record in journal.kept}
    for index in range(8):
        value = int.from_bytes(sort_image[index * ENTRY:(index + 1) * ENTRY], "little")
        if s0 + index in kept:
            assert value == kept[s0 + index], f"sort entry {index} is {value:#x}, the retired copy survived"
        else:
            assert value >> 95 & 1 or value >> 96 != s0 + index, f"sort entry {index} is not a hole"
    operations, _ = reference_replay(kept.values(), {})
    assert bench.replays == operations, "replay bitmap operations differ"
    assert bench.seq_loads == [s0 + 5], bench.seq_loads


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def repeated_sequence_fails_mount(dut):
    bench, _ = await mount_redrive(dut, retire=False)
    assert "fail" in bench.events and "done" not in bench.events, "two copies of one sequence mounted"
    assert bench.fail_cause == FATAL_SEQ_REPEATED, f"mount failed with cause {bench.fail_cause}"
    assert not int(dut.mounted.value) and not int(dut.busy.value)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def newest_root_after_wrap(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    # superblock 1 filled up, so superblock 0 was erased and holds the newest roots from word line 0
    roots = {}
    seq = 100
    for wl in range(g["NUM_WLS"]):
        for die in range(g["NUM_DIES"]):
            roots[(1, wl, die)] = seq
            seq += 1
    for die in (1, 2, 3):
        roots[(0, 0, die)] = seq
        seq += 1
    roots[(0, 1, 1)] = seq
    excluded = {0: {0}, 1: set()}
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={0})
    place_image(bench, checkpoint)
    _, newest_seq, cursor = reference_root(g, roots, excluded)
    assert cursor["root_sb"] == 0 and cursor["wl"] == 1 and cursor["die"] == 2

    await bench.run(lambda: "cursor_load" in bench.events or "fail" in bench.events)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    assert decode_cursor(bench.cursors[0]) == cursor, (decode_cursor(bench.cursors[0]), cursor)
    check_root_reads(bench, excluded)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def unreadable_checkpoint_page(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = standard_checkpoint(g)
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    _, pages = place_image(bench, checkpoint)
    die, plane, block, page = pages[len(pages) // 2]
    bench.nand.spoil(die, plane, block, page, 1)
    await bench.run(lambda: "fail" in bench.events or "done" in bench.events)
    assert "fail" in bench.events and bench.fail_cause == FATAL_CHECKPOINT_READ, "bad checkpoint page accepted"
    assert not any(read[2] in (11, 12, 13) for read in bench.reads), "scan went on after a failed load"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def mount_from_fresh_checkpoint(dut):
    bench = await start(dut)
    g = bench.g
    every = members_of([(d, p) for d in range(4) for p in range(2)])
    checkpoint = {"s0": 1, "fresh": True, "sbs": [(5, every)],
                  "streams": [(11, 0, 0, True, every), (12, 0, 0, True, every), (13, 0, 0, True, every)]}
    roots = {(0, 0, die): 1 for die in range(g["NUM_DIES"])}
    place_roots(bench, roots, {0: set(), 1: set()}, checkpoint, spoil_excluded=set())
    place_image(bench, checkpoint, zero_parts=("bad blocks", "superblock table"))

    # the map and bitmap regions hold whatever DRAM held before
    map_size = 4 * g["NUM_LBAS"]
    bench.ram.mem.write(MAP_PAGE * PAGE, random.randbytes(map_size))
    bench.ram.mem.write(BITMAP_PAGE * PAGE, random.randbytes(g["NUM_SBS"] * 256 * 1024))
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    assert "done" in bench.events, f"mount failed with cause {getattr(bench, 'fail_cause', None)}"

    assert bench.ram.mem.read(MAP_PAGE * PAGE, map_size) == bytes(map_size), "map not cleared"
    for sb in range(g["NUM_SBS"]):
        for page in range(3 * g["NUM_WLS"]):
            address = BITMAP_PAGE * PAGE + sb * 256 * 1024 + 128 * page
            assert bench.ram.mem.read(address, 16) == bytes(16), f"bitmap of sb {sb} page {page} not cleared"
    assert all(count == 0 for _, count, _, _, _ in bench.rebuilt), "nonzero count after a fresh mount"
    assert bench.seq_loads == [1], bench.seq_loads
    assert bench.resumes == [[(1, 11, 1), (1, 12, 1), (1, 13, 1)]], bench.resumes


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def reset_during_replay(dut):
    bench = await start(dut)
    g = bench.g
    checkpoint = scan_checkpoint()
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    image_map = {3: MAPPED_PPA}
    place_image(bench, checkpoint, zero_parts=("bad blocks",), map_entries=image_map)
    s0 = checkpoint["s0"]
    journal, _ = scan_scenario(bench, s0)
    entries = SORT_SIZE * 256
    sorted_kept = {record >> 96: record for record in journal.kept if 0 <= (record >> 96) - s0 < entries}

    # reset once replay has changed part of the map, then start in the first cycle after it
    await bench.run(lambda: len(bench.replays) >= 40 or "fail" in bench.events, limit=3_000_000)
    assert "fail" not in bench.events, f"mount failed with cause {bench.fail_cause}"
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    for name in ("busy", "mounted", "replay_valid", "rebuild_valid", "mount_root_valid"):
        assert not int(getattr(dut, name).value), f"{name} high in reset"
    bench.events, bench.replays, bench.rebuilt, bench.seq_loads, bench.pending = [], [], [], [], []
    bench.root_requests, bench.open_programs = [], {}
    dut.rst_n.value = 1
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(3_000_000):
        await FallingEdge(dut.clk)
        if "done" in bench.events or "fail" in bench.events:
            break
    assert "done" in bench.events, f"mount after the reset did not finish, events {bench.events}"

    # the checkpoint load restores the map, so the second replay gives the same result
    operations, mapped_entries = reference_replay(sorted_kept.values(), image_map)
    assert bench.replays == operations, "replay after the reset differs"
    map_image = bench.ram.mem.read(MAP_PAGE * PAGE, 4 * 2048)
    for lba in range(2048):
        got = int.from_bytes(map_image[4 * lba:4 * lba + 4], "little")
        assert got == mapped_entries.get(lba, 0), f"map entry of LBA {lba} is {got:#x} after the reset"
    assert len(bench.rebuilt) == g["NUM_SBS"] and len(bench.root_requests) == 1


def random_scenario(bench, rng, s0):
    """Random chains for the three streams, written from the formats, with torn tails.

    Returns the journal, the superblocks scanned and each stream's resume superblock and highest
    written word line, all from the Scan, Tail check and Resume rules."""
    g = bench.g
    journal = Journal(bench)
    free = [sb for sb in range(2, g["NUM_SBS"]) if sb not in (5, 9)]
    rng.shuffle(free)
    seq = iter(range(s0 - 4, s0 + 10_000))
    positions, resume = [], []
    for stream in range(3):
        chain = [free.pop() for _ in range(rng.randint(1, 2))]
        masks = []
        for _ in chain:
            pairs = [(d, p) for d in range(g["NUM_DIES"]) for p in range(g["NUM_PLANES"]) if rng.random() < 0.7]
            masks.append(members_of(pairs or [(0, 0)]))
        start_wl = rng.randint(0, 2)
        positions.append((chain[0], start_wl, 0, True, masks[0]))
        for index, (sb, members) in enumerate(zip(chain, masks)):
            first = start_wl if index == 0 else 0
            dies = [d for d in range(g["NUM_DIES"]) if members >> (4 * d) & 0xF]
            written = {die: rng.randint(0 if index + 1 == len(chain) else 1, 3) for die in dies}
            if index + 1 < len(chain):
                written[dies[0]] = max(written[dies[0]], 1)
            top = first - 1
            for wl in range(first, first + max(written.values(), default=0)):
                for die in dies:
                    if wl - first >= written[die]:
                        continue
                    made = [map_record(next(seq), rng.randrange(1, 4000), 0, rng.randrange(1, 1 << 31))
                            for _ in range(rng.randint(0, 4))]
                    if index + 1 < len(chain) and die == dies[0] and wl == first:
                        made += open_records(stream, chain[index + 1], masks[index + 1])
                    last = wl - first == written[die] - 1
                    torn = last and rng.random() < 0.3
                    planes = [p for p in range(4) if members >> (4 * die + p) & 1]
                    journal.write(stream, sb, members, wl, die, made, kept=not torn,
                                  spoil=(planes[0], 0) if torn else None)
                    top = max(top, wl)
        resume.append((1, chain[-1], top + 2))
    return journal, positions, resume


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def random_chains(dut):
    bench = await start(dut)
    g = bench.g
    rng = random.Random(SEED * 1000 + 11)
    totals = {"kept": 0, "dropped": 0}
    for run in range(3):
        bench.nand = Nand()
        s0 = rng.randint(100, 5000)
        journal, positions, resume = random_scenario(bench, rng, s0)
        checkpoint = {"s0": s0, "sbs": [(5, members_of([(2, 1)])), (9, members_of([(0, 0), (0, 1), (1, 1), (3, 0)]))],
                      "streams": positions}
        roots, excluded = standard_roots()
        place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
        place_image(bench, checkpoint, zero_parts=("bad blocks", "map"))
        bench.events, bench.replays, bench.rebuilt, bench.seq_loads, bench.resumes = [], [], [], [], []
        bench.root_requests, bench.reads = [], []
        await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
        assert "done" in bench.events, f"run {run}: mount failed with cause {getattr(bench, 'fail_cause', None)}"

        entries = SORT_SIZE * 256
        kept = {record >> 96: record for record in journal.kept if 0 <= (record >> 96) - s0 < entries}
        image = bench.ram.mem.read(SORT_PAGE * PAGE, entries * ENTRY)
        for index in range(entries):
            value = int.from_bytes(image[index * ENTRY:(index + 1) * ENTRY], "little")
            if s0 + index in kept:
                assert value == kept[s0 + index], f"run {run}: sort entry {index} is {value:#x}"
            else:
                assert value >> 95 & 1 or value >> 96 != s0 + index, f"run {run}: sort entry {index} not a hole"
        operations, _ = reference_replay(kept.values(), {})
        assert bench.replays == operations, f"run {run}: replay operations differ"
        everything = journal.kept + journal.dropped
        newest = max((record >> 96 for record in everything), default=None)
        expected_seq = newest + 1 if newest is not None and newest >= s0 else s0
        assert bench.seq_loads == [expected_seq], (run, bench.seq_loads, expected_seq)
        assert bench.resumes == [resume], (run, bench.resumes, resume)
        totals["kept"] += len(kept)
        totals["dropped"] += len(journal.dropped)
        await bench.reset()
    assert totals["kept"] > 50 and totals["dropped"] > 3, f"random runs too thin: {totals}"


def open_copies_scenario(bench, s0, spoiled_copy):
    """Hot superblock 11 names successor 14 in two copies of its OPEN records, on dies 0 and 1 of word
    line 0. spoiled_copy (0, 1 or None) makes that copy's summary unreadable."""
    all_members = members_of([(d, p) for d in range(4) for p in range(2)])
    successor_members = members_of([(d, p) for d in range(4) for p in range(2) if (d, p) != (3, 1)])
    journal = Journal(bench)
    seq = iter(range(s0, s0 + 100))
    lba = iter(range(1, 100))

    def records(count):
        return [map_record(next(seq), next(lba), 0, random.randrange(1, 1 << 31)) for _ in range(count)]

    for copy, die in enumerate((0, 1)):
        unreadable = copy == spoiled_copy
        journal.write(0, 11, all_members, 0, die, records(2) + open_records(0, 14, successor_members),
                      kept=not unreadable, summary_unreadable=unreadable)
    for die in (0, 1):
        journal.write(0, 11, all_members, 1, die, records(2))
    journal.write(0, 14, successor_members, 0, 0, records(3))
    journal.write(0, 14, successor_members, 0, 2, records(1))
    return journal


@cocotb.test(timeout_time=100000, timeout_unit="us")
async def open_record_copies(dut):
    bench = await start(dut)
    g = bench.g
    # the scan follows a successor when either copy of its OPEN records reads, and once when both do
    for spoiled_copy in (None, 0, 1):
        bench.nand = Nand()
        checkpoint = scan_checkpoint()
        checkpoint["streams"] = [
            (11, 0, 0, True, members_of([(d, p) for d in range(4) for p in range(2)])),
            (12, 0, 0, True, members_of([(0, 0), (1, 0), (2, 1), (3, 1)])),
            (13, 0, 0, True, members_of([(1, 1), (2, 0)])),
        ]
        s0 = checkpoint["s0"]
        roots, excluded = standard_roots()
        place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
        place_image(bench, checkpoint, zero_parts=("bad blocks", "map"))
        journal = open_copies_scenario(bench, s0, spoiled_copy)
        bench.events, bench.replays, bench.rebuilt, bench.seq_loads, bench.resumes = [], [], [], [], []
        bench.root_requests, bench.reads, bench.lost = [], [], 0
        await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
        case = f"copy {spoiled_copy} unreadable" if spoiled_copy is not None else "both copies read"
        assert "done" in bench.events, f"{case}: mount failed with cause {getattr(bench, 'fail_cause', None)}"
        assert bench.lost == (0 if spoiled_copy is None else 1), f"{case}: {bench.lost} summaries reported lost"
        summary_reads = {(die, block) for die, _, block, _, _, addr in bench.reads if addr == SUMMARY_PAGE * PAGE}
        assert {(0, 14), (2, 14)} <= summary_reads, f"{case}: successor 14 not scanned"
        kept = {record >> 96: record for record in journal.kept}
        image = bench.ram.mem.read(SORT_PAGE * PAGE, 32 * ENTRY)
        for index in range(32):
            value = int.from_bytes(image[index * ENTRY:(index + 1) * ENTRY], "little")
            if s0 + index in kept:
                assert value == kept[s0 + index], f"{case}: sort entry {index} is {value:#x}"
            else:
                assert value >> 95 & 1 or value >> 96 != s0 + index, f"{case}: sort entry {index} not a hole"
        operations, _ = reference_replay(kept.values(), {})
        assert bench.replays == operations, f"{case}: replay operations differ"
        # superblock 14 was written at word line 0, so the hot stream continues there at word line 2
        assert bench.resumes == [[(1, 14, 2), (1, 12, 1), (1, 13, 1)]], (case, bench.resumes)
        states = {sb: (state, protected) for sb, _, state, protected, _ in bench.rebuilt}
        assert states[11] == (SB_CLOSED, 1) and states[14] == (SB_OPEN, 1), (case, states)
        await bench.reset()


EVERY_MEMBER = members_of([(d, p) for d in range(4) for p in range(2)])
COLD_MEMBERS = members_of([(0, 0), (1, 0), (2, 1), (3, 1)])
GC_MEMBERS = members_of([(1, 1), (2, 0)])


def full_streams_scenario(bench, s0):
    """The hot and cold streams have no room left for a mount pad (L + 2 > W - 2) and GC wrote nothing."""
    journal = Journal(bench)
    seq = iter(range(s0, s0 + 100))
    lba = iter(range(1, 100))

    def records(count):
        return [map_record(next(seq), next(lba), 0, random.randrange(1, 1 << 31)) for _ in range(count)]

    for wl in range(3, 6):
        journal.write(0, 11, EVERY_MEMBER, wl, 0, records(2))
    for wl in range(0, 7):
        journal.write(1, 12, COLD_MEMBERS, wl, 0, records(1))
    return journal


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def fresh_superblock_for_full_stream(dut):
    bench = await start(dut)
    g = bench.g
    # superblock 3 has three bad blocks, so its members are the other five
    bad = {(3, 1, 0), (3, 2, 0), (3, 2, 1)}
    fresh_members = members_of([(d, p) for d in range(4) for p in range(2) if (3, d, p) not in bad])
    for case in ("fresh", "erase fails", "no free superblock"):
        bench.nand = Nand()
        checkpoint = scan_checkpoint()
        checkpoint["streams"] = [(11, 3, 0, True, EVERY_MEMBER), (12, 0, 0, True, COLD_MEMBERS),
                                 (13, 0, 0, True, GC_MEMBERS)]
        roots, excluded = standard_roots()
        place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
        # Superblocks 3 and 4 have empty bitmaps, so they are the two lowest free ones (design
        # specification, Rebuild and Resume). Without them no superblock is free.
        zero = ("bad blocks", "map") + (() if case == "no free superblock" else ("bitmap3", "bitmap4"))
        expected_image, _ = place_image(bench, checkpoint, zero_parts=zero, table_states={}, bad_blocks=bad)
        journal = full_streams_scenario(bench, checkpoint["s0"])
        bench.erase_failures = {(1, 3)} if case == "erase fails" else set()
        bench.events, bench.replays, bench.rebuilt, bench.seq_loads, bench.resumes = [], [], [], [], []
        bench.root_requests, bench.reads, bench.erases, bench.programs = [], [], [], []
        bench.resume_masks = []
        await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
        await ClockCycles(dut.clk, 20, rising=False)
        if case == "erase fails":
            assert "fail" in bench.events and bench.fail_cause == FATAL_NO_OPEN_PLACE, (case, bench.events)
            assert bench.erases[-1] == (1, 0b10, 3) and not bench.root_requests, (case, bench.erases)
            await bench.reset()
            continue
        if case == "no free superblock":
            assert "fail" in bench.events and bench.fail_cause == FATAL_NO_OPEN_PLACE, (case, bench.events)
            assert not bench.erases and not bench.root_requests, (case, bench.erases)
            await bench.reset()
            continue

        assert "done" in bench.events, f"{case}: mount failed with cause {getattr(bench, 'fail_cause', None)}"
        kept = {record >> 96: record for record in journal.kept}
        operations, _ = reference_replay(kept.values(), {})
        assert bench.replays == operations, "replay operations differ"
        # the erases cover the good blocks of each fresh superblock, and only GC gets mount pads
        assert bench.erases == [(0, 0b11, 3), (1, 0b10, 3), (3, 0b11, 3)] + [(die, 0b11, 4) for die in range(4)], (
            bench.erases)
        assert {field(program["header"], 97, 88) for program in bench.programs} == {13}, "pad outside GC stream"
        assert bench.resumes == [[(1, 3, 0), (1, 4, 0), (1, 13, 1)]], bench.resumes
        # a fresh superblock resumes with its good blocks and no skipped die
        assert bench.resume_masks == [[(fresh_members, 0), (EVERY_MEMBER, 0), (GC_MEMBERS, 0)]], bench.resume_masks
        states = {sb: (count, state, protected) for sb, count, state, protected, _ in bench.rebuilt}
        assert states[3] == (0, SB_OPEN, 1) and states[4] == (0, SB_OPEN, 1), states
        assert states[11][1:] == (SB_CLOSED, 1) and states[12][1:] == (SB_CLOSED, 1), states
        assert states[13][1:] == (SB_OPEN, 1), states
        for sb, (count, state, _) in states.items():
            if sb not in (0, 1, 3, 4, 5, 9, 11, 12, 13):
                assert count == bitmap_count(g, expected_image, sb) and state == (SB_CLOSED if count else SB_FREE)
        # the mount root records each fresh superblock at word line 0 with its good blocks, and nothing
        # for the GC stream, which continues in place
        staged = bench.root_requests[0][1]
        for stream, position in ((0, (3, 0, 0, True, fresh_members)), (1, (4, 0, 0, True, EVERY_MEMBER)),
                                 (2, (0, 0, 0, False, 0))):
            first = 22 + 24 * stream
            got = [int.from_bytes(staged[(first + k) * ENTRY:(first + k + 1) * ENTRY], "little") for k in range(3)]
            assert got == position_entries(*position), (stream, [hex(value) for value in got])
        await bench.reset()


def resume_chain_scenario(bench, s0):
    """The hot stream continued in superblock 11 at one mount and in superblock 6, which no OPEN record
    names, at the next."""
    journal = Journal(bench)
    seq = iter(range(s0, s0 + 100))
    lba = iter(range(1, 100))

    def records(count):
        return [map_record(next(seq), next(lba), 0, random.randrange(1, 1 << 31)) for _ in range(count)]

    for wl in (3, 4):
        for die in range(4):
            journal.write(0, 11, EVERY_MEMBER, wl, die, records(1))
    journal.write(0, 11, EVERY_MEMBER, 5, 0, records(2))
    journal.write(0, 6, SIX_MEMBERS, 0, 0, records(2))
    journal.write(0, 6, SIX_MEMBERS, 0, 1, records(2))
    journal.write(0, 6, SIX_MEMBERS, 1, 0, records(3))
    return journal


SIX_MEMBERS = members_of([(0, 0), (1, 0)])


@cocotb.test(timeout_time=100000, timeout_unit="us")
async def chains_from_resume_positions(dut):
    bench = await start(dut)
    checkpoint = scan_checkpoint()
    checkpoint["streams"] = [(11, 3, 0, True, EVERY_MEMBER), (12, 0, 0, True, COLD_MEMBERS),
                             (13, 0, 0, True, GC_MEMBERS)]
    # the first resume position lies in the root position's chain, the second starts a chain of its own
    checkpoint["resume"] = {0: [(11, 5, 0, True, EVERY_MEMBER), (6, 0, 0, True, SIX_MEMBERS)]}
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks", "map"), table_states={})
    s0 = checkpoint["s0"]
    journal = resume_chain_scenario(bench, s0)
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    # a chain scanned twice would release its records twice and fail with FATAL_SEQ_REPEATED
    assert "done" in bench.events, f"mount failed with cause {getattr(bench, 'fail_cause', None)}"
    kept = {record >> 96: record for record in journal.kept}
    image = bench.ram.mem.read(SORT_PAGE * PAGE, 32 * ENTRY)
    for index in range(32):
        value = int.from_bytes(image[index * ENTRY:(index + 1) * ENTRY], "little")
        if s0 + index in kept:
            assert value == kept[s0 + index], f"sort entry {index} is {value:#x}"
        else:
            assert value >> 95 & 1 or value >> 96 != s0 + index, f"sort entry {index} not a hole"
    operations, _ = reference_replay(kept.values(), {})
    assert bench.replays == operations, "replay operations differ"
    first_reads = [(block, page) for _, _, block, page, _, addr in bench.reads if addr == SUMMARY_PAGE * PAGE
                   and block == 6]
    assert first_reads and first_reads[0] == (6, 2), f"chain of superblock 6 starts at {first_reads[:1]}"
    # the hot stream resumes where its last chain ended, superblock 6 written up to word line 1
    assert bench.resumes == [[(1, 6, 3), (1, 12, 1), (1, 13, 1)]], bench.resumes
    states = {sb: (state, protected) for sb, _, state, protected, _ in bench.rebuilt}
    assert states[6] == (SB_OPEN, 1) and states[11] == (SB_CLOSED, 1), states
    # the mount root keeps both resume positions and adds none, because the stream continues in place
    staged = bench.root_requests[0][1]
    for index, position in enumerate([(11, 5, 0, True, EVERY_MEMBER), (6, 0, 0, True, SIX_MEMBERS),
                                      (0, 0, 0, False, 0)]):
        first = 22 + 3 * index
        got = [int.from_bytes(staged[(first + k) * ENTRY:(first + k + 1) * ENTRY], "little") for k in range(3)]
        assert got == position_entries(*position), (index, [hex(value) for value in got])


def ninth_position_scenario(bench):
    """Eight resume positions in use for the hot stream, whose last chain needs a fresh superblock."""
    checkpoint = scan_checkpoint()
    checkpoint["streams"] = [(11, 3, 0, True, EVERY_MEMBER), (12, 0, 0, True, COLD_MEMBERS),
                             (13, 0, 0, True, GC_MEMBERS)]
    # Seven positions lie in the root position's chain and the eighth starts the chain of superblock 6,
    # which the hot stream has written up to word line 5, so it needs a fresh superblock and a ninth
    # position.
    checkpoint["resume"] = {0: [(11, 4, 0, True, EVERY_MEMBER)] * 7 + [(6, 0, 0, True, SIX_MEMBERS)]}
    roots, excluded = standard_roots()
    place_roots(bench, roots, excluded, checkpoint, spoil_excluded={1})
    place_image(bench, checkpoint, zero_parts=("bad blocks", "map", "bitmap3"), table_states={})
    journal = Journal(bench)
    seq = iter(range(checkpoint["s0"], checkpoint["s0"] + 100))
    journal.write(0, 11, EVERY_MEMBER, 3, 0, [map_record(next(seq), 1, 0, FIRST_PPA)])
    for wl in range(6):
        journal.write(0, 6, SIX_MEMBERS, wl, 0, [map_record(next(seq), 2 + wl, 0, FIRST_PPA + 1 + wl)])


@cocotb.test(timeout_time=100000, timeout_unit="us")
async def ninth_resume_position(dut):
    bench = await start(dut)
    ninth_position_scenario(bench)
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert "done" in bench.events, (bench.events, getattr(bench, "fail_cause", None))
    assert not bench.root_requests, "mount root requested without a free resume position"
    assert (0, 0b11, 3) in bench.erases, "the hot stream did not get fresh superblock 3"

    # a checkpoint is asked for instead, with each stream where it continues: the hot stream at word
    # line 0 of its fresh superblock, the others after their mount pad on word line 0
    assert len(bench.checkpoint_requests) == 1, bench.checkpoint_requests
    fresh = sum(planes << 4 * die for die, planes, block in bench.erases if block == 3)
    expected = [(3, 0, 0, 1, fresh), (12, 1, 0, 1, COLD_MEMBERS), (13, 1, 0, 1, GC_MEMBERS)]
    positions = bench.checkpoint_requests[0][1]
    width = 10 + 10 + 6 + 1 + 256
    for stream, want in enumerate(expected):
        value = positions >> (width * stream)
        got = (field(value, 282, 273), field(value, 272, 263), field(value, 262, 257), field(value, 256, 256),
               value & ((1 << 256) - 1))
        assert got == want, (stream, got, want)


@cocotb.test(timeout_time=100000, timeout_unit="us")
async def checkpoint_without_superblock(dut):
    """The checkpoint that mount takes in place of its root finds no superblock (the valid tracker's
    no_superblock while the request waits), so mount fails with FATAL_NO_SUPERBLOCK and never
    reports mounted."""
    bench = await start(dut)
    bench.root_answer = "no_superblock"
    ninth_position_scenario(bench)
    await bench.run(lambda: "done" in bench.events or "fail" in bench.events, limit=3_000_000)
    await ClockCycles(dut.clk, 20, rising=False)
    assert len(bench.checkpoint_requests) == 1 and not bench.root_requests, (bench.checkpoint_requests, bench.root_requests)
    assert bench.events.count("fail") == 1 and "done" not in bench.events, bench.events
    assert bench.fail_cause == FATAL_NO_SUPERBLOCK, f"mount failed with cause {bench.fail_cause}"
    assert "resume_load" not in bench.events and not int(dut.mounted.value), bench.events
    assert not int(dut.busy.value), "busy after the failure"


@pytest.mark.parametrize("name", sorted(GEOMETRIES))
def test_mount(name):
    parameters = GEOMETRIES[name]
    shell = Path(__file__).with_name("tb_mount.sv")
    run_unit("tb_mount", "test_mount", f"unit_mount/mount_{name}", ["mount.f", "port.f"], [shell], parameters, seed=SEED,
             extra_env={key: str(value) for key, value in parameters.items()}, expected=22)
