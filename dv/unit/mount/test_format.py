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
SEED = 5

# one die group (page by page) and eight die groups (whole superblock rows)
GEOMETRIES = {
    "groups2": {"NUM_DIES": 12, "NUM_PLANES": 3, "NUM_SBS": 20, "NUM_WLS": 4, "NUM_LBAS": 1001, "BURSTS": 8},
    "groups8": {"NUM_DIES": 60, "NUM_PLANES": 4, "NUM_SBS": 16, "NUM_WLS": 5, "NUM_LBAS": 16390, "BURSTS": 4},
}

PAGE = 4096
BEAT = 16
MAP_PAGE = 0x100
BITMAP_PAGE = 0x400
READ_COUNT_PAGE = 0xA00
BAD_BLOCK_PAGE = 0x080
FORMAT_ID = 0b1_100_00
SLVERR = 2
FATAL_FORMAT_CLEAR = 7
TRACKER_IDLE_DELAY = 9
# the format checkpoint has S0 = 1 (interface specification, Control and status)
FIRST_SEQ = 1


def geometry():
    return {name: int(os.environ[name]) for name in GEOMETRIES["groups2"]}


def round_up(value, unit):
    return (value + unit - 1) // unit * unit


def regions(g):
    """Windows around the three regions, with a page of margin either side."""
    map_size = round_up(4 * g["NUM_LBAS"], PAGE)
    bitmap_size = g["NUM_SBS"] * 256 * 1024
    read_count_size = round_up(g["NUM_SBS"] * 512, PAGE)
    return [
        (MAP_PAGE * PAGE - PAGE, map_size + 2 * PAGE),
        (BITMAP_PAGE * PAGE - PAGE, bitmap_size + 2 * PAGE),
        (READ_COUNT_PAGE * PAGE - PAGE, read_count_size + 2 * PAGE),
    ]


def table_window(g):
    return BAD_BLOCK_PAGE * PAGE, round_up(g["NUM_SBS"] * 32, PAGE)


