import pytest
import cocotb

from tb.env import Environment
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


@cocotb.test(timeout_time=30_000, timeout_unit="us")
async def random_traffic(dut):
    env = await formatted(dut)
    await env.random_traffic(1500, lbas=1024)
    await env.drain()
    await env.read_all(1024)
    await env.finish()


@cocotb.test(timeout_time=30_000, timeout_unit="us")
async def random_traffic_backpressure(dut):
    env = await formatted(dut)
    env.set_backpressure(host=0.6, dies=0.5, dram=0.7, interleave=True)
    await env.random_traffic(1500, lbas=1024)
    await env.drain()
    env.set_backpressure()
    await env.read_all(1024)
    await env.finish()


@pytest.mark.parametrize("seed", (1, 2))
@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_random(case, seed):
    run_top("test_top_random", "random", GEOMETRY, testcase=case, seeds=(seed,))
