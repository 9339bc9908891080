import cocotb
import pytest

from tb.runner import run_unit
from test_common_fifo import run_traffic


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def backpressure(dut):
    stats = await run_traffic(dut, cycles=6000, in_rate=0.7, out_rate=0.4, reset_rate=0.0)
    assert stats["push"] > 1000 and stats["full"] > 100, stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def drain_fast(dut):
    stats = await run_traffic(dut, cycles=3000, in_rate=0.3, out_rate=0.9, reset_rate=0.0)
    assert stats["pop"] > 500, stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def push_and_pop_every_cycle(dut):
    stats = await run_traffic(dut, cycles=3000, in_rate=1.0, out_rate=1.0, reset_rate=0.0)
    assert stats["pop"] > 2900, stats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def reset_under_traffic(dut):
    stats = await run_traffic(dut, cycles=6000, in_rate=0.6, out_rate=0.5, reset_rate=0.01)
    assert stats["reset"] > 20 and stats["first_push"] > 10, stats


@pytest.mark.parametrize("depth,width", [(2, 8), (5, 12), (16, 33), (64, 72)])
def test_ram_fifo(depth, width):
    run_unit(
        top="dcf_ram_fifo",
        test_module="test_common_ram_fifo",
        build_name=f"unit_common/ram_fifo_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
    )
