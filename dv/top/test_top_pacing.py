import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_READ, OP_WRITE, UNIT_GC
from tb.model import Geometry
from tb.regs import status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
RESERVE = 2
# Write progress is checked against a cycle limit of its own, because GC relocating full victims
# keeps die statuses coming and the testbench's progress watchdog would never fire.
STALL_LIMIT = 150_000


@cocotb.test(timeout_time=100_000, timeout_unit="us")
async def writes_go_on_with_full_victims(dut):
    # GC starts right after format, and a fill of fresh LBAs leaves every victim without a stale
    # slot. Such victims earn no grant, so pacing must not hold the host writes.
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format({"GC_START": 24, "GC_STOP": 26, "RESERVE": RESERVE})
    env.drive("i_pool_reserve", RESERVE)
    env.drive("i_pool_watch", 1)
    host = env.host

    gc_seen = False
    last_done = 0
    done_cycle = env.cycle
    for lba in range(0, GEOMETRY.lbas, 8):
        while len(host.in_flight) + len(host.queue) >= 32:
            await env.cycles(64)
            done = host.tally["write_blocks"]
            if done != last_done:
                last_done, done_cycle = done, env.cycle
            elif env.cycle - done_cycle >= STALL_LIMIT:
                pool = await env.regs.read("FREE_POOL")
                raise AssertionError(f"no host write completed for {STALL_LIMIT} cycles with {pool} superblocks "
                                     f"free, reserve {RESERVE}, after {done} blocks")
        host.submit(OP_WRITE, lba, 8)
        if not gc_seen and lba % 512 == 0:
            gc_seen = bool(await env.regs.read("STATUS") & status_bit("GC_ACTIVE"))
    await env.drain(timeout=4 * STALL_LIMIT)

    gc_reads = [command for command in env.channels.die_commands if command.kind == DIE_READ and command.header["unit"] == UNIT_GC]
    pool = await env.regs.read("FREE_POOL")
    env.log.info(f"fill of {GEOMETRY.lbas} LBAs done at cycle {env.cycle}, {len(gc_reads)} GC reads, {pool} free, "
                 f"lowest {env.value('o_pool_min')}")
    assert gc_seen and gc_reads, "GC never ran during the fill"
    assert not env.value("o_pool_below"), f"free pool below the reserve, lowest {env.value('o_pool_min')}"

    # the usual thresholds let GC stop, so the block can go idle for the end checks
    await env.regs.write("GC_START", 8)
    await env.regs.write("GC_STOP", 12)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_pacing(case):
    run_top("test_top_pacing", "pacing", GEOMETRY, testcase=case)
