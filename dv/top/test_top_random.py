import cocotb
import pytest

from tb.env import Environment
from tb.model import Geometry
from tb.runner import run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=16, wls=8, lbas=3000)
THRESHOLDS = {"GC_START": 4, "GC_STOP": 6}


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format(THRESHOLDS)
    return env


@cocotb.test()
async def random_traffic(dut):
    env = await formatted(dut)
    await env.random_traffic(1500, lbas=1024)
    await env.drain()
    await env.read_all(1024)
    await env.finish()


@cocotb.test()
async def random_traffic_backpressure(dut):
    env = await formatted(dut)
    env.set_backpressure(host=0.6, dies=0.5, dram=0.7, interleave=True)
    await env.random_traffic(1500, lbas=1024)
    await env.drain()
    env.set_backpressure()
    await env.read_all(1024)
    await env.finish()


@cocotb.test()
async def overwrite_into_gc(dut):
    env = await formatted(dut)
    await env.random_traffic(600, lbas=GEOMETRY.lbas, max_blocks=16, mix=(0, 1, 0, 0))
    await env.random_traffic(3000, lbas=GEOMETRY.lbas, max_blocks=4, mix=(1, 6, 1, 1))
    await env.drain()
    await env.read_all()
    await env.finish()


@pytest.mark.parametrize("seed", [1, 2])
def test_top_random(seed):
    run_top("test_top_random", "random", GEOMETRY, seed=seed)
