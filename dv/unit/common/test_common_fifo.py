import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tb.runner import run_unit


class Producer:
    def __init__(self, width):
        self.width = width
        self.valid = False
        self.data = 0

    def next(self, rate, force=False):
        # valid/ready rule: an offered word stays until it is taken
        if not self.valid and (force or random.random() < rate):
            self.valid = True
            self.data = random.getrandbits(self.width)

    def drop(self):
        self.valid = False


async def run_traffic(dut, cycles, in_rate, out_rate, reset_rate):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    producer = Producer(width)
    model = deque()
    stats = {"push": 0, "pop": 0, "full": 0, "reset": 0, "first_push": 0}
    reset_left = 3
    after_reset = False

    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        where = f"cycle {cycle}"

        # reset now and then, in the middle of traffic
        if reset_left == 0 and random.random() < reset_rate:
            reset_left = random.randint(1, 3)
        in_reset = reset_left > 0
        if in_reset:
            producer.drop()
        producer.next(in_rate, force=after_reset)

        dut.i_rst_n.value = int(not in_reset)
        dut.i_valid.value = int(producer.valid)
        dut.i_data.value = producer.data
        dut.i_ready.value = int(random.random() < out_rate)
        await ReadOnly()

        ready = bool(dut.o_ready.value)
        valid = bool(dut.o_valid.value)
        if in_reset:
            assert not ready and not valid, f"{where}: handshake open during reset"
        else:
            assert int(dut.o_count.value) == len(model), f"{where}: count"
            assert ready == (len(model) < depth), f"{where}: ready with {len(model)} held"
            assert valid == (len(model) > 0), f"{where}: valid with {len(model)} held"
            if valid:
                assert int(dut.o_data.value) == model[0], f"{where}: data out of order"

        push = producer.valid and ready
        pop = valid and bool(dut.i_ready.value)
        if pop:
            model.popleft()
            stats["pop"] += 1
        if push:
            model.append(producer.data)
            producer.drop()
            stats["push"] += 1
            stats["first_push"] += int(after_reset)
        stats["full"] += int(not in_reset and len(model) == depth)

        if in_reset:
            model.clear()
            reset_left -= 1
            stats["reset"] += int(reset_left == 0)
            after_reset = reset_left == 0
        else:
            after_reset = False

    return stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def backpressure(dut):
    stats = await run_traffic(dut, cycles=6000, in_rate=0.7, out_rate=0.4, reset_rate=0.0)
    assert stats["push"] > 1000 and stats["full"] > 100, stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def drain_fast(dut):
    stats = await run_traffic(dut, cycles=3000, in_rate=0.3, out_rate=0.9, reset_rate=0.0)
    assert stats["pop"] > 500, stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def reset_under_traffic(dut):
    stats = await run_traffic(dut, cycles=6000, in_rate=0.6, out_rate=0.5, reset_rate=0.01)
    assert stats["reset"] > 20 and stats["first_push"] > 10, stats


@pytest.mark.parametrize("depth,width", [(4, 16), (5, 8), (1, 12), (16, 33)])
def test_fifo(depth, width):
    run_unit(
        top="dcf_fifo",
        test_module="test_common_fifo",
        build_name=f"unit_common/fifo_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
    )
