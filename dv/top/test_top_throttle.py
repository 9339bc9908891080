import pytest
import cocotb

from tb.env import Environment, plan_layout
from tb.formats import OP_WRITE
from tb.model import Geometry
from tb.nand import SCALED, Timing
from tb.regs import status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)

# SORT_SIZE 260 puts the throttle span at 260 x 256 - 65,536 = 1,024 sequence numbers
SORT_SIZE = 260
SPAN = SORT_SIZE * 256 - 65_536

# programs and erases five times faster than the scaled timings
SHORT = Timing(read=50, program=300, erase=600, suspend=10, transfer=4)

# A held write may wait for a whole checkpoint, which at this size is far shorter than this.
STALL_LIMIT = 40_000


async def formatted(dut, span_mark, timing=SCALED):
    env = Environment(dut, timing=timing)
    env.layout = plan_layout(GEOMETRY, sort_size=SORT_SIZE)
    await env.start()
    await env.reset()
    await env.format({"SEQ_SPAN_MARK": span_mark, "CHECKPOINT_OPENS": 0})
    return env


async def registers(env):
    status = await env.regs.read("STATUS")
    next_seq = await env.regs.read("NEXT_SEQ")
    checkpoint_seq = await env.regs.read("CHECKPOINT_SEQ")
    return status, next_seq, checkpoint_seq


async def stalled(env, error, written):
    """Adds the throttle's registers to the report of a stall."""
    status, next_seq, checkpoint_seq = await registers(env)
    throttled = bool(status & status_bit("THROTTLED"))
    return AssertionError(
        f"{error}; after {written} writes STATUS {status:#x} (THROTTLED {int(throttled)}), NEXT_SEQ {next_seq}, "
        f"CHECKPOINT_SEQ {checkpoint_seq}, throttle span {SPAN}"
    )


async def show_throttle(env, shown):
    """Logs the checkpoint and throttle flags when they change."""
    status, next_seq, checkpoint_seq = await registers(env)
    flags = status & (status_bit("CHECKPOINTING") | status_bit("THROTTLED"))
    if (flags, checkpoint_seq) != shown:
        env.log.info(f"cycle {env.cycle}: STATUS {status:#x}, NEXT_SEQ {next_seq}, CHECKPOINT_SEQ {checkpoint_seq}")
    return flags, checkpoint_seq


async def write_run(env, count, in_flight):
    """Single-block writes to consecutive LBAs. The case fails if no write completes for STALL_LIMIT cycles."""
    host = env.host
    last_done = 0
    done_cycle = env.cycle
    shown = None
    try:
        for lba in range(count):
            while len(host.in_flight) + len(host.queue) >= in_flight:
                await env.cycles(1)
                if env.cycle % 256 == 0:
                    shown = await show_throttle(env, shown)
                done = host.tally["writes"]
                if done != last_done:
                    last_done, done_cycle = done, env.cycle
                elif env.cycle - done_cycle >= STALL_LIMIT:
                    raise AssertionError(f"no write completed for {STALL_LIMIT} cycles")
            host.submit(OP_WRITE, lba % GEOMETRY.lbas, 1)
        await env.drain(timeout=STALL_LIMIT)
    except AssertionError as error:
        raise await stalled(env, error, host.tally["writes"]) from error


async def checkpoint_went_on(env, first_seq):
    status, next_seq, checkpoint_seq = await registers(env)
    assert checkpoint_seq > first_seq, (
        f"no checkpoint committed after the span passed SEQ_SPAN_MARK (NEXT_SEQ {next_seq}, CHECKPOINT_SEQ {checkpoint_seq})"
    )
    assert not status & status_bit("THROTTLED"), f"THROTTLED still set with the host idle, STATUS {status:#x}"


@cocotb.test(timeout_time=100_000, timeout_unit="us")
async def throttle_during_checkpoint(dut):
    # The span mark leaves 196 changes to the span, fewer than commit while the checkpoint programs
    # its image, so the throttle engages inside the checkpoint, which must still commit.
    env = await formatted(dut, span_mark=828, timing=SHORT)
    first_seq = await env.regs.read("CHECKPOINT_SEQ")
    await write_run(env, 2_000, in_flight=16)
    await checkpoint_went_on(env, first_seq)
    await env.finish(lbas=range(2_000))


@cocotb.test(timeout_time=100_000, timeout_unit="us")
async def throttle_below_span(dut):
    # One write at a time, so at most one change is admitted and not committed. Nothing may be held
    # before the span reaches SEQ_SPAN_MARK, where a checkpoint starts.
    env = await formatted(dut, span_mark=1_000)
    first_seq = await env.regs.read("CHECKPOINT_SEQ")
    await write_run(env, 1_200, in_flight=1)
    await checkpoint_went_on(env, first_seq)
    await env.finish(lbas=range(1_200))


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_throttle(case):
    run_top("test_top_throttle", "throttle", GEOMETRY, testcase=case)
