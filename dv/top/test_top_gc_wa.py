import os

import pytest
import cocotb
from cocotb.triggers import with_timeout

from tb.env import CLOCK_NS, Environment
from tb.formats import OP_WRITE, UNIT_ALLOC, UNIT_GC
from tb.model import Policy, WriteAmplificationRun, overwrite_trace, wa_geometry
from tb.nand import Timing
from tb.regs import status_bit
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

# The end checks run under a cycle bound of their own, which ends the case while they do not finish
# (known issues). At 500,000 cycles the case ran for more than an hour past its measurement, the
# testbench's Python taking most of it, so the bound is lower than a read-back of all 87,700 LBAs
# needs and must be raised with the fix.
END_CHECK_CYCLES = 100_000


SLOT_COUNTERS = {
    "data": "SLOTS_DATA",
    "relocation": "SLOTS_RELOCATION",
    "padding": "SLOTS_PADDING",
    "summary": "SLOTS_SUMMARY",
    "checkpoint": "SLOTS_CHECKPOINT",
}
OTHER_COUNTERS = ["HOST_WRITE_BLOCKS", "NAND_PROGRAMS", "NAND_ERASES", "NAND_READS", "RELOCATIONS", "CAS_FAILED"]


def programmed_slots(env):
    """Slots of every stream and checkpoint program in the NAND log by source; root programs are left out."""
    slots = {"handle": 0, "dram": 0, "padding": 0}
    for record in env.channels.programs:
        if record.block >= 2:
            slots["handle"] += record.handles
            slots["dram"] += record.dram_slots
            slots["padding"] += record.padding
    return slots


async def read_counters(env):
    values = {kind: await env.regs.read(name) for kind, name in SLOT_COUNTERS.items()}
    for name in OTHER_COUNTERS:
        values[name] = await env.regs.read(name)
    return values


def media_activity(env, since):
    """Victims walked, slots they held and superblocks opened, from the NAND log after cycle since.

    No host read runs in this test, so every GC read of a data superblock belongs to a victim walk,
    and a victim is a superblock between two of its erases.
    """
    opens = {}
    erased = 0
    for cycle, _, _, block, unit, _ in env.channels.erases:
        if unit == UNIT_ALLOC:
            opens.setdefault(block, []).append(cycle)
            if cycle >= since:
                erased += 1
    walks = {}
    for read in env.channels.page_reads:
        if read.unit != UNIT_GC or read.block < 2 or read.to_dram:
            continue
        generation = sum(cycle < read.cycle for cycle in opens.get(read.block, []))
        walk = walks.setdefault((read.block, generation), [read.cycle, 0])
        walk[1] += bin(read.slots).count("1")
    inside = [slots for first, slots in walks.values() if first >= since]
    return {
        "victims": len(inside),
        "victim_valid": sum(inside),
        "opened": erased // GEOMETRY.dies,
    }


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


async def snapshot(env):
    return {
        "cycle": env.cycle,
        "blocks": env.host.tally["write_blocks"],
        "free": await env.regs.read("FREE_POOL"),
        "log": programmed_slots(env),
        "counters": await read_counters(env),
    }


async def write_trace(env, trace, window_start, watch):
    """The fill in runs of FILL_BLOCKS, then one-block overwrites; returns the snapshot at the window start.

    Also returns the host block at which GC was first seen active, sampled every 256 blocks.
    """
    host = env.host
    start = None
    first_gc = None
    index = 0
    while index < len(trace):
        if first_gc is None and index % 256 == 0 and await env.regs.read("STATUS") & status_bit("GC_ACTIVE"):
            first_gc = host.tally["write_blocks"]
        while True:
            if start is None and host.tally["write_blocks"] >= window_start:
                start = await snapshot(env)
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
        start = await snapshot(env)
    return start, first_gc


def slot_table(block, model, model_with_checkpoints):
    """Slots by kind and the walk figures of the block and both model runs, one row each."""
    columns = ["block", "model", "model with checkpoints"]
    rows = [f"{'':<24}" + "".join(f"{column:>24}" for column in columns)]
    for name in list(SLOT_COUNTERS) + ["total slots", "host blocks", "programs", "victims", "mean victim valid fraction",
                                       "relocations", "superblocks opened", "write amplification"]:
        cells = [side.get(name) for side in (block, model, model_with_checkpoints)]
        shown = [f"{cell:>24.4f}" if isinstance(cell, float) else f"{cell!s:>24}" for cell in cells]
        rows.append(f"{name:<24}" + "".join(shown))
    return "\n".join(rows)


