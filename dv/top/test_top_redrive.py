import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, DIE_READ, OP_FLUSH, OP_READ, OP_WRITE, SOURCE_HANDLE, STATUS_OK, UNIT_FRONTEND, UNIT_GC
from tb.model import Geometry
from tb.regs import status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
SB_FIELD = 0x3FF

# more LBAs than one superblock holds at this geometry, so the first host superblock closes
FILL_LBAS = 640


async def formatted(dut, thresholds=None):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format(thresholds)
    return env


async def complete(env, command, timeout=200_000):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command.status


def programs_holding(env, handle):
    return [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM and any(beat["source"] == SOURCE_HANDLE and beat["handle"] == handle for beat in command.beats)
    ]


def lowest_plane(planes):
    return (planes & -planes).bit_length() - 1


def bbt_marked(env, die, plane, block):
    index = block * 256 + die * 4 + plane
    byte = env.dram.read(env.layout.BAD_BLOCK_BASE + index // 8, 1)[0]
    return bool(byte >> (index % 8) & 1)


def watch_statuses(env):
    """Ids of the die commands whose status has transferred, filled in as statuses transfer."""
    seen = set()
    env.channels.listeners["status"].append(lambda status, cycle: seen.add(id(status.command)))
    return seen


async def write_range(env, first, count, chunk=8):
    for lba in range(first, first + count, chunk):
        while len(env.host.in_flight) + len(env.host.queue) >= 32:
            await env.cycles(8)
        env.host.submit(OP_WRITE, lba, min(chunk, first + count - lba))
    await env.drain()


async def quiet(env, timeout=400_000):
    await env.wait_until(env.channels.all_idle, timeout, "every die idle", step=64)
    await env.wait_register("STATUS", lambda value: not value & status_bit("GC_ACTIVE"), timeout, "GC idle")


async def fail_program_of(env, handle):
    """Waits for the program that carries the handle and makes its lowest plane fail."""
    await env.wait_until(lambda: programs_holding(env, handle), 200_000, "program of the written block", step=4)
    (program,) = programs_holding(env, handle)
    header = program.header
    plane = lowest_plane(header["planes"])
    env.nand.fail_program(program.die, 1 << plane, block=header["block"], wl=header["page"] // 3)
    return program, plane


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def flush_waits_for_redrive(dut):
    env = await formatted(dut)
    host = env.host
    seen = watch_statuses(env)

    write = host.submit(OP_WRITE, 0x300, 8)
    assert await complete(env, write) == STATUS_OK
    handle = write.handles[0]
    flush = host.submit(OP_FLUSH, 0, 1)
    program, plane = await fail_program_of(env, handle)

    assert await complete(env, flush) == STATUS_OK
    confirmed = set(seen)
    copies = [command for command in programs_holding(env, handle) if command is not program]
    assert len(copies) == 1, f"the failed slot was programmed again {len(copies)} times"
    (copy,) = copies
    assert id(copy) in confirmed, "the flush completed before the re-driven copy had programmed"
    assert (copy.die, copy.header["block"]) != (program.die, program.header["block"]), "the copy went to the failed block"
    beat = next(beat for beat in copy.beats if beat["source"] == SOURCE_HANDLE and beat["handle"] == handle)
    assert beat["oob_lba"] == 0x300, f"the copy carries LBA {beat['oob_lba']:#x}"
    assert bbt_marked(env, program.die, plane, program.header["block"])

    for offset in range(8):
        read = host.submit(OP_READ, 0x300 + offset, 1)
        await complete(env, read)
        assert read.results[0] == (STATUS_OK, env.model.current(0x300 + offset).tag), f"LBA {0x300 + offset:#x}"
    await env.finish()


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def read_of_failed_slot_during_redrive(dut):
    env = await formatted(dut)
    host = env.host
    seen = watch_statuses(env)
    lba = 0x380

    write = host.submit(OP_WRITE, lba, 8)
    assert await complete(env, write) == STATUS_OK
    handle = write.handles[0]
    flush = host.submit(OP_FLUSH, 0, 1)
    program, _ = await fail_program_of(env, handle)

    # no status transfers after the failure's, so no re-driven copy can be confirmed
    failed = []

    def stop_after_failure(status, cycle):
        if status.command is program:
            failed.append(cycle)
            env.channels.status_probability = 0.0

    env.channels.listeners["status"].append(stop_after_failure)
    await env.wait_until(lambda: failed, 200_000, "status of the failing program", step=4)
    await env.cycles(2_000)

    start = len(env.channels.die_commands)
    read = host.submit(OP_READ, lba, 1)
    await complete(env, read)
    assert read.results[0] == (STATUS_OK, env.model.current(lba).tag)
    die_reads = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_READ and command.header["unit"] == UNIT_FRONTEND
    ]
    assert not die_reads, "the read of a slot under re-drive went to the die"
    copies = [command for command in programs_holding(env, handle) if command is not program]
    assert not any(id(command) in seen for command in copies), "a copy of the failed slot was confirmed while statuses were stopped"
    assert flush.completed is None, "the flush completed while the failed slot was unconfirmed"

    env.channels.status_probability = 1.0
    assert await complete(env, flush) == STATUS_OK
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def gc_destination_last_word_line_fails(dut):
    limit = 40
    env = await formatted(dut, thresholds={"CORRECTED_LIMIT": limit})
    await write_range(env, 0, FILL_LBAS)
    await env.flush()
    await quiet(env)
    gc_sb = await env.regs.read("STREAM_GC") & SB_FIELD
    last_wl = GEOMETRY.wls - 1
    for die in range(GEOMETRY.dies):
        env.nand.fail_program(die, 1, block=gc_sb, wl=last_wl)

    # a corrected-bit refresh of the first host superblock fills the GC destination
    env.learned = {}
    read = env.host.submit(OP_READ, 0, 1)
    await complete(env, read)
    learned, env.learned = env.learned, None
    ppa = learned[0][1]
    assert ppa is not None, "LBA 0 was not read from its die"
    start = len(env.channels.die_commands)
    env.nand.inject_corrected(ppa, limit + 1)
    read = env.host.submit(OP_READ, 0, 1)
    await complete(env, read)
    await env.wait_until(
        lambda: any(command.kind == DIE_READ and command.header["unit"] == UNIT_GC for command in env.channels.die_commands[start:]),
        400_000,
        "GC reads of the refreshed superblock",
        step=64,
    )
    await quiet(env)
    await env.flush()

    failed = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_PROGRAM and command.header["block"] == gc_sb and command.header["page"] // 3 == last_wl
    ]
    assert failed, "the GC destination never programmed its last word line"
    failed_dies = {command.die for command in failed if bbt_marked(env, command.die, 0, gc_sb)}
    assert failed_dies, "no block of the GC destination's last word line was retired"
    later = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_PROGRAM and command.header["block"] != gc_sb and command.arrival > failed[0].arrival
    ]
    assert later, "no program after the failure, so nothing was re-driven"
    await env.finish()


