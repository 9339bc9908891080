import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, OOB_NONE, OP_READ, OP_WRITE, SOURCE_HANDLE, STATUS_OK, UNIT_ALLOC
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)

# data slots of a die word line whose records fit one summary slot
DWL_DATA_SLOTS = GEOMETRY.dwl_slots - 1
PREPARED = 2 * GEOMETRY.dies * DWL_DATA_SLOTS
READS = 256
HELD_READS = 16

# reads of the other dies may take at most this much longer per result while one die is held
RATE_MARGIN = 1.25

# cycles for the other dies' word lines to be issued once their data has arrived
PROGRAM_ISSUE_WAIT = 10_000


def write_range(env, first, end):
    for lba in range(first, end, 8):
        env.host.submit(OP_WRITE, lba, min(8, end - lba))


async def prepared(dut):
    """Two word lines of data on every die, confirmed, so that reads of them go to the dies."""
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    write_range(env, 0, PREPARED)
    await env.drain()
    await env.flush()
    await env.settle()
    return env


def programmed_dies(env):
    """The die that holds each LBA, from the program beats seen at the die port; every LBA here is written once."""
    programs = {}
    for command in env.channels.die_commands:
        if command.kind != DIE_PROGRAM:
            continue
        for beat in command.beats:
            if beat["source"] == SOURCE_HANDLE and beat["oob_lba"] != OOB_NONE:
                where = (command.die, command.header["block"], command.header["page"] // 3, beat["oob_seq"], command.arrival)
                programs.setdefault(beat["oob_lba"], []).append(where)
    twice = {lba: where for lba, where in programs.items() if len(where) > 1}
    assert not twice, f"LBAs programmed more than once (die, block, word line, sequence, cycle): {twice}"
    return {lba: where[0][0] for lba, where in programs.items()}


def stream_programs(env, since):
    return [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM and command.header["unit"] == UNIT_ALLOC and command.arrival >= since
    ]


def cycles_per_result(commands):
    """Cycles per result over the middle three quarters of the run, away from its start and tail."""
    cycles = sorted(cycle for command in commands for cycle in command.result_cycles)
    skip = len(cycles) // 8
    window = cycles[skip : len(cycles) - skip]
    return (window[-1] - window[0]) / (len(window) - 1)


def submit_reads(env, lbas):
    return [env.host.submit(OP_READ, lba, 1) for lba in lbas]


def expect_ok(commands):
    for command in commands:
        assert command.status == STATUS_OK, f"{command.describe()} completed with {command.status}"
        assert command.results[0][0] == STATUS_OK, f"{command.describe()} read {command.results[0]}"


def log_rate(dut, held_die, baseline, held):
    dut._log.info(f"reads of the other dies: {baseline:.1f} cycles per result, {held:.1f} with die {held_die} held")


def check_rate(held_die, baseline, held):
    assert held <= RATE_MARGIN * baseline, (
        f"reads of the other dies slowed from {baseline:.1f} to {held:.1f} cycles per result while die "
        f"{held_die} was held, beyond the margin of {RATE_MARGIN}"
    )


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def busy_die_reads(dut):
    env = await prepared(dut)
    dies = programmed_dies(env)
    held_die = 1
    others = [lba for lba in range(PREPARED) if dies[lba] != held_die]
    waiting_lbas = [lba for lba in range(PREPARED) if dies[lba] == held_die][:HELD_READS]
    lbas = [env.rng.choice(others) for _ in range(READS)]

    # no die held
    baseline = submit_reads(env, lbas)
    await env.drain()
    expect_ok(baseline)

    # the held die's reads go first, so any head-of-line wait in the block shows
    env.channels.held_dies.add(held_die)
    waiting = submit_reads(env, waiting_lbas)
    reads = submit_reads(env, lbas)
    await env.wait_until(lambda: all(read.completed is not None for read in reads), None, "reads of the other dies")
    assert not any(read.results for read in waiting), f"a read of die {held_die} returned while its ready bit was low"

    rates = cycles_per_result(baseline), cycles_per_result(reads)
    log_rate(dut, held_die, *rates)

    env.channels.held_dies.discard(held_die)
    released = env.cycle
    await env.drain()
    expect_ok(reads + waiting)
    assert all(read.completed > released for read in waiting)
    check_rate(held_die, *rates)
    await env.finish()


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def busy_die_program(dut):
    env = await prepared(dut)
    dies = programmed_dies(env)
    stripe = GEOMETRY.dies * DWL_DATA_SLOTS

    # the die that the hot stream fills next, so that every other die's word line follows it
    held_die = (stream_programs(env, 0)[-1].die + 1) % GEOMETRY.dies
    others = [lba for lba in range(PREPARED) if dies[lba] != held_die]
    lbas = [env.rng.choice(others) for _ in range(READS)]

    # no die held: one word line on every die while the other dies are read
    start = env.cycle
    write_range(env, PREPARED, PREPARED + stripe)
    baseline = submit_reads(env, lbas)
    await env.drain()
    expect_ok(baseline)
    await env.flush()
    await env.settle()
    baseline_dies = sorted(program.die for program in stream_programs(env, start))
    assert baseline_dies == list(range(GEOMETRY.dies)), f"one stripe of writes programmed dies {baseline_dies}"

    # the same with the held die's word line filled first
    env.channels.held_dies.add(held_die)
    start = env.cycle
    write_range(env, PREPARED + stripe, PREPARED + 2 * stripe)
    reads = submit_reads(env, lbas)
    await env.drain()
    expect_ok(reads)
    rates = cycles_per_result(baseline), cycles_per_result(reads)
    log_rate(dut, held_die, *rates)
    await env.wait_until(
        lambda: {program.die for program in stream_programs(env, start)} == set(range(GEOMETRY.dies)) - {held_die},
        PROGRAM_ISSUE_WAIT,
        f"programs of every die but {held_die} while a program waits for die {held_die}",
    )

    env.channels.held_dies.discard(held_die)
    await env.wait_until(
        lambda: held_die in {program.die for program in stream_programs(env, start)}, None, f"program of die {held_die}"
    )
    assert programmed_dies(env)[PREPARED + stripe] == held_die, f"the stripe did not start on die {held_die}"
    check_rate(held_die, *rates)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_busy_die(case):
    run_top("test_top_busy_die", "busy_die", GEOMETRY, testcase=case)
