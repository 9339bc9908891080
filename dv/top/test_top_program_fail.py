import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, OP_FLUSH, OP_READ, OP_WRITE, SOURCE_HANDLE, STATUS_OK
from tb.model import Geometry
from tb.regs import stream_fields
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)

# below the progress watchdog, so that a stall reports the stream's registers and the failures met
STALL_LIMIT = 15_000


def programs_holding(env, handle):
    return [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM and any(beat["source"] == SOURCE_HANDLE and beat["handle"] == handle for beat in command.beats)
    ]


async def complete(env, command, timeout=200_000):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command.status


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def overwrite_while_program_fails(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    host = env.host

    first = host.submit(OP_WRITE, 41, 1)
    await complete(env, first)
    dead_handle = first.handles[0]
    host.submit(OP_FLUSH, 0, 1)
    await env.wait_until(lambda: programs_holding(env, dead_handle), 200_000, "program of the doomed copy")
    (program,) = programs_holding(env, dead_handle)
    header = program.header
    env.nand.fail_program(program.die, header["planes"], block=header["block"], wl=header["page"] // 3)

    # the overwrite lands while the failing program still awaits its status
    env.channels.status_probability = 0.0
    second = host.submit(OP_WRITE, 41, 1)
    assert await complete(env, second) == STATUS_OK
    env.channels.status_probability = 1.0
    await env.wait_until(lambda: dead_handle not in env.buffers.block_held(), 200_000, "release of the dead slot")
    assert programs_holding(env, dead_handle) == [program], "a dead failed slot was re-driven"

    read = host.submit(OP_READ, 41, 1)
    await complete(env, read)
    assert read.results[0] == (STATUS_OK, second.data_tags[0])
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def open_records_fail_twice(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    host = env.host
    first = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]

    # word line 4 of die 1 holds the successor's second set of OPEN records, and the set is
    # journaled again in word line 5 of die 2
    failures = [(1, 4), (2, 5)]
    for die, wl in failures:
        env.nand.fail_program(die, 0b01, block=first, wl=wl)

    # about twice the data slots of one superblock
    blocks = 2 * GEOMETRY.dies * GEOMETRY.wls * 12 * GEOMETRY.planes
    done_cycle = env.cycle
    last_done = 0
    for lba in range(0, blocks, 4):
        while len(host.in_flight) + len(host.queue) >= 16:
            await env.cycles(16)
            done = host.tally["writes"]
            if done != last_done:
                last_done, done_cycle = done, env.cycle
            elif env.cycle - done_cycle >= STALL_LIMIT:
                status = await env.regs.read("STATUS")
                cause = await env.regs.read("FATAL_CAUSE")
                raise AssertionError(
                    f"no write completed for {STALL_LIMIT} cycles after {done} writes, STATUS {status:#x}, "
                    f"FATAL_CAUSE {cause}, {sum(rule['count'] == 0 for rule in env.nand.program_failures)} of "
                    f"{len(failures)} program failures injected"
                )
        host.submit(OP_WRITE, lba, 4)
    await env.drain()
    assert all(rule["count"] == 0 for rule in env.nand.program_failures), "a program failure was never met"
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_program_fail(case):
    run_top("test_top_program_fail", "program_fail", GEOMETRY, testcase=case)
