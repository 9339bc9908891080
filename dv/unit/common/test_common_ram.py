import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.runner import run_unit

CYCLES = 4000


class MemoryModel:
    """Words never written hold whatever the first read returned, and must keep it."""

    def __init__(self):
        self.words = {}

    def check_read(self, address, value, where):
        if address in self.words:
            assert value == self.words[address], (
                f"{where}: address {address:#x} read {value:#x}, expected {self.words[address]:#x}"
            )
        else:
            self.words[address] = value

    def write(self, address, value):
        self.words[address] = value


def shape(dut):
    return int(dut.DEPTH.value), int(dut.WIDTH.value)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def sp_random_access(dut):
    depth, width = shape(dut)
    dut.i_rst_n.value = 1
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    model = MemoryModel()
    hot = random.sample(range(depth), min(depth, 8))
    reads = 0

    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        enable = random.random() < 0.8
        write = random.random() < 0.5
        address = random.choice(hot) if random.random() < 0.3 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_en.value = int(enable)
        dut.i_we.value = int(write)
        dut.i_addr.value = address
        dut.i_wdata.value = data

        await RisingEdge(dut.i_clk)
        await ReadOnly()

        # read-first: the port returns the word as it was before this cycle's write
        if enable:
            model.check_read(address, int(dut.o_rdata.value), f"cycle {cycle}")
            reads += 1
            if write:
                model.write(address, data)

    assert reads > CYCLES // 2


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def r1w_random_access(dut):
    depth, width = shape(dut)
    dut.i_rst_n.value = 1
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    model = MemoryModel()
    collisions = 0
    reads = 0

    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        read = random.random() < 0.7
        write = random.random() < 0.6
        write_address = random.randrange(depth)
        read_address = write_address if random.random() < 0.25 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_re.value = int(read)
        dut.i_raddr.value = read_address
        dut.i_we.value = int(write)
        dut.i_waddr.value = write_address
        dut.i_wdata.value = data

        await RisingEdge(dut.i_clk)
        await ReadOnly()

        # a read of the address written in the same cycle returns the old word
        if read:
            model.check_read(read_address, int(dut.o_rdata.value), f"cycle {cycle}")
            reads += 1
            collisions += int(write and read_address == write_address)
        if write:
            model.write(write_address, data)

    assert reads > CYCLES // 2
    assert collisions > 100


RESET_CYCLES = 6


async def fill(dut, write, addresses, width):
    contents = {}
    for address in addresses:
        await FallingEdge(dut.i_clk)
        contents[address] = random.getrandbits(width)
        write(1, address, contents[address])
    return contents


async def write_through_reset(dut, write, contents, width):
    """Writes in every reset cycle, the first included, then one in the first cycle after it."""
    mask = (1 << width) - 1
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.i_clk)
        if cycle == 0:
            dut.i_rst_n.value = 0
        address = random.choice(list(contents))
        write(1, address, contents[address] ^ mask)

    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    address = random.choice(list(contents))
    contents[address] = random.getrandbits(width)
    write(1, address, contents[address])
    await FallingEdge(dut.i_clk)
    write(0, 0, 0)


async def read_back(dut, read, contents):
    for address, value in contents.items():
        await FallingEdge(dut.i_clk)
        read(address)
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        got = int(dut.o_rdata.value)
        assert got == value, f"address {address:#x} holds {got:#x} after reset, expected {value:#x}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def sp_write_in_reset(dut):
    depth, width = shape(dut)
    dut.i_rst_n.value = 1
    dut.i_en.value = 0
    dut.i_we.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    def write(enable, address, data):
        dut.i_en.value = enable
        dut.i_we.value = enable
        dut.i_addr.value = address
        dut.i_wdata.value = data

    contents = await fill(dut, write, random.sample(range(depth), min(depth, 8)), width)
    await write_through_reset(dut, write, contents, width)

    def read(address):
        dut.i_en.value = 1
        dut.i_we.value = 0
        dut.i_addr.value = address

    await read_back(dut, read, contents)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def r1w_write_in_reset(dut):
    depth, width = shape(dut)
    dut.i_rst_n.value = 1
    dut.i_re.value = 0
    dut.i_we.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    def write(enable, address, data):
        dut.i_we.value = enable
        dut.i_waddr.value = address
        dut.i_wdata.value = data

    contents = await fill(dut, write, random.sample(range(depth), min(depth, 8)), width)
    await write_through_reset(dut, write, contents, width)

    def read(address):
        dut.i_re.value = 1
        dut.i_raddr.value = address

    await read_back(dut, read, contents)


SP_SHAPES = [(256, 32), (48, 39), (2048, 39)]
R1W_SHAPES = [(64, 64), (20, 46)]


@pytest.mark.parametrize("depth,width", SP_SHAPES)
def test_ram_sp(depth, width):
    run_unit(
        top="dcf_ram_sp",
        test_module="test_common_ram",
        build_name=f"unit_common/ram_sp_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
        testcase=["sp_random_access", "sp_write_in_reset"],
    )


@pytest.mark.parametrize("depth,width", R1W_SHAPES)
def test_ram_1r1w(depth, width):
    run_unit(
        top="dcf_ram_1r1w",
        test_module="test_common_ram",
        build_name=f"unit_common/ram_1r1w_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
        testcase=["r1w_random_access", "r1w_write_in_reset"],
    )
