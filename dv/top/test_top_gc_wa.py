import os

import pytest
import cocotb

from tb.env import Environment
from tb.formats import OP_WRITE
from tb.model import Policy, WriteAmplificationRun, overwrite_trace, wa_geometry
from tb.nand import Timing
from tb.runner import cocotb_cases, run_top

GEOMETRY = wa_geometry()
POLICY = Policy()
THRESHOLDS = {
    "RESERVE": POLICY.reserve,
    "GC_START": POLICY.gc_start,
    "GC_STOP": POLICY.gc_stop,
    "EPOCH_CLOSES": POLICY.epoch_closes,
    "CHECKPOINT_OPENS": POLICY.checkpoint_opens,
    "SEQ_SPAN_MARK": POLICY.seq_span_mark,
}
TOLERANCE = 0.05
TRACE_SEED = 1
OUTSTANDING = 64
FILL_BLOCKS = 8

# Write amplification follows from the allocation and victim rules, not from media time, so the run
# uses short array times to fit more overwrites into the same wall clock. No host read meets a
# running program before the end checks, so the long suspend time costs nothing and keeps the
# progress limit near that of the scaled timings.
WA_TIMING = Timing(read=25, program=100, erase=250, suspend=3_000, transfer=2)

# The plan's run is 3N overwrites measured over the last 2N. The default is the part of it that fits the
# time given to one top-level case, measured over its last half, and DCF_WA_OVERWRITES sets any other
# length.
OVERWRITES = int(os.environ.get("DCF_WA_OVERWRITES", GEOMETRY.lbas // 12))


def programmed_slots(env):
    """Slots of every stream and checkpoint program in the NAND log by source; root programs are left out."""
    slots = {"handle": 0, "dram": 0, "padding": 0}
    for record in env.channels.programs:
        if record.block >= 2:
            slots["handle"] += record.handles
            slots["dram"] += record.dram_slots
            slots["padding"] += record.padding
    return slots


class PoolWatch:
    """The shell's monitor compares the tracker's pool count with RESERVE in every cycle."""

    def __init__(self, env, reserve):
        self.env = env
        self.reserve = reserve

    def start(self):
        self.env.drive("i_pool_reserve", self.reserve)
        self.env.drive("i_pool_watch", 1)

    def check(self):
        below = self.env.value("o_pool_below")
        if below:
            raise AssertionError(f"free pool below RESERVE {self.reserve} in {below} cycles, lowest {self.minimum}")

    @property
    def minimum(self):
        return self.env.value("o_pool_min")


async def write_trace(env, trace, window_start, watch):
    """The fill in runs of FILL_BLOCKS, then one-block overwrites; returns the slots and host blocks at the window start."""
    host = env.host
    start = None
    index = 0
    while index < len(trace):
        while True:
            if start is None and host.tally["write_blocks"] >= window_start:
                start = (programmed_slots(env), host.tally["write_blocks"])
            if len(host.in_flight) + len(host.queue) < OUTSTANDING:
                break
            await env.cycles(1)
        count = 1
        if index < GEOMETRY.lbas:
            count = min(FILL_BLOCKS, GEOMETRY.lbas - index)
        host.submit(OP_WRITE, trace[index], count)
        if index // 4096 != (index + count) // 4096:
            watch.check()
            env.log.info(f"write {index} of {len(trace)}, cycle {env.cycle}, free pool {await env.regs.read('FREE_POOL')}")
        index += count
    await env.drain()
    if start is None:
        start = (programmed_slots(env), host.tally["write_blocks"])
    return start


@cocotb.test(timeout_time=2_000_000_000, timeout_unit="ns")
async def wa_random_overwrite(dut):
    env = Environment(dut, timing=WA_TIMING)
    env.keep_log()
    await env.start()
    await env.reset()
    await env.format(thresholds=THRESHOLDS)
    watch = PoolWatch(env, POLICY.reserve)
    watch.start()

    trace = overwrite_trace(GEOMETRY, OVERWRITES, TRACE_SEED)
    window_start = GEOMETRY.lbas + OVERWRITES // 2
    if OVERWRITES == 3 * GEOMETRY.lbas:
        window_start = GEOMETRY.lbas + GEOMETRY.lbas
    model = WriteAmplificationRun(GEOMETRY, POLICY)
    expected = model.run(trace, window_start=window_start)
    dut._log.info(
        f"model: {OVERWRITES} overwrites after a fill of {GEOMETRY.lbas}, WA {expected.window_wa:.2f} over the last "
        f"{len(trace) - window_start} blocks, free pool never below {expected.pool_min_window}"
    )

    start_slots, start_blocks = await write_trace(env, trace, window_start, watch)
    end_slots = programmed_slots(env)
    slots = {kind: end_slots[kind] - start_slots[kind] for kind in end_slots}
    blocks = env.host.tally["write_blocks"] - start_blocks
    assert blocks > 0, "no host block was written inside the window"
    block_wa = sum(slots.values()) / blocks
    dut._log.info(
        f"block: WA {block_wa:.2f} ({sum(slots.values())} slots over {blocks} host blocks, {slots}), model "
        f"{expected.window_wa:.2f} ({sum(expected.window_slots.values())} slots over {expected.window_blocks} host "
        f"blocks, {expected.by_source()}), free pool never below {watch.minimum} with RESERVE {POLICY.reserve}"
    )
    watch.check()
    assert abs(block_wa - expected.window_wa) <= TOLERANCE * expected.window_wa, (
        f"block WA {block_wa:.2f} is not within {TOLERANCE:.0%} of the model's {expected.window_wa:.2f}"
    )
    await env.finish()
    watch.check()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_wa(case):
    run_top("test_top_gc_wa", "gc_wa", GEOMETRY, testcase=case)
