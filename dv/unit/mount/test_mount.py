import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotb_tools.runner import get_results, get_runner
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

REPO = Path(__file__).resolve().parents[3]
BUILD_ROOT = REPO / "build" / "unit_mount"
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
MOUNT_ID = 0b1_100_00
MOUNT_UNIT = 6
ROOT_MAGIC = 0xD5F2
DIE_READ = 0
OK, UNCORRECTABLE, ERASED = 0, 3, 4
FATAL_NO_ROOT = 3
FATAL_ROOT_PARAMETERS = 4
FATAL_CHECKPOINT_READ = 5


def geometry():
    return {name: int(os.environ[name]) for name in GEOMETRIES["small"]}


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
    entries[0] = root_header(root_seq, checkpoint["s0"], g, len(checkpoint["sbs"]))
    for index, (sb, members) in enumerate(checkpoint["sbs"]):
        entries[1 + 3 * index:4 + 3 * index] = position_entries(sb, 0, 0, True, members)
    for stream, position in enumerate(checkpoint["streams"]):
        entries[13 + 3 * stream:16 + 3 * stream] = position_entries(*position)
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
        for name in ("start", "die_ready", "die_ready_bits", "die_open", "status_valid", "status"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.cycle = 0
        self.reads = []
        self.pending = []
        self.events = []
        self.cursors = []
        self.committed = []
        self.ready_probability = 0.7
        cocotb.start_soon(self.monitor())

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
            if not int(dut.rst_n.value):
                assert not int(dut.die_valid.value), "die command in reset"
                assert not int(dut.axi_arvalid.value), "DRAM read in reset"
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
            for name in ("done", "fail", "cursor_load", "committed_load"):
                if int(getattr(dut, name).value):
                    self.events.append(name)
            if int(dut.cursor_load.value):
                self.cursors.append(int(dut.cursor.value))
            if int(dut.committed_load.value):
                self.committed.append(int(dut.committed.value))
            if int(dut.fail.value):
                self.fail_cause = int(dut.fail_cause.value)

    def take_command(self, ready_bits):
        dut = self.dut
        die = int(dut.die_id.value)
        assert ready_bits >> die & 1, f"command to die {die} while its ready bit was low"
        assert die < self.g["NUM_DIES"], f"command to absent die {die}"
        assert int(dut.die_first.value) and int(dut.die_last.value), "mount read is not one beat"
        beat = int(dut.die_data.value)
        assert field(beat, 127, 126) == DIE_READ, "mount sent something other than a read"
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

    async def run(self, until, limit=400_000):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if until():
                return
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


def place_image(bench, checkpoint):
    g = bench.g
    expected = {}
    flat = []
    for name, base, slots in image_parts(g):
        for index in range(slots):
            data = random.randbytes(PAGE)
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
    for die, plane, block, page, slots, addr in root_reads:
        assert plane == 0 and slots == 1 and page % 3 == 0, "a root probe reads slot 0 of a lower page on plane 0"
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


@pytest.mark.parametrize("name", sorted(GEOMETRIES))
def test_mount(name):
    parameters = GEOMETRIES[name]
    build_dir = BUILD_ROOT / f"mount_{name}"
    runner = get_runner("verilator")
    sources = [REPO / "rtl" / "dcf_pkg.sv"]
    for list_name in ("common.f", "mount.f", "port.f"):
        lines = (REPO / "rtl" / list_name).read_text().splitlines()
        sources += [REPO / line.strip() for line in lines if line.strip()]
    sources.append(Path(__file__).with_name("tb_mount.sv"))
    runner.build(
        sources=sources,
        hdl_toplevel="tb_mount",
        parameters=parameters,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            str(REPO / "rtl" / "lint" / "verilator.vlt"),
        ],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module="test_mount",
        hdl_toplevel="tb_mount",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={key: str(value) for key, value in parameters.items()},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        seed=SEED,
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == 6, f"{num_tests} cocotb tests ran for {name}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {name}"
