import random

import pytest
import cocotb

from tb.formats import OP_READ, OP_WRITE, STATUS_OK
from tb.ideal import rate_workload
from tb.nand import CAPACITY, SCALED
from tb.regs import status_bit
from tb.runner import cocotb_cases, run_top
from test_top_full import GEOMETRY, READ_RATE_TARGET, measured_read_rate

# one one-block write beside every WRITE_EVERY reads, to LBAs the read trace never touches
WRITE_EVERY = 4
WRITE_SEED = 11


async def sample_gc(env, until, samples, every=1024):
    while not until():
        samples.append(bool(await env.regs.read("STATUS") & status_bit("GC_ACTIVE")))
        await env.cycles(every)


@cocotb.test(timeout_time=60_000, timeout_unit="us")
async def read_rate_with_writes_capacity(dut):
    env, lbas, alone, ideal = await measured_read_rate(dut, CAPACITY, "capacity")
    env.keep_log()
    dut._log.info(f"reads only: {alone}")

    # the same read trace again, now with writes interleaved at the command port
    _, trace, window = rate_workload(GEOMETRY)
    taken = set(lbas)
    rng = random.Random(WRITE_SEED)
    reads, writes = [], []
    env.channels.timing = CAPACITY
    for index, lba in enumerate(trace):
        reads.append(env.host.submit(OP_READ, lba, 1))
        if index % WRITE_EVERY == 0:
            while True:
                target = rng.randrange(GEOMETRY.lbas)
                if target not in taken:
                    break
            taken.add(target)
            writes.append(env.host.submit(OP_WRITE, target, 1))
    samples = []
    census = cocotb.start_soon(sample_gc(env, lambda: not env.host.busy(), samples))
    await env.drain(timeout=8_000_000)
    await census
    env.channels.retime(SCALED)

    bad = [command for command in reads if command.results.get(0, (None,))[0] != STATUS_OK]
    assert not bad, f"{len(bad)} reads did not return their data, first {bad[0].describe()}"
    mixed = window.rate(sorted(command.completed for command in reads))
    active = sum(samples) / len(samples) if samples else 0.0
    dut._log.info(f"capacity timings, {len(reads)} reads with {len(writes)} writes underneath")
    dut._log.info(f"  block with writes: {mixed}")
    dut._log.info(f"  block, reads only: {alone}")
    dut._log.info(f"  NAND model under the ideal FTL, reads only: {ideal}")
    dut._log.info(f"  GC_ACTIVE in {active:.0%} of {len(samples)} samples")
    assert mixed.per_second >= READ_RATE_TARGET, f"block with writes {mixed}, target {READ_RATE_TARGET / 1e6:.1f} M reads/s"
    await env.finish(lbas=sorted(taken))
    assert active > 0, "GC never ran while the writes went on, so this is not the read rate with GC underneath"


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_rate(case):
    run_top("test_top_gc_rate", "gc_rate", GEOMETRY, testcase=case)
