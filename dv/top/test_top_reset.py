import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, OP_READ, OP_WRITE, STATUS_NOT_READY
from tb.model import Geometry
from tb.regs import BY_NAME, status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
ID_VALUE = BY_NAME["ID"].reset
SB_SELECT_VALUE = 7

# the block clears its tables and raises its ready outputs within this many cycles of reset
READY_WAIT = GEOMETRY.sbs + 256
OUTPUT_WAIT = 20_000


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


async def reset_with_first_cycle_access(env):
    """Reset, with a command and an APB read presented in the first cycle after reset."""
    accesses = {}
    # the command must be presented in that cycle whatever host backpressure the case has set
    probability = env.host.command_probability

    def queue_accesses():
        env.host.command_probability = 1.0
        accesses["command"] = env.host.submit(OP_READ, 0, 1)
        accesses["id"] = env.regs.host.read_nowait(BY_NAME["ID"].offset)

    await env.reset(before_release=queue_accesses)
    env.host.command_probability = probability
    await env.wait_until(lambda: accesses["command"].completed is not None, READY_WAIT + 256, "NOT_READY completion")
    assert accesses["command"].status == STATUS_NOT_READY
    first = env.first_cycle
    assert first["i_cmd_valid"] and first["apb_psel"] and not first["apb_penable"], f"first cycle after reset: {first}"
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
    await env.wait_until(lambda: command.completed is not None, READY_WAIT + 256, "NOT_READY completion")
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


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def first_cycle_access(dut):
    env = await formatted(dut)
    host = env.host

    # a release, a read result and a completion waiting at their ports when reset comes
    host.buffer_probability = 0.0
    host.submit(OP_WRITE, 0, 4)
    await env.drain()
    await env.flush()
    host.result_probability = 0.0
    host.completion_probability = 0.0
    host.submit(OP_READ, 0, 1)
    host.submit(OP_WRITE, 100, 1)
    waiting = ("o_buffer_valid", "o_result_valid", "o_cpl_valid")
    await env.wait_until(lambda: all(env.value(name) for name in waiting), OUTPUT_WAIT, " and ".join(waiting))

    # a command, a handle and an APB write in the first cycle after reset
    accesses = {}

    def queue_accesses():
        for name in ("buffer_probability", "result_probability", "completion_probability"):
            setattr(host, name, 1.0)
        accesses["command"] = host.submit(OP_READ, 0, 1)
        host.send_stray_handle(tag=3)
        env.regs.host.write_nowait(BY_NAME["SB_SELECT"].offset, SB_SELECT_VALUE)

    released = env.buffers.released
    await env.reset(before_release=queue_accesses)
    first_cycle = env.cycle + 1
    dram_accesses = env.dram.reads + env.dram.writes
    die_commands = len(env.channels.die_commands)
    status_ready = False
    for _ in range(READY_WAIT):
        await env.cycles(1)
        status_ready = status_ready or bool(env.value("o_status_ready"))
    first = env.first_cycle
    assert first["i_cmd_valid"] and first["i_handle_valid"], f"first cycle after reset: {first}"
    assert first["apb_psel"] and first["apb_pwrite"] and not first["apb_penable"], f"first cycle after reset: {first}"
    command = accesses["command"]
    assert command.accepted is not None and command.accepted - first_cycle < READY_WAIT, "command not taken within the clearing time"
    assert host.stray_handle is None, "handle not taken within the clearing time"
    assert status_ready, f"o_status_ready stayed low for {READY_WAIT} cycles after reset"
    await env.wait_until(lambda: command.completed is not None, 256, "NOT_READY completion")
    assert command.status == STATUS_NOT_READY
    await env.wait_until(lambda: env.buffers.released > released, 256, "release of the handle sent after reset")
    await env.regs.host.wait()
    assert await env.regs.read("SB_SELECT") == SB_SELECT_VALUE, "APB write in the first cycle after reset was lost"

    # unmounted, so nothing goes to the dies or to DRAM until format starts
    assert len(env.channels.die_commands) == die_commands, "die command before format"
    assert env.dram.reads + env.dram.writes == dram_accesses, "DRAM access before format"

    await reset_with_first_cycle_access(env)
    await env.restart()
    host.submit(OP_WRITE, 0, 8)
    await env.drain()
    await env.finish(lbas=range(128))


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_reset(case):
    run_top("test_top_reset", "reset", GEOMETRY, testcase=case)
