import pytest
import cocotb

from tb.env import Environment
from tb.formats import OP_READ, OP_TRIM, OP_WRITE, STATUS_OK, STATUS_UNWRITTEN
from tb.model import Geometry
from tb.nand import NOMINAL, SCALED
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry.full()
MISS_TARGET = 8
HIT_TARGET = 2
DRAM_LATENCY = 200
LINE = 16
CLOCK_MHZ = 1000 / 3
READ_RATE_TARGET = 3.4e6
COMMANDS = 256


async def formatted(dut, read_latency=20):
    env = Environment(dut, read_latency=read_latency)
    await env.start()
    await env.reset()
    await env.format()
    return env


def cycles_per_result(commands):
    """Cycles per result over the middle three quarters of the run, away from its start and tail."""
    cycles = sorted(cycle for command in commands for cycle in command.result_cycles)
    skip = len(cycles) // 8
    window = cycles[skip : len(cycles) - skip]
    return (window[-1] - window[0]) / (len(window) - 1)


async def read_rate(env, lbas):
    """Issues one-block reads back to back and returns cycles per result."""
    commands = [env.host.submit(OP_READ, lba, 1) for lba in lbas]
    await env.drain()
    for command in commands:
        if command.results[0][0] not in (STATUS_OK, STATUS_UNWRITTEN):
            raise AssertionError(f"{command.describe()} gave status {command.results[0][0]}")
    return cycles_per_result(commands)


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def lookup_rate(dut):
    env = await formatted(dut, read_latency=DRAM_LATENCY)

    # every lookup misses: each read touches a map line nothing has touched since format
    base = 1 << 24
    misses = [base + LINE * k for k in range(2048)]
    miss_rate = await read_rate(env, misses)
    dut._log.info(f"lookups with every one missing, DRAM latency {DRAM_LATENCY}: one every {miss_rate:.2f} cycles")

    # every lookup hits: the last 64 lines fetched above, read entry by entry
    hits = [base + LINE * line + offset for offset in range(LINE) for line in range(2048 - 64, 2048)]
    hit_rate = await read_rate(env, hits)
    dut._log.info(f"lookups with every one hitting: one every {hit_rate:.2f} cycles")

    assert miss_rate <= MISS_TARGET, f"missing lookups: one every {miss_rate:.2f} cycles, target {MISS_TARGET}"
    assert hit_rate <= HIT_TARGET, f"hitting lookups: one every {hit_rate:.2f} cycles, target {HIT_TARGET}"
    await env.finish(lbas=misses[:256])


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def read_latency(dut):
    env = await formatted(dut)
    write = env.host.submit(OP_WRITE, 777, 1)
    await env.drain()
    await env.flush()
    await env.settle()

    samples = []
    for _ in range(4):
        read = env.host.submit(OP_READ, 777, 1)
        await env.drain()
        assert read.results[0] == (STATUS_OK, write.data_tags[0])
        samples.append(env.block_read_latency(read))
    dut._log.info(f"block's own read latency: {min(samples)} to {max(samples)} cycles (command to die beat plus status to result)")
    assert samples and all(sample > 0 for sample in samples)
    await env.finish(lbas=[777])


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def write_read_trim_flush(dut):
    env = await formatted(dut)
    host = env.host
    lbas = [0, 15, 16, 1 << 20, GEOMETRY.lbas - 40, 1_234_567_000]
    for lba in lbas:
        host.submit(OP_WRITE, lba, 32)
    await env.drain()
    for lba in lbas:
        host.submit(OP_READ, lba, 32)
    host.submit(OP_TRIM, lbas[3] + 4, 8)
    host.submit(OP_WRITE, lbas[4] + 30, 10)
    host.submit(OP_READ, 0, 1)
    await env.drain()
    await env.flush()
    touched = sorted({lba + offset for lba in lbas for offset in range(40) if lba + offset < GEOMETRY.lbas})
    for lba in touched:
        host.submit(OP_READ, lba, 1)
    await env.drain()
    await env.finish(lbas=touched)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def read_rate_nominal(dut):
    env = await formatted(dut)

    # one word line of data on every die and plane, written with the scaled program time
    written = 64 * 47
    for lba in range(0, written, 32):
        env.host.submit(OP_WRITE, lba, 32)
    await env.drain()
    await env.flush()
    await env.settle()

    # the reads alone run at the nominal timings, writes at these would take half a million cycles each
    env.channels.timing = NOMINAL
    lbas = [env.rng.randrange(written) for _ in range(3000)]
    rate = await read_rate(env, lbas)
    reads_per_second = CLOCK_MHZ * 1e6 / rate
    dut._log.info(f"random 4 KiB reads at the nominal NAND timings: one every {rate:.1f} cycles, {reads_per_second / 1e6:.2f} M/s")
    assert all(command.results[0][0] == STATUS_OK for command in env.host.completed[-len(lbas):])
    assert reads_per_second >= READ_RATE_TARGET, f"{reads_per_second / 1e6:.2f} M reads/s, target {READ_RATE_TARGET / 1e6:.1f} M"
    env.channels.timing = SCALED
    await env.finish(lbas=range(written))


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_full(case):
    run_top("test_top_full", "full", GEOMETRY, testcase=case)
