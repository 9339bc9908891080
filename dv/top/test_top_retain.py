import pytest
import cocotb

from tb.env import Environment
from tb.formats import BUFFER_MSG, BUFFER_RETAIN, OP_READ, OP_WRITE, STATUS_OK
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
LBA = 40
RETAIN_WAIT = 2_000
HOLD = 500


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


def retain_waiting(env, handle):
    if not env.value("o_buffer_valid"):
        return False
    message = BUFFER_MSG.unpack(env.value("o_buffer"))
    return message.op == BUFFER_RETAIN and message.handle == handle


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def retain_before_result(dut):
    env = await formatted(dut)
    host = env.host

    # one block, so its die word line is far from full and the slot stays unconfirmed
    write = host.submit(OP_WRITE, LBA, 1)
    await env.drain()
    handle = write.handles[0]
    assert env.buffers.live[handle].block_refs == 1

    # the retain for the read waits at the buffer port, so the result must wait behind it
    host.buffer_probability = 0.0
    read = host.submit(OP_READ, LBA, 1)
    await env.wait_until(lambda: retain_waiting(env, handle), RETAIN_WAIT, f"retain of handle {handle:#06x}")
    await env.cycles(HOLD)
    assert not read.results, "read result transferred while the retain of its handle waited at the buffer port"

    host.buffer_probability = 1.0
    await env.drain()
    assert read.status == STATUS_OK
    assert read.results[0] == (STATUS_OK, write.data_tags[0])
    await env.finish(lbas=range(64))


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_retain(case):
    run_top("test_top_retain", "retain", GEOMETRY, testcase=case)
