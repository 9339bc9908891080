from pathlib import Path

import cocotb
import pytest
from cocotb_tools.runner import get_results, get_runner

from alloc_env import Config, start

REPO = Path(__file__).resolve().parents[3]
BUILD_ROOT = REPO / "build" / "unit_alloc"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def steady_traffic(dut):
    env = await start(dut, Config(), seed=11)
    await env.run(12000)
    await env.drain(6000)
    env.check_end()
    stats = env.stats
    dut._log.info(f"steady traffic: {stats}")
    assert stats["programs"] > 60 and stats["closed"] >= 3 and stats["switches"] >= 6, stats
    assert stats["cas_fail"] > 10 and stats["hits"] > 100 and stats["misses"] > 100, stats
    assert stats["retains"] == stats["hits"] and stats["extras"] > 20 and stats["pads"] > 5, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def backpressure(dut):
    config = Config(ready_rate=0.3, write_rate=0.8, reloc_rate=0.4, query_rate=0.6,
                    map_delay=80, program_delay=200)
    env = await start(dut, config, seed=12)
    await env.run(8000)
    await env.drain(10000)
    env.check_end()
    assert env.stats["programs"] > 20 and env.stats["switches"] >= 3, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def summary_overflow(dut):
    # records that set no slot fill the hot die word lines past one summary
    config = Config(extra_rate=0.95, gc_extra_rate=0.3, write_rate=0.03, reloc_rate=0.05,
                    pad_rate=0.0)
    env = await start(dut, config, seed=13)
    await env.run(8000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["multi_summary"] > 3 and env.stats["extras"] > 1000, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def program_failures(dut):
    # a failed die keeps its slots, so each stream stops once it comes back to that die
    config = Config(program_fail_rate=0.15)
    env = await start(dut, config, seed=14)
    await env.run(8000)
    await env.drain(6000)
    env.check_end(failures_allowed=True)
    assert env.stats["program_fail"] >= 1 and env.stats["releases"] > 50, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def erase_failures_and_dram_errors(dut):
    config = Config(erase_fail_rate=0.2, dram_error_rate=0.3, bad_plane_rate=0.2)
    env = await start(dut, config, seed=15)
    await env.run(10000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["erase_fail"] >= 3 and env.stats["dram_error"] >= 2, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_under_traffic(dut):
    env = await start(dut, Config(), seed=16)
    for length in (1500, 700, 2500):
        await env.run(length)
        await env.reset(cycles=env.rng.randint(1, 5))
    await env.run(4000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["programs"] > 30, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def busy_die(dut):
    # one die stays busy with a program staged for it, and the other dies keep getting commands
    env = await start(dut, Config(pad_rate=0.01), seed=17)
    await env.run(3000)
    blocked = 1
    while blocked in env.commands or env.offered is not None:
        await env.step()
    env.blocked_dies = {blocked}
    window_start = env.cycle
    await env.run(6000)
    waiting = [dwl for stream in env.streams for dwl in stream.inflight.values()
               if dwl.die == blocked and dwl.staged_page is not None and not dwl.programmed]
    assert waiting, "no program for the busy die was waiting"
    assert all(die != blocked for cycle, _, die in env.starts if cycle >= window_start), \
        "command started on the busy die"
    staged_at = min(dwl.staged_at for dwl in waiting)
    others = [start for start in env.starts if start[0] > staged_at]
    programs = [start for start in others if start[1] == "program"]
    dut._log.info(f"busy die {blocked}: {len(others)} commands to other dies after its program "
                  f"was staged, {len(programs)} of them programs, {env.stats}")
    assert len(programs) >= 2, f"programs for other dies held up: {others}"
    env.blocked_dies = set()
    await env.drain(10000)
    env.check_end()
    assert env.stats["interleaved"] > 0 and env.stats["withdrawn"] > 0 and env.stats["held"] > 0, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def retain_waits_for_buffer_port(dut):
    # A query hits an unconfirmed slot while the buffer port is stalled. The retain stays queued,
    # and the front end is told only in the cycle after it transfers.
    env = await start(dut, Config(query_rate=0.0, program_delay=400), seed=18)
    await env.run(1500)
    env.traffic = False
    unconfirmed = [slot for slot in env.slots.values() if slot.dwl.status is None]
    assert unconfirmed, "no unconfirmed slot to query"
    slot = unconfirmed[0]
    env.query = slot.ppa
    env.hold_after_query = True
    while env.query is not None:
        await env.step()
    await env.run(40)
    assert env.hits and env.hits[-1][1] == slot.handle, "query did not hit the unconfirmed slot"
    assert not any(cycle > env.hits[-1][0] for cycle, _ in env.retains_sent), "retain went out while stalled"
    env.hold_buffer = False
    await env.run(20)
    answered = env.hits[-1][0]
    sent = [cycle for cycle, handle in env.retains_sent if handle == slot.handle and cycle > answered]
    assert sent and sent[0] >= answered + 30, f"retain of {slot.handle:#x} answered at {answered}, sent {sent}"
    env.traffic = True
    await env.run(500)
    await env.drain(6000)
    env.check_end()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def empty_word_lines(dut):
    # pads seal word lines before any data slot is assigned, and each die must open again after
    config = Config(pad_rate=0.3, write_rate=0.05, reloc_rate=0.0, extra_rate=0.0)
    env = await start(dut, config, seed=19)
    await env.run(6000)
    empty = [(cycle, stream, die) for cycle, stream, die, slots in env.programs if slots == 0]
    assert empty, f"no word line was programmed without data slots: {env.stats}"
    first_cycle, first_stream, first_die = empty[0]
    later = [cycle for cycle, stream, die, _ in env.programs
             if cycle > first_cycle and stream == first_stream and die == first_die]
    assert later, f"stream {first_stream} never programmed die {first_die} again after an empty word line"
    await env.drain(6000)
    env.check_end()
    dut._log.info(f"empty word lines: {len(empty)} of {len(env.programs)} programs, {env.stats}")


GEOMETRIES = {
    "d4p2w4": {"NUM_DIES": 4, "NUM_PLANES": 2, "NUM_SBS": 16, "NUM_WLS": 4},
    "d3p4w3": {"NUM_DIES": 3, "NUM_PLANES": 4, "NUM_SBS": 12, "NUM_WLS": 3},
}


@pytest.mark.parametrize("geometry", sorted(GEOMETRIES))
def test_write_alloc(geometry):
    sources = [REPO / "rtl" / "dcf_pkg.sv"]
    for name in ("common.f", "alloc.f"):
        sources += [REPO / line.strip() for line in (REPO / "rtl" / name).read_text().splitlines()
                    if line.strip()]
    build_dir = BUILD_ROOT / geometry
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="dcf_write_alloc",
        parameters=GEOMETRIES[geometry],
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    str(REPO / "rtl" / "lint" / "verilator.vlt")],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module="test_alloc",
        hdl_toplevel="dcf_write_alloc",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
    )

    # a run that collected no test must not pass
    num_tests, num_failed = get_results(results)
    assert num_tests == 9, f"expected 9 cocotb tests, ran {num_tests}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
