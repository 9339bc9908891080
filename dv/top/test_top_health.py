import pytest
import cocotb

from tb.env import Environment
from tb.formats import (
    CONTROL_RECORD,
    DIE_ERASE_FAIL,
    DIE_PROGRAM,
    DIE_READ,
    DIE_UNCORRECTABLE,
    OP_READ,
    OP_WRITE,
    SOURCE_HANDLE,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    UNIT_FRONTEND,
    UNIT_GC,
    Ppa,
)
from tb.model import Geometry, slot_entries
from tb.regs import int_bit, status_bit
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)

CONTROL_KIND_RETIRE = 2
SB_FIELD = 0x3FF

# more LBAs than one superblock holds at this geometry, so the first host superblock closes
FILL_LBAS = 640


async def formatted(dut, thresholds=None, before=None):
    env = Environment(dut)
    await env.start()
    await env.reset()
    if before is not None:
        before(env)
    await env.format(thresholds)
    return env


async def complete(env, command, timeout=200_000):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command.status


async def write_range(env, first, count, cold=False, chunk=8):
    for lba in range(first, first + count, chunk):
        while len(env.host.in_flight) + len(env.host.queue) >= 32:
            await env.cycles(8)
        env.host.submit(OP_WRITE, lba, min(chunk, first + count - lba), cold=cold)
    await env.drain()


async def read_one(env, lba):
    command = env.host.submit(OP_READ, lba, 1)
    await complete(env, command)
    return command.results[0][0]


async def slot_of(env, lba):
    """Reads a confirmed LBA once and returns the slot that its die read named."""
    env.learned = {}
    try:
        status = await read_one(env, lba)
        learned = env.learned.get(lba)
    finally:
        env.learned = None
    assert status == STATUS_OK, f"LBA {lba:#x} read with status {status} before any injection"
    assert learned is not None and learned[1] is not None, f"LBA {lba:#x} was not read from its die"
    return learned[1]


async def quiet(env, timeout=400_000):
    """Waits until every die is idle and no garbage collection is running."""
    await env.wait_until(env.channels.all_idle, timeout, "every die idle", step=64)
    await env.wait_register("STATUS", lambda value: not value & status_bit("GC_ACTIVE"), timeout, "GC idle")


