import pytest
import cocotb

from tb.env import Environment
from tb.formats import (
    OP_READ,
    OP_WRITE,
    STATUS_DUPLICATE_TAG,
    STATUS_LBA_RANGE,
    STATUS_NOT_READY,
    STATUS_OK,
    STATUS_UNWRITTEN,
    STATUS_ZERO_LENGTH,
)
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
TAG = 42
ACCEPT_WAIT = 1_000
COMPLETION_WAIT = 2_000

# the second reuse comes this many cycles after the first, well after the rejection has been decided
LATE_REUSE = 16

SURPLUS = 3
SURPLUS_HELD = 32
SURPLUS_WAIT = 1_000


async def accepted(env, command):
    await env.wait_until(lambda: command.accepted is not None, ACCEPT_WAIT, f"acceptance of {command.describe()}")


async def completed(env, commands):
    await env.wait_until(lambda: all(command.completed is not None for command in commands), COMPLETION_WAIT, "completions")


async def reuse_while_held(env, rejected_op, lba, nlb, expected):
    """A rejected command's tag reused, once at once and once later, while its completion is held back."""
    host = env.host
    host.completion_probability = 0.0
    rejected = host.submit(rejected_op, lba, nlb, tag=TAG)
    early = host.submit(OP_READ, 16, 1, tag=TAG)
    await accepted(env, early)
    await env.cycles(LATE_REUSE)
    late = host.submit(OP_READ, 16, 1, tag=TAG)
    await accepted(env, late)
    assert rejected.completed is None, "a completion transferred while i_cpl_ready was low"

    host.completion_probability = 1.0
    await completed(env, [rejected, early, late])
    assert rejected.status == expected
    assert early.status == STATUS_DUPLICATE_TAG, f"tag reused at once completed with {early.status}"
    assert late.status == STATUS_DUPLICATE_TAG, f"tag reused {LATE_REUSE} cycles later completed with {late.status}"


