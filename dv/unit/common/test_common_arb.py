import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tb.runner import run_unit


class RoundRobin:
    def __init__(self, size):
        self.size = size
        self.next_first = 0

    def grant(self, requests):
        for offset in range(self.size):
            requester = (self.next_first + offset) % self.size
            if (requests >> requester) & 1:
                return requester
        return None

    def advance(self, winner):
        self.next_first = (winner + 1) % self.size


async def start(dut):
    dut.i_rst_n.value = 0
    dut.i_req.value = 0
    dut.i_advance.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for _ in range(2):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def step(dut, model, requests, advance, where):
    """Drive one cycle and check the grant against the model; returns the winner."""
    dut.i_req.value = requests
    expected = model.grant(requests)
    take = advance and expected is not None
    dut.i_advance.value = int(take)
    await ReadOnly()

    grant = int(dut.o_grant.value)
    if expected is None:
        assert grant == 0, f"{where}: grant {grant:#x} without request"
    else:
        assert grant == 1 << expected, f"{where}: grant {grant:#x}, expected requester {expected}"
        assert int(dut.o_index.value) == expected, f"{where}: index"
    if take:
        model.advance(expected)
    await FallingEdge(dut.i_clk)
    return expected if take else None


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def constant_request_rotates(dut):
    size = int(dut.N.value)
    await start(dut)
    model = RoundRobin(size)
    everyone = (1 << size) - 1
    last_grant = [0] * size

    for turn in range(1, 20 * size + 1):
        winner = await step(dut, model, everyone, True, f"turn {turn}")
        assert winner == (turn - 1) % size
        last_grant[winner] = turn
        # every requester has been granted within the last N grants
        if turn >= size:
            assert min(last_grant) > turn - size, f"turn {turn}: {last_grant}"


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def random_requests(dut):
    size = int(dut.N.value)
    await start(dut)
    model = RoundRobin(size)
    waited = [0] * size
    steady = random.getrandbits(size) | 1

    for cycle in range(5000):
        if cycle % 500 == 0:
            steady = random.getrandbits(size) | 1
        requests = steady | random.getrandbits(size)
        winner = await step(dut, model, requests, random.random() < 0.6, f"cycle {cycle}")

        # a requester that never drops its request waits at most N - 1 grants
        if winner is not None:
            for requester in range(size):
                if requester == winner:
                    waited[requester] = 0
                elif (steady >> requester) & 1:
                    waited[requester] += 1
                    assert waited[requester] < size, f"cycle {cycle}: requester {requester} starved"
        if cycle % 500 == 499:
            waited = [0] * size


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def reset_under_traffic(dut):
    size = int(dut.N.value)
    await start(dut)
    model = RoundRobin(size)
    resets = 0

    for cycle in range(3000):
        if random.random() < 0.02:
            dut.i_rst_n.value = 0
            dut.i_req.value = random.getrandbits(size)
            dut.i_advance.value = 0
            await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            model = RoundRobin(size)
            resets += 1
        requests = random.getrandbits(size)
        await step(dut, model, requests, random.random() < 0.7, f"cycle {cycle}")

    assert resets > 20


@pytest.mark.parametrize("size", [1, 4, 5, 16])
def test_rr_arb(size):
    run_unit(
        top="dcf_rr_arb",
        test_module="test_common_arb",
        build_name=f"unit_common/rr_arb_{size}",
        parameters={"N": size},
    )