async def refresh_first_superblock(env, limit):
    """Raises the corrected-bit count of LBA 0's slot above the limit and reads it, so the
    superblock holding it is refreshed into the GC stream; returns the die command count before."""
    env.learned = {}
    read = env.host.submit(OP_READ, 0, 1)
    await complete(env, read)
    learned, env.learned = env.learned, None
    ppa = learned[0][1]
    assert ppa is not None, "LBA 0 was not read from its die"
    start = len(env.channels.die_commands)
    env.nand.inject_corrected(ppa, limit + 1)
    read = env.host.submit(OP_READ, 0, 1)
    await complete(env, read)
    return start


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def gc_destination_fails_at_reserve(dut):
    # The pool is held at the reserve while a refresh fills the GC destination, so the GC stream
    # cannot take its successor for relocations. Word line W-3 is the last one it can write then,
    # and a failure there leaves re-drives that only a superblock from the reserve can place.
    limit = 40
    env = await formatted(dut, thresholds={"CORRECTED_LIMIT": limit})
    await write_range(env, 0, FILL_LBAS)
    await env.flush()
    await quiet(env)
    gc_sb = await env.regs.read("STREAM_GC") & SB_FIELD
    wl = GEOMETRY.wls - 3
    failing_dies = (0, 1)
    for die in failing_dies:
        env.nand.fail_program(die, 1, block=gc_sb, wl=wl)
    reserve = await env.regs.read("FREE_POOL")
    await env.regs.write("RESERVE", reserve)
    env.drive("i_pool_reserve", reserve - 1)
    env.drive("i_pool_watch", 1)

    start = await refresh_first_superblock(env, limit)
    await env.wait_until(lambda: env.value("o_pool_min") < reserve, 400_000, "a superblock taken from the reserve", step=64)
    await quiet(env)
    lowest = env.value("o_pool_min")
    env.log.info(f"reserve {reserve}, lowest free pool {lowest}, GC destination {gc_sb}")
    assert lowest == reserve - 1, f"the pool fell to {lowest} with the reserve at {reserve}"
    assert not env.value("o_pool_below"), "the pool went below the reserve by more than the re-drive's superblock"

    failed = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_PROGRAM and command.header["block"] == gc_sb and command.header["page"] // 3 == wl
        and command.die in failing_dies
    ]
    assert {command.die for command in failed} == set(failing_dies), "the GC destination's failing word line was not programmed"
    for die in failing_dies:
        assert bbt_marked(env, die, 0, gc_sb), f"block {gc_sb} of die {die} was not retired"
    # the copies go to the GC stream's filling die word lines, never to a retired block
    retired = {(die, gc_sb) for die in failing_dies}
    handles = {beat["handle"] for command in failed for beat in command.beats if beat["source"] == SOURCE_HANDLE}
    copies = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_PROGRAM and command.arrival > failed[0].arrival and command not in failed
        and any(beat["source"] == SOURCE_HANDLE and beat["handle"] in handles for beat in command.beats)
    ]
    assert copies, "no failed slot was re-driven"
    assert not any((command.die, command.header["block"]) in retired for command in copies), "a copy went to a retired block"

    await env.regs.write("RESERVE", 2)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_redrive(case):
    run_top("test_top_redrive", "redrive", GEOMETRY, testcase=case)