def bbt_marked(env, die, plane, block):
    index = block * 256 + die * 4 + plane
    byte = env.dram.read(env.layout.BAD_BLOCK_BASE + index // 8, 1)[0]
    return bool(byte >> (index % 8) & 1)


def retire_records(env):
    """(die, plane, block) of every RETIRE record in a summary slot on the media."""
    found = set()
    for page in env.nand.pages.values():
        if page.uncorrectable:
            continue
        for content in page.slots:
            if content is None or content[0] is None or content[0].payload is None:
                continue
            entries = slot_entries(content[0])
            if SUMMARY_HEADER.get(entries[0], "magic") != SUMMARY_MAGIC:
                continue
            for word in entries[1 : 1 + SUMMARY_HEADER.get(entries[0], "records")]:
                record = CONTROL_RECORD.unpack(word)
                if record.control and record.kind == CONTROL_KIND_RETIRE:
                    found.add((record.die, record.plane, record.sb))
    return found


def gc_reads(env, since=0):
    return [
        command
        for command in env.channels.die_commands[since:]
        if command.kind == DIE_READ and command.header["unit"] == UNIT_GC
    ]


def page_walk(commands):
    """GC reads by die, plane, block and page, checking that no page of the victim is read twice."""
    seen = {}
    for command in commands:
        key = (command.die, command.plane, command.header["block"], command.header["page"])
        assert key not in seen, f"GC read die {key[0]} plane {key[1]} block {key[2]} page {key[3]} twice, so the block was walked again"
        seen[key] = command
    return seen


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def uncorrectable_host_read(dut):
    env = await formatted(dut)
    lba = 0x123

    await write_range(env, lba, 1)
    await env.flush()
    ppa = await slot_of(env, lba)
    env.nand.inject_uncorrectable(ppa, sticky=True)

    assert await read_one(env, lba) == STATUS_UNCORRECTABLE
    allowed = env.model.current(lba).read_outcomes()
    assert allowed == {(STATUS_UNCORRECTABLE, None), (STATUS_POISONED, None)}, f"model allows {allowed} after the loss"
    assert await env.regs.read("ERR_MEDIA_PPA") == ppa.pack()
    info = await env.regs.read("ERR_MEDIA_INFO")
    assert (info >> 4 & 0x7, info & 0x7) == (UNIT_FRONTEND, DIE_UNCORRECTABLE), f"ERR_MEDIA_INFO {info:#x}"

    # a read that looks up the entry before the poison commits still goes to the die
    statuses = []
    for _ in range(16):
        await env.cycles(2_000)
        statuses.append(await read_one(env, lba))
        if statuses[-1] == STATUS_POISONED:
            break
    assert statuses[-1] == STATUS_POISONED, f"LBA {lba:#x} read {statuses} after the loss, never poisoned"

    # the poisoned entry is answered without a die read
    reads_before = len(env.channels.page_reads)
    assert await read_one(env, lba) == STATUS_POISONED
    assert len(env.channels.page_reads) == reads_before, "a poisoned LBA was read from the die"
    await env.finish()


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def erase_failure_at_open(dut):
    die, plane = 1, 0
    # the first erases of die 1 are those of the streams' first superblocks
    env = await formatted(dut, before=lambda env: env.nand.fail_erase(die, 1 << plane, count=3))
    hot = await env.wait_register("STREAM_HOT", lambda value: value >> 31, 200_000, "host hot stream open")
    hot_sb = hot & SB_FIELD
    await env.wait_until(
        lambda: any(entry[1] == die and entry[3] == hot_sb for entry in env.channels.erases),
        200_000,
        f"erase of die {die} in superblock {hot_sb}",
        step=64,
    )

    await write_range(env, 0, 256)
    await env.flush()
    await quiet(env)

    failed = {
        (erase_die, erase_block): erase_failed
        for _, erase_die, _, erase_block, _, erase_failed in env.channels.erases
        if erase_failed
    }
    assert (die, hot_sb) in failed, f"the erase of die {die} in host superblock {hot_sb} did not fail, failures {failed}"
    for (failed_die, block), planes in failed.items():
        assert planes == 1 << plane
        assert bbt_marked(env, failed_die, plane, block), f"bad-block table misses die {failed_die} plane {plane} block {block}"

    # no program reaches a retired block
    programs = [command for command in env.channels.die_commands if command.kind == DIE_PROGRAM]
    used = [command for command in programs if command.die == die and command.header["block"] == hot_sb]
    assert used, f"no program went to die {die} of superblock {hot_sb}"
    for command in programs:
        planes = failed.get((command.die, command.header["block"]), 0)
        assert not command.header["planes"] & planes, (
            f"program to die {command.die} block {command.header['block']} planes {command.header['planes']:#x} "
            "includes a block whose erase failed"
        )

    info = await env.regs.read("ERR_MEDIA_INFO")
    assert info & 0x7 == DIE_ERASE_FAIL, f"ERR_MEDIA_INFO {info:#x}"
    last = Ppa.unpack(await env.regs.read("ERR_MEDIA_PPA"))
    assert (last.die, last.plane, last.page, last.slot) == (die, plane, 0, 0) and (die, last.block) in failed, str(last)

    await env.finish()
    retired = retire_records(env)
    assert (die, plane, hot_sb) in retired, f"no RETIRE record of die {die} plane {plane} block {hot_sb} on the media"


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def program_failure_on_word_line(dut):
    env = await formatted(dut)
    host = env.host
    plane = 1

    first = host.submit(OP_WRITE, 0x40, 8)
    await complete(env, first)
    handle = first.handles[0]

    def program_of_handle():
        return next(
            (
                command
                for command in env.channels.die_commands
                if command.kind == DIE_PROGRAM
                and any(beat["source"] == SOURCE_HANDLE and beat["handle"] == handle for beat in command.beats)
            ),
            None,
        )

    host.submit(OP_WRITE, 0x80, 64)
    await env.wait_until(program_of_handle, 200_000, "program of the first write", step=4)
    program = program_of_handle()
    header = program.header
    assert header["planes"] >> plane & 1, f"program planes {header['planes']:#x} miss plane {plane}"
    env.nand.fail_program(program.die, 1 << plane, block=header["block"], wl=header["page"] // 3)
    await env.wait_until(
        lambda: bbt_marked(env, program.die, plane, header["block"]), 200_000, "bad-block table update", step=64
    )
    await env.drain()
    await env.flush()

    later = [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM
        and command.die == program.die
        and command.header["block"] == header["block"]
        and command.arrival > program.arrival
    ]
    assert all(not command.header["planes"] >> plane & 1 for command in later), "the stream programmed the retired block"
    await env.finish()
    assert (program.die, plane, header["block"]) in retire_records(env), "no RETIRE record of the failed block"


async def fill_and_close(env):
    """Writes past one superblock and returns the slot of LBA 0, whose superblock has closed."""
    await write_range(env, 0, FILL_LBAS)
    await env.flush()
    await quiet(env)
    ppa = await slot_of(env, 0)
    open_sbs = {await env.regs.read(name) & SB_FIELD for name in ("STREAM_HOT", "STREAM_COLD", "STREAM_GC")}
    assert ppa.block not in open_sbs, f"superblock {ppa.block} of LBA 0 is still open after {FILL_LBAS} writes"
    return ppa


async def end_without_refresh(env):
    """The end check reads every mapped LBA again, which would take blocks past a low READ_DISTURB and move
    data under the check, so read counts stop queueing refreshes first (READ_DISTURB 0)."""
    await env.regs.write("READ_DISTURB", 0)
    await env.finish()


async def read_many(env, lbas, outstanding=32):
    for lba in lbas:
        while len(env.host.in_flight) + len(env.host.queue) >= outstanding:
            await env.cycles(4)
        env.host.submit(OP_READ, lba, 1)
    await env.drain()


async def heat_and_walk(env, threshold):
    """Reads LBA 0 past the read-disturb threshold and returns the GC reads of the walk that follows."""
    start = len(env.channels.die_commands)
    await read_many(env, [0] * (threshold + 8))
    await env.wait_until(lambda: gc_reads(env, start), 300_000, "GC reads of the hot superblock", step=64)
    await quiet(env)
    await env.cycles(20_000)
    await quiet(env)
    return gc_reads(env, start)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def read_disturb_hot_block(dut):
    threshold = 64
    env = await formatted(dut, thresholds={"READ_DISTURB": threshold})
    ppa = await fill_and_close(env)

    # LBA 0 alone takes its block past the threshold, the slot_of read included
    walk = await heat_and_walk(env, threshold)
    others = {command.header["block"] for command in walk} - {ppa.block}
    assert not others, f"GC read superblocks {sorted(others)} beside the hot superblock {ppa.block}"
    page_walk(walk)
    assert any(
        command.die == ppa.die and command.header["page"] == ppa.page and command.header["planes"] >> ppa.plane & 1
        for command in walk
    ), f"the walk never read the hot slot {ppa}"
    await end_without_refresh(env)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def read_disturb_uniform(dut):
    threshold = 100
    env = await formatted(dut, thresholds={"READ_DISTURB": threshold})
    ppa = await fill_and_close(env)
    start = len(env.channels.die_commands)

    # one pass reads every slot of the closed superblock once: each block stays well below the
    # threshold, while the superblock as a whole takes several times it
    await read_many(env, range(FILL_LBAS))
    reads = [
        command
        for command in env.channels.die_commands[start:]
        if command.kind == DIE_READ and command.header["unit"] == UNIT_FRONTEND
    ]
    per_block = {}
    for command in reads:
        key = (command.die, command.plane, command.header["block"])
        per_block[key] = per_block.get(key, 0) + 1
    in_sb = sum(count for (_, _, block), count in per_block.items() if block == ppa.block)
    assert max(per_block.values()) + 1 < threshold, f"a block took {max(per_block.values())} reads"
    assert in_sb >= threshold, f"superblock {ppa.block} took only {in_sb} reads"

    await env.cycles(20_000)
    await quiet(env)
    walk = gc_reads(env, start)
    assert not walk, f"{len(walk)} GC reads, of superblocks {sorted({c.header['block'] for c in walk})}, after reads below the threshold"
    await end_without_refresh(env)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def refresh_idle_open(dut):
    limit = 40
    env = await formatted(dut, thresholds={"CORRECTED_LIMIT": limit})
    await write_range(env, 0x200, 16, cold=True)
    await env.flush()
    await quiet(env)
    cold_sb = await env.regs.read("STREAM_COLD") & SB_FIELD
    ppa = await slot_of(env, 0x200)
    assert ppa.block == cold_sb, f"cold LBA in superblock {ppa.block}, cold stream open in {cold_sb}"
    start = len(env.channels.die_commands)

    # the cold stream takes no more writes, so only an early close lets the refresh start
    env.nand.inject_corrected(ppa, limit + 1)
    assert await read_one(env, 0x200) == STATUS_OK
    await env.wait_until(lambda: gc_reads(env, start), 400_000, "GC reads of the idle open superblock", step=64)
    await quiet(env)
    walk = gc_reads(env, start)
    assert {command.header["block"] for command in walk} == {cold_sb}, "GC walked another superblock"
    page_walk(walk)
    assert await env.regs.read("STREAM_COLD") & SB_FIELD != cold_sb, "the cold stream still writes the refreshed superblock"
    await env.finish()


def summary_slots(env, die, block, wl):
    """PPAs of the summary slots that the media holds for one die word line."""
    found = []
    for (page_die, plane, page_block, page), content in env.nand.pages.items():
        if (page_die, page_block, page // 3) != (die, block, wl):
            continue
        for slot, stored in enumerate(content.slots):
            if stored is None or stored[0] is None or stored[0].payload is None:
                continue
            if SUMMARY_HEADER.get(slot_entries(stored[0])[0], "magic") == SUMMARY_MAGIC:
                found.append(Ppa(die, plane, block, page, slot))
    return found


def uncorrectable_statuses(env):
    return sum(1 for _, status in env.status_cycles if status.fields["result"] == DIE_UNCORRECTABLE)


async def clear_interrupt(env, name):
    bit = int_bit(name)
    assert await env.regs.read("INT_STATUS") & bit, f"INT_STATUS lacks {name}"
    await env.regs.write("INT_STATUS", bit)
    assert not await env.regs.read("INT_STATUS") & bit, f"W1C left {name} set"


async def refresh_with_lost_slot(dut, summaries_lost):
    """Closes a superblock, makes the slot of LBA 1 unreadable, and reads LBA 0 until the superblock
    is refreshed. Returns the environment, the lost slot and the GC reads of the walk."""
    threshold = 64
    env = await formatted(dut, thresholds={"READ_DISTURB": threshold})
    hot = await fill_and_close(env)
    lba = 1
    lost = await slot_of(env, lba)
    assert lost.block == hot.block, f"LBA {lba:#x} is in superblock {lost.block}, LBA 0 in {hot.block}"

    # unreadable slot and, if asked, every summary of its die word line
    env.nand.inject_uncorrectable(lost, sticky=True)
    if summaries_lost:
        summaries = summary_slots(env, lost.die, lost.block, lost.page // 3)
        assert summaries, f"no summary slot on the media for die {lost.die} word line {lost.page // 3} of superblock {lost.block}"
        for summary in summaries:
            env.nand.inject_uncorrectable(summary, sticky=True)
    env.quarantine_allowed.add(lost.block)
    await env.regs.write("INT_STATUS", 0xFFFF)

    walk = page_walk(await heat_and_walk(env, threshold))
    key = (lost.die, lost.plane, lost.block, lost.page)
    assert key in walk and walk[key].header["slots"] >> lost.slot & 1, f"the walk never read the lost slot {lost}"

    # counted and raised for every uncorrectable status, GC and summary reads included
    assert await env.regs.read("ERR_UNCORRECTABLE") == uncorrectable_statuses(env)
    await clear_interrupt(env, "UNCORRECTABLE")
    return env, lost


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def gc_uncorrectable_slot(dut):
    env, lost = await refresh_with_lost_slot(dut, summaries_lost=False)
    assert uncorrectable_statuses(env) == 1, "only the lost slot reads uncorrectable"
    assert await env.regs.read("ERR_MEDIA_PPA") == lost.pack()
    assert await env.regs.read("ERR_MEDIA_INFO") & 0x7 == DIE_UNCORRECTABLE

    # poisoned from the summary record, so the read needs no die
    reads_before = len(env.channels.page_reads)
    assert await read_one(env, 1) == STATUS_POISONED, "LBA 0x1 was not poisoned after its slot was lost in GC"
    assert len(env.channels.page_reads) == reads_before, "a poisoned LBA was read from the die"
    await end_without_refresh(env)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def gc_uncorrectable_summary(dut):
    env, lost = await refresh_with_lost_slot(dut, summaries_lost=True)
    assert await env.regs.read("QUARANTINED") == 1, "the victim with an unresolved lost slot was not quarantined"
    await clear_interrupt(env, "QUARANTINE")
    info = await env.read_sb_info()
    assert info[lost.block]["state"] == "QUARANTINE", f"superblock {lost.block} is {info[lost.block]['state']}"
    await end_without_refresh(env)


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_health(case):
    run_top("test_top_health", "health", GEOMETRY, testcase=case)

