import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, OP_READ, OP_WRITE, STATUS_NOT_READY
from tb.model import Geometry
from tb.regs import BY_NAME, status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
ID_VALUE = BY_NAME["ID"].reset


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


async def reset_with_first_cycle_access(env):
    """Reset, with a command and an APB read set up for the first cycle after reset."""
    accesses = {}

    def queue_accesses():
        env.host.mounted = False
        accesses["command"] = env.host.submit(OP_READ, 0, 1)
        accesses["id"] = env.regs.host.read_nowait(BY_NAME["ID"].offset)

    await env.reset(before_release=queue_accesses)
    await env.wait_until(lambda: accesses["command"].completed is not None, GEOMETRY.sbs + 512, "NOT_READY completion")
    assert accesses["command"].status == STATUS_NOT_READY
    await env.wait_until(lambda: env.regs.host.count_rx > 0, 64, "APB read in the first cycle after reset")
    (data, _), = list(env.regs.host.queue_rx)
    env.regs.host.queue_rx.clear()
    assert int.from_bytes(data, "little") == ID_VALUE, "ID register read in the first cycle after reset"


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def reset_idle(dut):
    env = await formatted(dut)
    env.host.submit(OP_WRITE, 7, 4)
    await env.drain()
    await env.flush()
    await env.settle()
    await env.reset()
    assert not await env.regs.read("STATUS") & status_bit("MOUNTED"), "block mounted after reset"
    for name in ("NEXT_SEQ", "FREE_POOL", "SB_SELECT"):
        assert await env.regs.read(name) == 0, f"{name} holds a value across reset"
    command = env.host.submit(OP_WRITE, 7, 1)
    await env.wait_until(lambda: command.completed is not None, GEOMETRY.sbs + 512, "NOT_READY completion")
    assert command.status == STATUS_NOT_READY

    await env.restart()
    await env.random_traffic(100, lbas=256)
    await env.finish()


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def reset_in_traffic(dut):
    env = await formatted(dut)
    env.set_backpressure(host=0.7, dies=0.6, dram=0.8)
    await env.random_traffic(400, lbas=1024)
    await env.cycles(env.rng.randint(1, 400))
    await reset_with_first_cycle_access(env)

    env.set_backpressure()
    await env.drain()
    await env.restart()
    await env.read_all(1024)
    await env.random_traffic(300, lbas=1024)
    await env.drain()
    await env.read_all(1024)
    await env.finish()


def half_sent_program(env):
    return any(state.partial is not None for state in env.channels.die_state)


def queued_program(env):
    return any(command.kind == DIE_PROGRAM for state in env.channels.die_state for command in state.queue)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def reset_with_program_beats_half_sent(dut):
    env = await formatted(dut)
    env.channels.queue_limit = 6
    env.channels.ready_probability = 0.08
    for lba in range(0, 960, 16):
        env.host.submit(OP_WRITE, lba, 16)
    await env.wait_until(
        lambda: half_sent_program(env) and queued_program(env), 400_000, "a half-sent program with programs queued"
    )

    # keep one die running so the block must wait for it to report idle
    busy = [die for die in range(GEOMETRY.dies) if env.channels.die_state[die].long is not None]
    await reset_with_first_cycle_access(env)
    if busy:
        assert not env.channels.die_idle(busy[0]), "the running operation should outlast the reset"
    env.channels.ready_probability = 1.0
    await env.drain()
    await env.restart()
    await env.read_all(960)
    env.host.submit(OP_WRITE, 0, 16)
    await env.drain()
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_reset(case):
    run_top("test_top_reset", "reset", GEOMETRY, testcase=case)
