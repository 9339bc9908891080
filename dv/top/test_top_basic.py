import pytest
import cocotb

from tb.env import Environment
from tb.formats import (
    DIE_PROGRAM,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    SOURCE_HANDLE,
    STATUS_DUPLICATE_TAG,
    STATUS_LBA_RANGE,
    STATUS_NOT_READY,
    STATUS_OK,
    STATUS_ZERO_LENGTH,
)
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


async def complete(env, command, timeout=200_000):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command.status


def program_holding(env, handle):
    for command in env.channels.die_commands:
        if command.kind == DIE_PROGRAM and any(
            beat["source"] == SOURCE_HANDLE and beat["handle"] == handle for beat in command.beats
        ):
            return command
    return None


def expect_data(command, tags):
    assert command.status == STATUS_OK, f"{command.describe()} completed with {command.status}"
    got = [command.results[offset] for offset in range(command.nlb)]
    assert got == [(STATUS_OK, tag) for tag in tags], f"{command.describe()} read {got}"


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def write_read_trim_flush(dut):
    env = await formatted(dut)
    host = env.host

    for lba in range(0, 64, 8):
        host.submit(OP_WRITE, lba, 8)
    await env.drain()
    for lba in range(0, 64, 4):
        host.submit(OP_READ, lba, 4)
    await env.drain()

    host.submit(OP_WRITE, 5, 3)
    host.submit(OP_TRIM, 20, 10)
    host.submit(OP_READ, 0, 32)
    host.submit(OP_WRITE, 22, 1, cold=True)
    host.submit(OP_READ, 16, 16)
    await env.drain()

    await env.flush()
    await env.read_all(64)
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def immediate_errors(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    early = env.host.submit(OP_READ, 0, 1)
    assert await complete(env, early) == STATUS_NOT_READY
    await env.format()

    assert await complete(env, env.host.submit(OP_READ, 0, 0)) == STATUS_ZERO_LENGTH
    assert await complete(env, env.host.submit(OP_WRITE, 10, 0)) == STATUS_ZERO_LENGTH
    assert await complete(env, env.host.submit(OP_READ, GEOMETRY.lbas - 2, 3)) == STATUS_LBA_RANGE
    assert await complete(env, env.host.submit(OP_TRIM, 0xFFFF_FFF0, 0x20)) == STATUS_LBA_RANGE
    assert await complete(env, env.host.submit(OP_FLUSH, GEOMETRY.lbas, 0)) == STATUS_OK

    # a write kept in flight by holding back its handles
    env.host.handle_probability = 0.0
    original = env.host.submit(OP_WRITE, 100, 4, tag=17)
    await env.wait_until(lambda: original.accepted is not None, 1000, "original write accepted")
    duplicate = env.host.submit(OP_READ, 200, 1, tag=17)
    assert await complete(env, duplicate) == STATUS_DUPLICATE_TAG
    assert original.completed is None
    env.host.handle_probability = 1.0
    assert await complete(env, original) == STATUS_OK

    released = env.buffers.released
    env.host.send_stray_handle(tag=99)
    await env.wait_until(lambda: env.buffers.released > released, 2000, "release of a stray handle")
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def overwrite_while_program_awaits_status(dut):
    env = await formatted(dut)
    host = env.host

    first = host.submit(OP_WRITE, 40, 1)
    await complete(env, first)
    old_handle = first.handles[0]
    host.submit(OP_FLUSH, 0, 1)
    await env.wait_until(lambda: program_holding(env, old_handle) is not None, 200_000, "program of the first copy")

    # hold every die status so the program stays unconfirmed
    env.channels.status_probability = 0.0
    second = host.submit(OP_WRITE, 40, 1)
    assert await complete(env, second) == STATUS_OK
    read = host.submit(OP_READ, 40, 1)
    assert await complete(env, read) == STATUS_OK
    assert read.results[0] == (STATUS_OK, second.data_tags[0])
    assert env.buffers.live[old_handle].block_refs == 1, "old copy released before its program status"

    env.channels.status_probability = 1.0
    await env.wait_until(lambda: old_handle not in env.buffers.block_held(), 200_000, "release after program success")
    await env.drain()
    read = host.submit(OP_READ, 40, 1)
    await complete(env, read)
    assert read.results[0] == (STATUS_OK, second.data_tags[0])
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def handle_order_overlapping_writes(dut):
    env = await formatted(dut)
    host = env.host

    # both commands accepted before any handle, then handles strictly in acceptance order
    host.handle_probability = 0.0
    older = host.submit(OP_WRITE, 100, 8)
    younger = host.submit(OP_WRITE, 104, 8)
    await env.wait_until(lambda: younger.accepted is not None, 2000, "both writes accepted")
    host.handle_probability = 1.0
    assert await complete(env, older) == STATUS_OK
    assert await complete(env, younger) == STATUS_OK
    assert older.completed < younger.completed, "the younger overlapping write completed before the older one"

    read = host.submit(OP_READ, 100, 12)
    await complete(env, read)
    expect_data(read, older.data_tags[:4] + younger.data_tags)
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def handle_order_interleaved_writes(dut):
    env = await formatted(dut)
    host = env.host

    host.handle_probability = 0.0
    first = host.submit(OP_WRITE, 200, 4)
    second = host.submit(OP_WRITE, 300, 4)
    await env.wait_until(lambda: second.accepted is not None, 2000, "both writes accepted")
    host.script_handles([second, first, second, first, first, second, second, first])
    host.handle_probability = 1.0
    assert await complete(env, first) == STATUS_OK
    assert await complete(env, second) == STATUS_OK
    assert not host.handle_script

    reads = [host.submit(OP_READ, 200, 4), host.submit(OP_READ, 300, 4)]
    await env.drain()
    expect_data(reads[0], first.data_tags)
    expect_data(reads[1], second.data_tags)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_basic(case):
    run_top("test_top_basic", "basic", GEOMETRY, testcase=case)
