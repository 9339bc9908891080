import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb_tools.runner import get_results, get_runner
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

REPO = Path(__file__).resolve().parents[3]
BUILD_ROOT = REPO / "build" / "unit_mount"
SEED = 5

# one die group (page by page) and eight die groups (whole superblock rows)
GEOMETRIES = {
    "groups2": {"NUM_DIES": 12, "NUM_SBS": 16, "NUM_WLS": 4, "NUM_LBAS": 1001, "BURSTS": 8},
    "groups8": {"NUM_DIES": 60, "NUM_SBS": 16, "NUM_WLS": 5, "NUM_LBAS": 16390, "BURSTS": 4},
}

PAGE = 4096
BEAT = 16
MAP_PAGE = 0x100
BITMAP_PAGE = 0x400
READ_COUNT_PAGE = 0x900
FORMAT_ID = 0b1_100_00
SLVERR = 2
FATAL_FORMAT_CLEAR = 7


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


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.g = geometry()
        for name in ("start", "precleared", "tracker_busy", "error_at"):
            getattr(dut, name).value = 0
        dut.map_page.value = MAP_PAGE
        dut.bitmap_page.value = BITMAP_PAGE
        dut.read_count_page.value = READ_COUNT_PAGE
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.cycle = 0
        self.events = []
        self.bursts = []
        self.beats = 0
        self.responses = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.errors = []
        self.tracker_busy_cycles = 12
        cocotb.start_soon(self.monitor())

    def clear_log(self):
        self.events = []
        self.bursts = []
        self.beats = 0
        self.responses = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.errors = []

    def event(self, name):
        self.events.append((self.cycle, name))

    async def monitor(self):
        dut = self.dut
        busy_left = None
        await RisingEdge(dut.clk)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                busy_left = None
                dut.tracker_busy.value = 0
                continue
            assert not int(dut.axi_arvalid.value), "format issued a DRAM read"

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

            # engine outputs
            if int(dut.dram_error_valid.value):
                self.errors.append((int(dut.dram_error_write.value), int(dut.dram_error_id.value),
                                    int(dut.dram_error_addr.value)))
            for name in ("tracker_start", "alloc_start", "done", "fail"):
                if int(getattr(dut, name).value):
                    self.event(name)
            if int(dut.fail.value):
                assert int(dut.fail_cause.value) == FATAL_FORMAT_CLEAR, "wrong fatal cause"

            # valid tracker: busy from two cycles after the start pulse
            if int(dut.tracker_start.value):
                busy_left = self.tracker_busy_cycles + 2
            if busy_left is not None:
                busy_left -= 1
                dut.tracker_busy.value = 1 if 0 < busy_left <= self.tracker_busy_cycles else 0
                if busy_left == 0:
                    self.event("tracker_idle")
                    busy_left = None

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

    async def run_format(self, precleared=False, limit=200_000):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = 1
        dut.precleared.value = int(precleared)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        dut.precleared.value = 0
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if any(name in ("done", "fail") for _, name in self.events):
                break
        else:
            raise AssertionError(f"format did not finish, events {self.names()}")
        await ClockCycles(dut.clk, 4, rising=False)
        assert not int(dut.busy.value), "engine busy after it finished"

    def names(self):
        return [name for _, name in self.events if name != "response"]

    def check_sequence(self):
        assert self.names() == ["tracker_start", "tracker_idle", "alloc_start", "done"], self.names()
        when = {name: cycle for cycle, name in self.events}
        last_response = max((cycle for cycle, name in self.events if name == "response"), default=0)
        assert last_response < when["tracker_start"], "valid tracker started before every write returned"
        assert when["tracker_idle"] < when["alloc_start"] < when["done"], "steps out of order"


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

    # a new format afterwards runs in full
    dut.error_at.value = 0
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


@pytest.mark.parametrize("name", sorted(GEOMETRIES))
def test_format(name):
    parameters = GEOMETRIES[name]
    build_dir = BUILD_ROOT / name
    runner = get_runner("verilator")
    sources = [REPO / "rtl" / "dcf_pkg.sv"]
    for list_name in ("common.f", "mount.f", "port.f"):
        lines = (REPO / "rtl" / list_name).read_text().splitlines()
        sources += [REPO / line.strip() for line in lines if line.strip()]
    sources.append(Path(__file__).with_name("tb_format.sv"))
    runner.build(
        sources=sources,
        hdl_toplevel="tb_format",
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
        test_module="test_format",
        hdl_toplevel="tb_format",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={key: str(value) for key, value in parameters.items()},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        seed=SEED,
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == 4, f"{num_tests} cocotb tests ran for {name}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {name}"