def cleared_words(g):
    """16-byte words format clears, by the DRAM layout of the interface specification."""
    words = []
    map_base = MAP_PAGE * PAGE
    words += [map_base + BEAT * n for n in range((g["NUM_LBAS"] + 3) // 4)]
    bitmap_base = BITMAP_PAGE * PAGE
    groups = (g["NUM_DIES"] + 7) // 8
    for block in range(g["NUM_SBS"]):
        for page in range(3 * g["NUM_WLS"]):
            for group in range(groups):
                index = (block << 21) | (page << 10) | (group << 7)
                words.append(bitmap_base + BEAT * (index >> 7))
    read_count_base = READ_COUNT_PAGE * PAGE
    words += [read_count_base + BEAT * n for n in range(g["NUM_SBS"] * 512 // BEAT)]
    return words


def draw_bad_blocks(g, rng):
    """Retired blocks per superblock: mostly a few, some none, and some superblocks with every member retired."""
    members = [(die, plane) for die in range(g["NUM_DIES"]) for plane in range(g["NUM_PLANES"])]
    table = {}
    for block in range(g["NUM_SBS"]):
        kind = rng.choice(["none", "some", "some", "all"])
        if kind == "none":
            table[block] = set()
        elif kind == "some":
            table[block] = set(rng.sample(members, rng.randint(1, len(members) - 1)))
        else:
            table[block] = set(members)
    # one superblock keeps only its highest member, which sits in the upper word at full width
    table[3] = set(members[:-1])
    return table


RESET_LOW = (
    "axi_awvalid", "axi_wvalid", "axi_bready", "axi_arvalid", "axi_rready", "tracker_valid", "tracker_clear",
    "seq_load", "alloc_start", "done", "fail", "dram_error_valid",
)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.g = geometry()
        for name in ("start", "precleared", "tracker_idle", "tracker_ready", "error_at", "read_error_at"):
            getattr(dut, name).value = 0
        dut.map_page.value = MAP_PAGE
        dut.bitmap_page.value = BITMAP_PAGE
        dut.read_count_page.value = READ_COUNT_PAGE
        dut.bad_block_page.value = BAD_BLOCK_PAGE
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.cycle = 0
        self.started = None
        self.ready_probability = 0.6
        self.clear_log()
        cocotb.start_soon(self.monitor())

    def clear_log(self):
        self.events = []
        self.bursts = []
        self.reads = []
        self.read_beats = 0
        self.streamed = []
        self.beats = 0
        self.responses = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.errors = []

    def event(self, name):
        self.events.append((self.cycle, name))

    async def monitor(self):
        dut = self.dut
        g = self.g
        table_base, table_size = table_window(g)
        await RisingEdge(dut.clk)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1

            # The tracker turns idle some cycles into the format and takes superblocks at random.
            # Inputs change here and everything is sampled once they have settled.
            idle = self.started is not None and self.cycle - self.started > TRACKER_IDLE_DELAY
            dut.tracker_idle.value = int(idle)
            dut.tracker_ready.value = int(random.random() < self.ready_probability)
            await ReadOnly()
            if not int(dut.rst_n.value):
                for name in RESET_LOW:
                    assert not int(getattr(dut, name).value), f"{name} high in reset"
                self.started = None
                continue
            if int(dut.start.value):
                self.started = self.cycle

            # write channels
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                addr, length = int(dut.axi_awaddr.value), int(dut.axi_awlen.value) + 1
                assert int(dut.axi_awid.value) == FORMAT_ID, "wrong AXI id"
                assert int(dut.axi_awsize.value) == 4 and int(dut.axi_awburst.value) == 1, "not INCR of 16 bytes"
                assert length <= 16, f"burst of {length} beats"
                assert addr % BEAT == 0, f"burst at {addr:#x} not aligned"
                assert addr // PAGE == (addr + BEAT * length - 1) // PAGE, f"burst at {addr:#x} crosses 4 KiB"
                self.bursts.append((addr, length))
                self.outstanding += 1
                self.max_outstanding = max(self.max_outstanding, self.outstanding)
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                assert int(dut.axi_wstrb.value) == 0xFFFF, "partial strobes"
                assert int(dut.axi_wdata.value) == 0, "nonzero clearing data"
                self.beats += 1
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self.responses += 1
                self.outstanding -= 1
                self.event("response")

            # bad-block table reads
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                addr, length = int(dut.axi_araddr.value), int(dut.axi_arlen.value) + 1
                assert int(dut.axi_arid.value) == FORMAT_ID, "wrong AXI id on a read"
                assert int(dut.axi_arsize.value) == 4 and int(dut.axi_arburst.value) == 1, "read not INCR of 16 bytes"
                assert length <= 16 and addr % BEAT == 0, f"read burst at {addr:#x} of {length} beats"
                assert addr // PAGE == (addr + BEAT * length - 1) // PAGE, f"read at {addr:#x} crosses 4 KiB"
                assert table_base <= addr and addr + BEAT * length <= table_base + g["NUM_SBS"] * 32, (
                    f"read at {addr:#x} outside the bad-block table"
                )
                self.reads.append((addr, length))
                self.event("read")
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
                self.read_beats += 1

            # superblock stream
            if int(dut.tracker_valid.value) and int(dut.tracker_ready.value):
                self.streamed.append((int(dut.tracker_sb.value), int(dut.tracker_usable.value)))
                self.event("stream")

            # engine outputs
            if int(dut.dram_error_valid.value):
                self.errors.append((int(dut.dram_error_write.value), int(dut.dram_error_id.value),
                                    int(dut.dram_error_addr.value)))
            if int(dut.tracker_clear.value):
                assert int(dut.tracker_idle.value), "tracker cleared while it had work in hand"
                assert not int(dut.tracker_valid.value), "tracker cleared with a superblock offered"
            for name in ("tracker_clear", "seq_load", "alloc_start", "done", "fail"):
                if int(getattr(dut, name).value):
                    self.event(name)
            if int(dut.seq_load.value):
                assert int(dut.seq_start.value) == FIRST_SEQ, f"sequence start {int(dut.seq_start.value)}"
            if int(dut.fail.value):
                assert int(dut.fail_cause.value) == FATAL_FORMAT_CLEAR, "wrong fatal cause"

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles, rising=False)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def fill(self):
        self.image = []
        for base, size in regions(self.g):
            data = bytearray(random.randbytes(size))
            self.ram.mem.write(base, bytes(data))
            self.image.append((base, data))
        self.write_table(draw_bad_blocks(self.g, random))

    def write_table(self, table):
        """The bad-block table as firmware writes it: bit block x 256 + die x 4 + plane, 1 = retired."""
        self.table = table
        base, size = table_window(self.g)
        data = bytearray(size)
        for block, retired in table.items():
            for die, plane in retired:
                index = block * 256 + die * 4 + plane
                data[index // 8] |= 1 << (index % 8)
        self.ram.mem.write(base, bytes(data))
        self.table_image = bytes(data)

    def usable(self, block):
        members = self.g["NUM_DIES"] * self.g["NUM_PLANES"]
        return int(len(self.table[block]) < members)

    def expected(self, words):
        images = [(base, bytearray(data)) for base, data in self.image]
        for word in words:
            for base, data in images:
                if base <= word < base + len(data):
                    data[word - base:word - base + BEAT] = bytes(BEAT)
                    break
            else:
                raise AssertionError(f"cleared word {word:#x} outside every window")
        return images

    def check_memory(self, words):
        for base, data in self.expected(words):
            got = self.ram.mem.read(base, len(data))
            if got != bytes(data):
                first = next(i for i in range(len(data)) if got[i] != data[i])
                raise AssertionError(
                    f"DRAM at {base + first:#x} is {got[first]:#04x}, expected {data[first]:#04x}"
                )
        base, size = table_window(self.g)
        assert self.ram.mem.read(base, size) == self.table_image, "format changed the bad-block table"

    async def run_format(self, precleared=False, limit=200_000):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = 1
        dut.precleared.value = int(precleared)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        dut.precleared.value = 0
        await self.wait_finish(limit)

    async def wait_finish(self, limit=200_000):
        dut = self.dut
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if any(name in ("done", "fail") for _, name in self.events):
                break
        else:
            raise AssertionError(f"format did not finish, events {self.names()}")
        await ClockCycles(dut.clk, 4, rising=False)
        assert not int(dut.busy.value), "engine busy after it finished"

    def names(self):
        return [name for _, name in self.events if name not in ("response", "read", "stream")]

    def check_sequence(self):
        assert self.names() == ["tracker_clear", "seq_load", "alloc_start", "done"], self.names()
        when = {name: cycle for cycle, name in self.events}
        last_response = max((cycle for cycle, name in self.events if name == "response"), default=0)
        reads = [cycle for cycle, name in self.events if name == "read"]
        streams = [cycle for cycle, name in self.events if name == "stream"]
        assert last_response < when["tracker_clear"], "valid tracker cleared before every write returned"
        assert when["tracker_clear"] > self.started + TRACKER_IDLE_DELAY, "tracker cleared before it was idle"
        assert when["tracker_clear"] < min(reads), "bad-block table read before the tracker was cleared"
        assert max(streams) < when["seq_load"] <= when["alloc_start"] < when["done"], "steps out of order"

        # every superblock once, in order, usable when a configured member is still good
        expected = [(block, self.usable(block)) for block in range(self.g["NUM_SBS"])]
        assert self.streamed == expected, f"superblocks streamed {self.streamed}, expected {expected}"
        assert self.read_beats == 2 * self.g["NUM_SBS"], f"{self.read_beats} table beats read"
        assert len(self.reads) > 1, "the whole table in one burst"
        assert not int(self.dut.axi_rvalid.value), "read data left over"


async def start(dut):
    random.seed(SEED)
    bench = Bench(dut)
    await bench.reset(cycles=5)
    return bench


@cocotb.test(timeout_time=500, timeout_unit="us")
async def clear_exact(dut):
    bench = await start(dut)
    bench.fill()
    await bench.run_format()
    bench.check_sequence()
    words = cleared_words(bench.g)
    assert bench.beats == len(words), f"{bench.beats} beats written, {len(words)} words to clear"
    assert bench.responses == len(bench.bursts), "responses missing"
    assert bench.max_outstanding > 1, "one burst at a time"
    assert not bench.errors
    bench.check_memory(words)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def precleared(dut):
    bench = await start(dut)
    bench.fill()
    await bench.run_format(precleared=True)
    bench.check_sequence()
    assert not bench.bursts and bench.beats == 0, "DRAM written with PRECLEARED"
    bench.check_memory([])


@cocotb.test(timeout_time=500, timeout_unit="us")
async def usable_edges(dut):
    bench = await start(dut)
    bench.fill()

    # alternately no retired member and every member retired, with the tracker always ready
    g = bench.g
    members = {(die, plane) for die in range(g["NUM_DIES"]) for plane in range(g["NUM_PLANES"])}
    bench.write_table({block: (members if block % 2 else set()) for block in range(g["NUM_SBS"])})
    bench.ready_probability = 1.0
    await bench.run_format(precleared=True)
    bench.check_sequence()
    assert [usable for _, usable in bench.streamed] == [1 - block % 2 for block in range(g["NUM_SBS"])]


@cocotb.test(timeout_time=500, timeout_unit="us")
async def write_error(dut):
    bench = await start(dut)
    bench.fill()

    # an error response on the third burst, the engine stops issuing and fails
    dut.error_at.value = 3
    await bench.run_format()
    assert bench.names() == ["fail"], bench.names()
    assert bench.responses == len(bench.bursts), "failed before every write returned"
    assert len(bench.errors) == 1, f"{len(bench.errors)} error reports"
    assert bench.errors[0] == (1, FORMAT_ID, bench.bursts[2][0]), bench.errors
    assert len(bench.bursts) <= 3 + bench.g["BURSTS"], "clearing ran on after the error"
    assert not bench.reads and not bench.streamed, "sweep after a failed clear"

    # a new format afterwards runs in full
    dut.error_at.value = 0
    bench.clear_log()
    await bench.run_format()
    bench.check_sequence()
    bench.check_memory(cleared_words(bench.g))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def read_error(dut):
    bench = await start(dut)
    bench.fill()

    # an error on the upper word of superblock 5, which is then never offered
    dut.read_error_at.value = 2 * 5 + 2
    await bench.run_format(precleared=True)
    assert bench.names() == ["tracker_clear", "fail"], bench.names()
    assert len(bench.errors) == 1, f"{len(bench.errors)} error reports"
    assert bench.errors[0] == (0, FORMAT_ID, BAD_BLOCK_PAGE * PAGE + 5 * 32 + BEAT), bench.errors
    assert bench.streamed == [(block, bench.usable(block)) for block in range(5)], bench.streamed
    assert bench.read_beats == sum(length for _, length in bench.reads), "failed before every read returned"
    assert not int(dut.axi_rvalid.value), "read data left over"

    dut.read_error_at.value = 0
    await ClockCycles(dut.clk, 4, rising=False)
    bench.clear_log()
    await bench.run_format()
    bench.check_sequence()
    bench.check_memory(cleared_words(bench.g))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reset_mid_clear(dut):
    bench = await start(dut)
    bench.fill()
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    while len(bench.bursts) < 10:
        await FallingEdge(dut.clk)
    await bench.reset(cycles=3)
    assert not int(dut.busy.value), "engine busy after reset"
    await ClockCycles(dut.clk, 20, rising=False)
    assert not int(dut.axi_awvalid.value) and not int(dut.axi_wvalid.value), "DRAM traffic after reset"

    bench.clear_log()
    await bench.run_format()
    bench.check_sequence()
    bench.check_memory(cleared_words(bench.g))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reset_mid_sweep(dut):
    bench = await start(dut)
    bench.fill()
    await FallingEdge(dut.clk)
    dut.start.value = 1
    dut.precleared.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.precleared.value = 0
    while len(bench.streamed) < 3:
        await FallingEdge(dut.clk)
    await bench.reset(cycles=3)
    assert not int(dut.busy.value), "engine busy after reset"
    await ClockCycles(dut.clk, 20, rising=False)
    assert not int(dut.axi_arvalid.value) and not int(dut.tracker_valid.value), "sweep went on after reset"

    bench.clear_log()
    await bench.run_format(precleared=True)
    bench.check_sequence()
    bench.check_memory([])


@cocotb.test(timeout_time=500, timeout_unit="us")
async def start_in_first_cycle_after_reset(dut):
    bench = await start(dut)
    bench.fill()
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    while len(bench.bursts) < 10:
        await FallingEdge(dut.clk)

    # reset mid-clear, then a start seen by the edge that ends the reset
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    bench.clear_log()
    dut.rst_n.value = 1
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await bench.wait_finish()
    bench.check_sequence()
    bench.check_memory(cleared_words(bench.g))


@pytest.mark.parametrize("name", sorted(GEOMETRIES))
def test_format(name):
    parameters = GEOMETRIES[name]
    shell = Path(__file__).with_name("tb_format.sv")
    run_unit("tb_format", "test_format", f"unit_mount/{name}", ["mount.f", "port.f"], [shell], parameters, seed=SEED,
             extra_env={key: str(value) for key, value in parameters.items()}, expected=8)