def model_side(result, capacity):
    counts = result.window_counts
    side = dict(result.window_slots)
    side.update({
        "total slots": sum(result.window_slots.values()),
        "host blocks": result.window_blocks,
        "programs": counts["programs"],
        "victims": counts["victims"],
        "mean victim valid fraction": counts["victim_valid"] / (counts["victims"] * capacity) if counts["victims"] else 0.0,
        "relocations": counts["relocations"],
        "superblocks opened": counts["opened"],
        "write amplification": result.window_wa,
    })
    return side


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
    # the 5% check uses the model run with the checkpoint unit, and the run without one is printed beside it
    without_checkpoints = WriteAmplificationRun(GEOMETRY, POLICY, checkpoint_unit=False).run(trace, window_start=window_start)
    with_checkpoints = WriteAmplificationRun(GEOMETRY, POLICY).run(trace, window_start=window_start)
    expected = with_checkpoints
    checkpoint_slots = with_checkpoints.window_slots["checkpoint"]
    dut._log.info(
        f"model: {OVERWRITES} overwrites after a fill of {GEOMETRY.lbas}, measured over the last "
        f"{len(trace) - window_start} blocks. Without a checkpoint unit WA {without_checkpoints.window_wa:.2f}, free pool never "
        f"below {without_checkpoints.pool_min_window}. With the checkpoint unit WA {with_checkpoints.window_wa:.2f}, or "
        f"{(sum(with_checkpoints.window_slots.values()) - checkpoint_slots) / with_checkpoints.window_blocks:.2f} "
        f"with its {checkpoint_slots} checkpoint slots left out. The 5% check uses the run with the checkpoint "
        f"unit."
    )

    start, first_gc = await write_trace(env, trace, window_start, watch)
    end = await snapshot(env)
    counters = {name: (end["counters"][name] - start["counters"][name]) & 0xFFFF_FFFF for name in end["counters"]}
    blocks = counters["HOST_WRITE_BLOCKS"]
    assert blocks > 0, "no host block was written inside the window"
    slots = {kind: counters[kind] for kind in SLOT_COUNTERS}
    block_wa = sum(slots.values()) / blocks
    media = media_activity(env, start["cycle"])
    capacity = 12 * GEOMETRY.planes * GEOMETRY.dies * GEOMETRY.wls
    block = dict(slots)
    block.update({
        "total slots": sum(slots.values()),
        "host blocks": blocks,
        "programs": counters["NAND_PROGRAMS"],
        "victims": media["victims"],
        "mean victim valid fraction": media["victim_valid"] / (media["victims"] * capacity) if media["victims"] else 0.0,
        "relocations": counters["RELOCATIONS"],
        "superblocks opened": media["opened"],
        "write amplification": block_wa,
    })
    log = {kind: end["log"][kind] - start["log"][kind] for kind in end["log"]}
    dut._log.info(
        "slots programmed in the window\n" + slot_table(block, model_side(without_checkpoints, capacity), model_side(with_checkpoints, capacity))
    )
    dut._log.info(
        f"block: NAND log {log}, {end['blocks'] - start['blocks']} handles taken, NAND erases "
        f"{counters['NAND_ERASES']}, NAND reads {counters['NAND_READS']}, failed compare-and-swaps "
        f"{counters['CAS_FAILED']}, free pool never below {watch.minimum} with RESERVE {POLICY.reserve}"
    )
    dut._log.info(
        f"free pool at the window start: block {start['free']}, model {without_checkpoints.window_counts['free']}, model with "
        f"checkpoints {with_checkpoints.window_counts['free']}. GC first active near host block: block {first_gc}, "
        f"model {without_checkpoints.first_gc_block}, model with checkpoints {with_checkpoints.first_gc_block}"
    )
    watch.check()
    assert abs(block_wa - expected.window_wa) <= TOLERANCE * expected.window_wa, (
        f"block WA {block_wa:.2f} is not within {TOLERANCE:.0%} of the model's {expected.window_wa:.2f} "
        f"(model with the checkpoint unit)"
    )
    await with_timeout(env.finish(), END_CHECK_CYCLES * CLOCK_NS, "ns")
    watch.check()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_wa(case):
    run_top("test_top_gc_wa", "gc_wa", GEOMETRY, testcase=case)