async def reuse_after_completion(env, rejected_op, lba, nlb, expected):
    """The tag is presented again in the first cycle after the rejection's completion transfers."""
    host = env.host
    reuses = []

    def present_again(command, cycle):
        if command is rejected:
            reuses.append((cycle, host.submit(OP_READ, 16, 1, tag=TAG)))

    host.completion_listeners.append(present_again)
    host.completion_probability = 0.0
    rejected = host.submit(rejected_op, lba, nlb, tag=TAG)
    await accepted(env, rejected)
    await env.cycles(LATE_REUSE)
    host.completion_probability = 1.0
    await completed(env, [rejected])
    ((cycle, reuse),) = reuses
    await completed(env, [reuse])
    host.completion_listeners.remove(present_again)
    assert rejected.status == expected
    assert reuse.status == STATUS_OK, f"tag reused after its completion transferred completed with {reuse.status}"
    assert reuse.results == {0: (STATUS_UNWRITTEN, None)}
    assert reuse.accepted > cycle


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    return env


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def tag_reuse_zero_length(dut):
    env = await formatted(dut)
    await reuse_while_held(env, OP_READ, 0, 0, STATUS_ZERO_LENGTH)
    await reuse_after_completion(env, OP_READ, 0, 0, STATUS_ZERO_LENGTH)
    await env.finish(lbas=[16])


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def tag_reuse_lba_range(dut):
    env = await formatted(dut)
    await reuse_while_held(env, OP_READ, GEOMETRY.lbas - 1, 2, STATUS_LBA_RANGE)
    await reuse_after_completion(env, OP_READ, GEOMETRY.lbas - 1, 2, STATUS_LBA_RANGE)
    await env.finish(lbas=[16])


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def tag_reuse_not_ready(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    host = env.host

    # unmounted, so the reuse is refused as not ready ahead of the duplicate check
    host.completion_probability = 0.0
    rejected = host.submit(OP_READ, 0, 1, tag=TAG)
    unmounted = host.submit(OP_READ, 16, 1, tag=TAG)
    await accepted(env, unmounted)

    # still held across format, so once mounted the reuse is a duplicate
    await env.format()
    mounted = host.submit(OP_READ, 16, 1, tag=TAG)
    await accepted(env, mounted)
    assert rejected.completed is None, "a completion transferred while i_cpl_ready was low"

    host.completion_probability = 1.0
    await completed(env, [rejected, unmounted, mounted])
    assert rejected.status == STATUS_NOT_READY
    assert unmounted.status == STATUS_NOT_READY
    assert mounted.status == STATUS_DUPLICATE_TAG, f"tag reused after mount completed with {mounted.status}"
    await env.finish(lbas=[16])


async def send_surplus(env, tag, count):
    """Handles on a tag that names no write expecting one, each sent once the last has transferred.

    The buffer port stays held while the block takes them. A block that takes no surplus handle while
    it cannot release one gets the port opened until that handle has gone, since the tag may not be
    reused before every handle sent on it has transferred."""
    host = env.host
    handles = []
    for _ in range(count):
        host.send_stray_handle(tag)
        handles.append(host.stray_handle[1])
        waited = 0
        while host.stray_handle is not None and waited < SURPLUS_HELD:
            await env.cycles(1)
            waited += 1
        if host.stray_handle is not None:
            held = host.buffer_probability
            host.buffer_probability = 1.0
            await env.wait_until(lambda: host.stray_handle is None, SURPLUS_WAIT, "surplus handle transfer")
            host.buffer_probability = held
    return handles


def released(env, handles):
    return [handle for handle in handles if handle not in env.buffers.live]


async def rejected_write_with_surplus(env, tag, lba=GEOMETRY.lbas - 1, nlb=SURPLUS):
    """A write past the last LBA, whose handles the host sends all the same, with the buffer port held."""
    host = env.host
    host.buffer_probability = 0.0
    host.completion_probability = 0.0
    rejected = host.submit(OP_WRITE, lba, nlb, tag=tag)
    await accepted(env, rejected)
    surplus = await send_surplus(env, tag, nlb)
    host.completion_probability = 1.0
    await completed(env, [rejected])
    assert rejected.status == STATUS_LBA_RANGE
    return surplus


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def surplus_handles_then_reuse(dut):
    env = await formatted(dut)
    host = env.host
    tag = 129

    surplus = await rejected_write_with_surplus(env, tag)
    await env.cycles(7)

    # the reuse's own handles are held back until the surplus ones are gone
    host.handle_probability = 0.0
    reuse = host.submit(OP_WRITE, 0x300, 2, tag=tag)
    await accepted(env, reuse)
    await env.cycles(20)
    host.buffer_probability = 1.0
    await env.wait_until(lambda: len(released(env, surplus)) == SURPLUS, COMPLETION_WAIT, "release of the surplus handles")
    assert reuse.completed is None, f"{reuse.describe()} completed before any of its handles was sent"

    host.handle_probability = 1.0
    await completed(env, [reuse])
    assert reuse.status == STATUS_OK
    await env.finish(lbas=[0x300, 0x301, GEOMETRY.lbas - 1])


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def surplus_handles_then_waiting_reuse(dut):
    env = await formatted(dut)
    host = env.host
    tag = 126

    # an older write whose handles come after the surplus ones
    host.handle_probability = 0.0
    older = host.submit(OP_WRITE, 0x400, 1)
    await accepted(env, older)

    surplus = await rejected_write_with_surplus(env, tag)
    await env.cycles(6)

    # the reuse waits on the older write, so a surplus handle still queued must not wait with it
    reuse = host.submit(OP_WRITE, 0x400, 1, tag=tag)
    await accepted(env, reuse)
    assert reuse.waited
    host.handle_probability = 1.0
    await env.cycles(20)
    host.buffer_probability = 1.0
    await completed(env, [older, reuse])
    assert older.status == STATUS_OK and reuse.status == STATUS_OK
    assert len(released(env, surplus)) == SURPLUS, f"{len(released(env, surplus))} of {SURPLUS} surplus handles released"
    await env.finish(lbas=[0x400, GEOMETRY.lbas - 1])


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def range_errors_then_writes(dut):
    env = await formatted(dut)
    host = env.host

    # lba + nlb overflows 32 bits and names LBAs 0 to 65,520 if wrapped
    wrapped = host.submit(OP_WRITE, 0xFFFF_FFFD, 65_524)
    await completed(env, [wrapped])
    assert wrapped.status == STATUS_LBA_RANGE
    low = host.submit(OP_WRITE, 0, 8)
    await completed(env, [low])

    # a write past the last LBA accepted while a write of its first LBA is in flight
    host.handle_probability = 0.0
    first = host.submit(OP_WRITE, 0x100, 1)
    await accepted(env, first)
    past = host.submit(OP_WRITE, 0x100, GEOMETRY.lbas)
    await completed(env, [past])
    assert past.status == STATUS_LBA_RANGE
    host.handle_probability = 1.0
    await completed(env, [first])
    again = host.submit(OP_WRITE, 0x100, 4)
    await completed(env, [again])
    assert [command.status for command in (low, first, again)] == [STATUS_OK] * 3
    await env.finish(lbas=[*range(8), *range(0x100, 0x104)])


@cocotb.test(timeout_time=2_000, timeout_unit="us")
async def duplicate_in_completion_cycle(dut):
    env = await formatted(dut)
    host = env.host
    tag = 77

    # the read's completion waits at the port, then transfers in the cycle the second command does
    host.completion_probability = 0.0
    read = host.submit(OP_READ, 0x200, 1, tag=tag)
    await env.wait_until(lambda: env.value("o_cpl_valid") and read.results, COMPLETION_WAIT, "completion of the read")
    duplicate = host.submit(OP_READ, 0x200, 1, tag=tag)
    host.completion_probability = 1.0
    await completed(env, [read, duplicate])
    assert duplicate.accepted == read.completed, (
        f"second command accepted at cycle {duplicate.accepted}, the completion transferred at {read.completed}"
    )
    assert duplicate.status == STATUS_DUPLICATE_TAG

    write = host.submit(OP_WRITE, 0x200, 2, tag=tag)
    await completed(env, [write])
    assert write.status == STATUS_OK
    await env.finish(lbas=[0x200, 0x201])


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_tag_reuse(case):
    run_top("test_top_tag_reuse", "tag_reuse", GEOMETRY, testcase=case)
