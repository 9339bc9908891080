import pytest
import cocotb

from tb.env import Environment
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)


@cocotb.test(timeout_time=100_000, timeout_unit="us")
async def overwrite_into_gc(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()

    # several times the spare space in overwrites of a small LBA range, so the run depends on GC
    await env.random_traffic(600, lbas=2048, max_blocks=16, mix=(0, 1, 0, 0))
    await env.random_traffic(4000, lbas=2048, max_blocks=8, mix=(1, 6, 1, 1))
    await env.drain()
    await env.read_all(2048)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc(case):
    run_top("test_top_gc", "gc", GEOMETRY, testcase=case)
