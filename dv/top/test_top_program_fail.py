import pytest
import cocotb

from tb.env import Environment, plan_layout
from tb.formats import (
    CONTROL_RECORD,
    DIE_PROGRAM,
    MAP_RECORD,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    SOURCE_HANDLE,
    STATUS_OK,
    STATUS_UNWRITTEN,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    UNIT_ALLOC,
)
from tb.model import CONTROL_OPEN, Geometry, seq_newer, slot_entries
from tb.regs import int_bit, status_bit, stream_fields
from tb.roots import good_members, newest_root, read_roots
from tb.runner import cocotb_cases, run_top
from test_top_cut import (
    FATAL_NO_OPEN_PLACE,
    MOUNT_CYCLES,
    arrivals,
    failed_status,
    formatted,
    may_read_unwritten,
    mount_and_check,
    open_record_copies,
    report,
    submit,
)
from test_top_health import bbt_marked, read_one, retire_records, slot_of


GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
HOT = 0

# more LBAs than the hot stream's first superblock holds, so the stream moves to its successor
FILL_LBAS = 768
# a write that waits this long after the one before it completed is taken as stopped
STALL_CYCLES = 40_000
# writes that land in the hot stream's successor
SUCCESSOR_LBA = 6000
SUCCESSOR_LBAS = 32
# writes before an early close, a few die word lines of the hot superblock
EARLY_LBAS = 64
CORRECTED_LIMIT = 40
# more LBAs than a superblock with one member die holds before word line W-1
ONE_DIE_LBAS = 160
# cycles after the stop in which no hot write may complete, below the progress watchdog's limit
STOP_WINDOW = 8_000
# hot programs whose statuses are held, one on every die but the one whose program fails first
HELD_PROGRAMS = 3
HELD_LBA = 256
# a die word line of two planes holds 23 data slots beside its summary slot
DWL_DATA_SLOTS = GEOMETRY.planes * 3 * 4 - 1
HELD_LBAS = HELD_PROGRAMS * DWL_DATA_SLOTS + 4
# more trim records than the queue of records kept for journaling again holds
KEPT_QUEUE = 16
TRIM_LBAS = 40
COLD_LBA = 4096
COLD_LBAS = 96
# time for the read-back of the first failed die word line to fill its queue of kept records
READ_BACK_CYCLES = 2_000
RELEASE_CYCLES = 200
# hot writes before each cut, two word lines of data slots over every die, from two separate ranges
RESUME_LBAS = 2 * GEOMETRY.dies * (12 * GEOMETRY.planes - 1)
RESUME_FIRST_LBA = 0x100
RESUME_SECOND_LBA = 0x400
RESUME_CHUNK = 4
RESUME_FAILED_PLANE = 1


def programs_holding(env, handle):
    return [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM and any(beat["source"] == SOURCE_HANDLE and beat["handle"] == handle for beat in command.beats)
    ]


async def complete(env, command, timeout=200_000):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command.status


def open_successors(contents, stream):
    """Superblocks named by a stream's OPEN records in the summary slots of one program."""
    named = set()
    for data, _, _ in contents or []:
        if data is None or data.tag is not None:
            continue
        entries = slot_entries(data)
        if SUMMARY_HEADER.get(entries[0], "magic") != SUMMARY_MAGIC:
            continue
        for word in entries[1 : 1 + SUMMARY_HEADER.get(entries[0], "records")]:
            record = CONTROL_RECORD.unpack(word)
            if record.control and record.kind == CONTROL_OPEN and record.stream == stream:
                named.add(record.sb)
    return named


def fail_open_programs(env, die, wl, failures):
    """Fails plane 0 of the program of die word line (wl, die) if it carries hot OPEN records, and then of
    each later program of that superblock that carries them, up to failures in all. With wl None the
    first program that carries them fails.

    The NAND model's program is wrapped because the summary contents are fetched only after the die
    command has arrived, too late for a command listener to see them.
    """
    failed = []
    program = env.nand.program

    def failing(program_die, planes, block, program_wl, contents):
        if failed:
            chosen = block == failed[0]["block"] and (program_wl, program_die) > (failed[0]["wl"], failed[0]["die"])
        else:
            chosen = wl is None or (program_wl, program_die) == (wl, die)
        if chosen and len(failed) < failures and planes & 1 and open_successors(contents, HOT):
            env.nand.fail_program(program_die, 1, block=block, wl=program_wl)
            failed.append({"die": program_die, "wl": program_wl, "block": block, "cycle": env.channels.cycle})
            env.log.info(f"program of OPEN records fails on plane 0: {failed[-1]}")
        return program(program_die, planes, block, program_wl, contents)

    env.nand.program = failing
    return failed


def summary_trims(slots):
    """(seq, lba) of the trim records in the summary slots among (data, oob_lba, oob_seq) contents."""
    trims = set()
    for content in slots or []:
        if content is None or content[0] is None or content[0].tag is not None or content[0].payload is None:
            continue
        entries = slot_entries(content[0])
        if SUMMARY_HEADER.get(entries[0], "magic") != SUMMARY_MAGIC:
            continue
        for word in entries[1 : 1 + SUMMARY_HEADER.get(entries[0], "records")]:
            record = MAP_RECORD.unpack(word)
            if not record.control and record.desired == 0:
                trims.add((record.seq, record.lba))
    return trims


def trims_on_media(env, skipped):
    """Trim records in readable summary slots, leaving out the die word lines (die, block, wl) in skipped."""
    trims = set()
    for (die, _, block, page), content in env.nand.pages.items():
        if content.uncorrectable or (die, block, page // 3) in skipped:
            continue
        trims |= summary_trims(content.slots)
    return trims


async def stopped_report(env):
    status = await env.regs.read("STATUS")
    cause = await env.regs.read("FATAL_CAUSE")
    interrupts = await env.regs.read("INT_STATUS")
    return f"STATUS {status:#x}, FATAL_CAUSE {cause}, INT_STATUS {interrupts:#x}"


async def fill_hot_superblock(env, lbas, chunk=8, limit=32):
    """Writes lbas in order and flushes, failing when no command completes for STALL_CYCLES."""
    host = env.host
    writes = []
    for lba in range(0, lbas, chunk):
        if len(host.in_flight) + len(host.queue) >= limit:
            waited = 0
            while len(host.in_flight) + len(host.queue) >= limit and waited < STALL_CYCLES:
                await env.cycles(16)
                waited += 16
            if waited >= STALL_CYCLES:
                done = sum(write.completed is not None for write in writes)
                raise AssertionError(
                    f"no write completed for {STALL_CYCLES} cycles after {done} of {len(writes)} writes "
                    f"({await stopped_report(env)})"
                )
        writes.append(host.submit(OP_WRITE, lba, min(chunk, lbas - lba)))
    writes.append(host.submit(OP_FLUSH, 0, 1))
    for write in writes:
        try:
            await env.wait_until(lambda: write.completed is not None, STALL_CYCLES, write.describe(), step=16)
        except AssertionError as error:
            done = sum(write.completed is not None for write in writes)
            raise AssertionError(f"{error}, {done} of {len(writes)} commands complete ({await stopped_report(env)})") from None
        assert write.status == STATUS_OK, f"{write.describe()} completed with status {write.status}"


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


async def open_records_failed_twice(dut):
    """Formats, fails the second set of OPEN records and the set journaled again, and fills past them."""
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()

    failed = fail_open_programs(env, die=1, wl=GEOMETRY.wls - 2, failures=2)
    await fill_hot_superblock(env, FILL_LBAS)
    assert len(failed) == 2, f"failed programs {failed}, the case needs two programs of OPEN records to fail"
    env.log.info(f"failed programs: {failed}")
    first = failed[0]["block"]
    successor = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]
    assert successor != first, f"the hot stream is still on superblock {first} after {FILL_LBAS} written LBAs"
    return env, failed, successor


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def open_records_fail_twice(dut):
    env, _, _ = await open_records_failed_twice(dut)
    await env.finish(lbas=range(FILL_LBAS))


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def open_records_fail_on_last_die(dut):
    env = Environment(dut)

    # dies 0 and 1 bad in every stream superblock, so the second set lies on the last member die
    for block in range(2, GEOMETRY.sbs):
        for die in (0, 1):
            for plane in range(GEOMETRY.planes):
                env.nand.add_factory_bad(die, plane, block)
    await env.start()
    await env.reset()
    await env.format()

    failed = fail_open_programs(env, die=GEOMETRY.dies - 1, wl=GEOMETRY.wls - 2, failures=1)
    await fill_hot_superblock(env, FILL_LBAS // 2)
    assert failed, "the program of the last member die of the successor's word line held no OPEN records to fail"
    env.log.info(f"failed programs: {failed}")
    block = failed[0]["block"]

    hot = stream_fields(await env.regs.read("STREAM_HOT"))
    assert hot["sb"] != block, f"the hot stream is still on superblock {block} after {FILL_LBAS // 2} written LBAs"
    await env.finish(lbas=range(FILL_LBAS // 2))


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def open_records_again_then_cut(dut):
    env, failed, successor = await open_records_failed_twice(dut)
    first = failed[0]["block"]

    # flushed writes in the successor
    for lba in range(SUCCESSOR_LBA, SUCCESSOR_LBA + SUCCESSOR_LBAS, 8):
        env.host.submit(OP_WRITE, lba, 8)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    root = newest_root(read_roots(env.nand, env.geometry))
    position = root.streams[HOT]
    assert position is not None and position.sb == first, (
        f"{root.describe()} starts the hot stream at {position}, so mount need not follow the OPEN records of superblock {first}"
    )
    await env.power_cut()

    # every copy of the OPEN records but the set journaled again made unreadable
    mask = good_members(env.nand, env.geometry, first)
    failed_dwls = {(program["wl"], program["die"]) for program in failed}
    copies = open_record_copies(env, first, mask, HOT, successor)
    programmed = [(wl, die) for _, wl, die in copies if (wl, die) not in failed_dwls]
    assert len(programmed) == 2, (
        f"OPEN records for superblock {successor} in programmed die word lines {programmed} of superblock {first}, "
        f"where the case needs the first set and the set journaled again"
    )
    kept = programmed[-1]
    lost = set()
    for ppa, wl, die in copies:
        if (wl, die) == kept:
            continue
        env.nand.inject_uncorrectable(ppa)
        if (wl, die) not in failed_dwls:
            lost |= may_read_unwritten(env, die, first, wl, mask)
    env.log.info(
        f"failed programs {failed}; OPEN records for superblock {successor} in die word lines {[(wl, die) for _, wl, die in copies]}, "
        f"all but word line {kept[0]} die {kept[1]} made unreadable, {len(lost)} LBAs may read unwritten"
    )
    await mount_and_check(env)
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def open_records_fail_early_close(dut):
    thresholds = {"CORRECTED_LIMIT": CORRECTED_LIMIT}
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format(thresholds)

    for lba in range(0, EARLY_LBAS, 8):
        env.host.submit(OP_WRITE, lba, 8)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    first = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]
    ppa = await slot_of(env, 0)
    assert ppa.block == first, f"LBA 0 is in superblock {ppa.block}, the hot stream writes superblock {first}"

    # a corrected-bit refresh closes the hot superblock early, and the first program of a set fails
    failed = fail_open_programs(env, die=None, wl=None, failures=1)
    env.nand.inject_corrected(ppa, CORRECTED_LIMIT + 1)
    assert await read_one(env, 0) == STATUS_OK, "the read of LBA 0 with a high corrected-bit count failed"
    await env.wait_until(lambda: failed, STALL_CYCLES, "a program of OPEN records after the early close", step=16)
    env.log.info(f"superblock {first} closed early, failed program {failed[0]}")

    for lba in range(EARLY_LBAS, 2 * EARLY_LBAS, 8):
        env.host.submit(OP_WRITE, lba, 8)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    successor = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]
    assert successor != first, f"the hot stream still writes superblock {first} after its early close"
    report(env, await env.check_by_reads(range(2 * EARLY_LBAS)), "the early close")

    await env.power_cut()
    await mount_and_check(env, thresholds)
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def open_records_no_place_stops(dut):
    env = Environment(dut)

    # dies 1 to 3 bad in every stream superblock, so each has one member die
    for block in range(2, GEOMETRY.sbs):
        for die in range(1, GEOMETRY.dies):
            for plane in range(GEOMETRY.planes):
                env.nand.add_factory_bad(die, plane, block)
    await env.start()
    await env.reset()
    await env.format()
    await env.regs.write("INT_ENABLE", int_bit("FATAL"))

    failed = fail_open_programs(env, die=0, wl=GEOMETRY.wls - 2, failures=1)
    hot = [env.host.submit(OP_WRITE, lba, 8) for lba in range(0, ONE_DIE_LBAS, 8)]
    try:
        await env.wait_until(lambda: failed, STALL_CYCLES, "the program of the first set of OPEN records", step=16)
        await env.wait_until(lambda: env.value("o_irq"), STALL_CYCLES, "the fatal interrupt")
    except AssertionError as error:
        done = sum(write.completed is not None for write in hot)
        raise AssertionError(f"{error}, failed programs {failed}, {done} of {len(hot)} writes complete ({await stopped_report(env)})") from None
    stopped = env.cycle
    env.log.info(f"failed program {failed[0]}, o_irq high at cycle {stopped} ({await stopped_report(env)})")
    assert await env.regs.read("STATUS") & status_bit("STOPPED"), "STATUS.STOPPED clear after the fatal interrupt"
    assert await env.regs.read("FATAL_CAUSE") == FATAL_NO_OPEN_PLACE, f"FATAL_CAUSE is not {FATAL_NO_OPEN_PLACE}"
    assert await env.regs.read("INT_STATUS") & int_bit("FATAL"), "INT_STATUS.FATAL clear with o_irq high"

    # reads and flushes go on, and no hot write completes
    later = [env.host.submit(OP_WRITE, lba, 8) for lba in range(ONE_DIE_LBAS, ONE_DIE_LBAS + 16, 8)]
    reads = [env.host.submit(OP_READ, write.lba, write.nlb) for write in hot if write.completed is not None]
    await env.wait_until(lambda: all(read.completed is not None for read in reads), STALL_CYCLES, "reads after the stop", step=16)
    flush = env.host.submit(OP_FLUSH, 0, 1)
    await env.wait_until(lambda: flush.completed is not None, STALL_CYCLES, "a flush after the stop", step=16)
    await env.cycles(STOP_WINDOW)
    late = [write.describe() for write in hot + later if write.completed is not None and write.completed > stopped]
    assert not late, f"hot writes completed after the stop at cycle {stopped}: {late}"
    env.log.info(f"{len(reads)} of {len(hot) + len(later)} hot writes completed, all before the stop, read back and flushed")

    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def trim_again_while_status_waits(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format()
    host = env.host
    channels = env.channels

    # mapped LBAs to trim later
    for lba in range(0, TRIM_LBAS, 8):
        host.submit(OP_WRITE, lba, 8)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    await env.wait_until(channels.all_idle, STALL_CYCLES, "every die idle after the first flush", step=16)
    hot_sb = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]

    # statuses of the next hot programs held back
    held = []
    taken = {}

    def hold_hot(command, cycle):
        header = command.header
        if command.kind == DIE_PROGRAM and header["unit"] == UNIT_ALLOC and header["block"] == hot_sb and len(held) < HELD_PROGRAMS:
            channels.held_statuses.add(id(command))
            held.append(command)

    def note_status(status, cycle):
        taken.setdefault(id(status.command), cycle)

    channels.listeners["command"].append(hold_hot)
    channels.listeners["status"].append(note_status)

    # the first hot program with more trims than the kept queue holds fails on plane 0, and so does the
    # second held program, whose status is let go once the first failure is being read back
    failed = {}
    program = env.nand.program

    def failing(die, planes, block, wl, contents):
        if block == hot_sb and planes & 1:
            trims = summary_trims(contents)
            second = len(held) > 1 and (die, block, wl) == (held[1].die, held[1].header["block"], held[1].header["page"] // 3)
            if second or ("first" not in failed and len(trims) > KEPT_QUEUE):
                env.nand.fail_program(die, 1, block=block, wl=wl)
                failed["second" if second else "first"] = {"die": die, "wl": wl, "trims": trims, "cycle": channels.cycle}
        return program(die, planes, block, wl, contents)

    env.nand.program = failing

    # three full hot die word lines, whose statuses are held, and a few writes in the one after
    writes = []
    for lba in range(HELD_LBA, HELD_LBA + HELD_LBAS, 8):
        writes.append(host.submit(OP_WRITE, lba, min(8, HELD_LBA + HELD_LBAS - lba)))
    await env.wait_until(lambda: all(write.completed is not None for write in writes), STALL_CYCLES, "the hot writes", step=16)
    await env.wait_until(lambda: len(held) == HELD_PROGRAMS, STALL_CYCLES, f"{HELD_PROGRAMS} hot programs", step=16)
    env.log.info(f"statuses held for hot programs {[(command.die, command.header['page'] // 3) for command in held]} of superblock {hot_sb}")

    # trims into the same die word line, which a flush pads and programs
    trims = [host.submit(OP_TRIM, lba, 8) for lba in range(0, TRIM_LBAS, 8)]
    await env.wait_until(lambda: all(trim.completed is not None for trim in trims), STALL_CYCLES, "the trims", step=16)
    flush = host.submit(OP_FLUSH, 0, 1)
    await env.wait_until(lambda: "first" in failed, STALL_CYCLES, f"a hot program with more than {KEPT_QUEUE} trim records", step=16)
    first = failed["first"]
    (first_command,) = [
        command
        for command in channels.die_commands
        if command.kind == DIE_PROGRAM and (command.die, command.header["block"], command.header["page"] // 3) == (first["die"], hot_sb, first["wl"])
    ]
    await env.wait_until(lambda: id(first_command) in taken, STALL_CYCLES, "the status of the first failed program", step=16)
    env.log.info(f"program of die {first['die']} word line {first['wl']} with {len(first['trims'])} trims failed, status taken at cycle {taken[id(first_command)]}")
    assert first["die"] not in [command.die for command in held], f"the first failure is on die {first['die']}, whose earlier program is held"

    # the second failure while the hot stream waits for the status of its first held program
    await env.cycles(READ_BACK_CYCLES)
    assert "second" in failed, f"the program of die {held[1].die} did not fail"
    channels.held_statuses.discard(id(held[1]))
    await env.wait_until(lambda: id(held[1]) in taken, STALL_CYCLES, "the status of the second failed program", step=16)
    env.log.info(f"second failure on die {held[1].die} taken at cycle {taken[id(held[1])]}")

    # other allocator statuses, then the held one that the hot stream waits for
    channels.held_statuses.discard(id(held[2]))
    cold = [host.submit(OP_WRITE, lba, 8, cold=True) for lba in range(COLD_LBA, COLD_LBA + COLD_LBAS, 8)]

    def cold_programs():
        return [
            command
            for command in channels.die_commands
            if command.kind == DIE_PROGRAM
            and command.applied
            and any(beat["source"] == SOURCE_HANDLE and COLD_LBA <= beat["oob_lba"] < COLD_LBA + COLD_LBAS for beat in command.beats)
        ]

    await env.wait_until(lambda: len({command.die for command in cold_programs()}) == GEOMETRY.dies, None, "a cold program on every die", step=16)
    await env.cycles(RELEASE_CYCLES)
    released = env.cycle
    channels.held_statuses.discard(id(held[0]))
    await env.wait_until(lambda: id(held[0]) in taken, None, "the status of the first held program", step=16)
    await env.wait_until(lambda: not host.busy(), None, "every host command", step=16)
    env.log.info(f"held status released at cycle {released}, taken at cycle {taken[id(held[0])]}, flush completed at cycle {flush.completed}")
    for command in trims + cold + [flush]:
        assert command.status == STATUS_OK, f"{command.describe()} completed with status {command.status}"

    # both failures handled and no stream stopped
    status = await env.regs.read("STATUS")
    assert not status & status_bit("STOPPED"), f"STATUS {status:#x} shows a stopped stream"
    assert await env.regs.read("FATAL_CAUSE") == 0, "FATAL_CAUSE is not 0"
    await env.drain()
    await env.flush()
    await env.settle()
    for die in (first["die"], held[1].die):
        assert bbt_marked(env, die, 0, hot_sb), f"bad-block table misses die {die} plane 0 block {hot_sb}"

    # the trims journaled again unchanged in a die word line that programmed
    skipped = {(first["die"], hot_sb, first["wl"]), (held[1].die, hot_sb, held[1].header["page"] // 3)}
    missing = first["trims"] - trims_on_media(env, skipped)
    assert not missing, f"{len(missing)} trim records of the failed die word line were not journaled again, e.g. (seq, lba) {min(missing)}"

    await env.finish()
    retired = retire_records(env)
    for die in (first["die"], held[1].die):
        assert (die, 0, hot_sb) in retired, f"no RETIRE record of die {die} plane 0 block {hot_sb} on the media"
def fail_first_word_line(env, die, plane):
    """Fails one plane of the first stream program of word line 0 on a die."""
    failed = []

    def listener(command, cycle):
        header = command.header
        if failed or command.kind != DIE_PROGRAM or header["unit"] != UNIT_ALLOC or command.die != die or header["page"] // 3:
            return
        env.nand.fail_program(die, 1 << plane, block=header["block"], wl=0)
        failed.append(command)

    env.channels.listeners["command"].append(listener)
    return failed, listener


def lbas_mapped_to(env, sb, lbas):
    """LBAs among lbas whose data, as the model expects it after a cut, sits in a superblock.

    A slot of a failed die word line on a plane that programmed still holds its data, so of the
    readable slots holding an LBA's expected data the one with the newest sequence counts.
    """
    expected = {}
    for lba in lbas:
        tags = {tag for status, tag in env.model.current(lba).read_outcomes() if status == STATUS_OK}
        assert len(tags) == 1, f"LBA {lba:#x} may read data tags {sorted(tags)} after the cut, though its write was flushed"
        expected[lba] = tags.pop()
    newest = {}
    for (_, _, block, _), page in env.nand.pages.items():
        if page.uncorrectable:
            continue
        for content in page.slots:
            if content is None or content[0] is None or content[0].tag is None or expected.get(content[1]) != content[0].tag:
                continue
            _, lba, seq = content
            if lba not in newest or seq_newer(seq, newest[lba][0]):
                newest[lba] = (seq, block)
    return {lba for lba, (_, block) in newest.items() if block == sb}


async def write_and_flush(env, first):
    for lba in range(first, first + RESUME_LBAS, RESUME_CHUNK):
        await submit(env, OP_WRITE, lba, RESUME_CHUNK)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    return list(range(first, first + RESUME_LBAS))


async def resume_beside_failed_plane(dut, die):
    """One plane of a die fails at word line 0 of the hot superblock, a cut and mount resume the stream in that
    superblock, and the writes and flush after the mount must survive a second cut and mount."""
    thresholds = {"CHECKPOINT_OPENS": 0}
    env = await formatted(dut, thresholds, needs_checkpoint=False)
    format_root = await env.regs.read("ROOT_SEQ")

    # writes over a failed plane, then a flush
    failed, listener = fail_first_word_line(env, die, RESUME_FAILED_PLANE)
    written = await write_and_flush(env, RESUME_FIRST_LBA)
    await failed_status(env, failed)
    env.channels.listeners["command"].remove(listener)
    await env.flush(STALL_CYCLES)
    hot = stream_fields(await env.regs.read("STREAM_HOT"))["sb"]
    block = failed[0].header["block"]
    assert block == hot, f"the failed program of die {die} word line 0 is in superblock {block}, the hot stream writes superblock {hot}"
    assert (die, RESUME_FAILED_PLANE, hot) in retire_records(env), f"no RETIRE record of die {die} plane {RESUME_FAILED_PLANE} block {hot} on the media"
    assert await env.regs.read("ROOT_SEQ") == format_root, "a checkpoint committed before the first cut"
    env.log.info(f"die {die} plane {RESUME_FAILED_PLANE} of superblock {hot} failed at word line 0, {len(written)} LBAs flushed")

    # first cut, and the stream resumes in the same superblock
    await env.power_cut()
    await mount_and_check(env, thresholds)
    mount_root = await env.regs.read("ROOT_SEQ")
    resumed = stream_fields(await env.regs.read("STREAM_HOT"))
    since = env.cycle
    written += await write_and_flush(env, RESUME_SECOND_LBA)
    programs = arrivals(env, since, UNIT_ALLOC, block=hot)
    assert programs, f"no stream program in superblock {hot} after the mount, so the hot stream did not resume there"
    assert await env.regs.read("ROOT_SEQ") == mount_root, "a checkpoint committed between the mount and the second cut"
    on_die = [(command.header["page"] // 3, command.header["planes"]) for command in programs if command.die == die]
    env.log.info(
        f"STREAM_HOT after mount 1: superblock {resumed['sb']} word line {resumed['wl']}; after it {len(programs)} stream programs "
        f"in superblock {hot}, those of die {die} at (word line, planes) {on_die}"
    )

    # second cut; the count and every flushed LBA come from the model
    await env.power_cut()
    problems = await env.mount_checked(thresholds, MOUNT_CYCLES)
    count = (await env.read_sb_info())[hot]["count"]
    mapped = lbas_mapped_to(env, hot, written)
    env.log.info(f"after mount 2 SB_INFO of superblock {hot} counts {count}, the model maps {len(mapped)} LBAs to it")
    if count != len(mapped):
        problems.append(f"SB_INFO of superblock {hot} counts {count} valid slots, the model maps {len(mapped)} flushed LBAs to it")

    # logged before the end reads, which stop at the first read that the model does not allow
    for problem in problems:
        env.log.error(problem)
    await env.finish(method="reads")
    assert not problems, f"{len(problems)} problems after mount 2, first: {problems[0]}"


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def resume_beside_failed_plane_die_1(dut):
    await resume_beside_failed_plane(dut, die=1)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def resume_beside_failed_plane_last_die(dut):
    await resume_beside_failed_plane(dut, die=GEOMETRY.dies - 1)


# trims of one die word line read back while the next program of its die fails too
TWICE_TRIM_LBAS = 2400
TWICE_WRITE_CHUNK = 4
TWICE_TRIM_CHUNK = 8
TWICE_IN_FLIGHT = 16
TWICE_WL = 1
# new single-block writes after the trims, two superblocks of data slots, so the hot stream passes the
# second failure and comes back to the die in the superblock after it
TWICE_NEW_LBAS = 2 * GEOMETRY.dies * GEOMETRY.wls * DWL_DATA_SLOTS
TWICE_THRESHOLDS = {"SEQ_SPAN_MARK": 12_000, "CHECKPOINT_OPENS": 0, "RESERVE": 2, "GC_START": 4, "GC_STOP": 6}
TWICE_LATENCY = (200, 260)
TWICE_SORT_SIZE = (320, 335)


def fail_twice_on_die(env, die, hot_sb):
    """Fails plane 0 of the first hot program of a die that holds trim records, and of the hot stream's next
    program of that die. Hot superblocks are followed through the hot OPEN records of their programs."""
    failed = {}
    hot_blocks = {hot_sb}
    program = env.nand.program

    def failing(program_die, planes, block, wl, contents):
        if block in hot_blocks:
            hot_blocks.update(open_successors(contents, HOT))
            if program_die == die:
                chosen = None
                if "first" not in failed:
                    trims = summary_trims(contents)
                    chosen = "first" if trims else None
                elif "second" not in failed:
                    trims = set()
                    chosen = "second"
                elif "return" not in failed and block != failed["second"]["block"]:
                    failed["return"] = {"block": block, "wl": wl, "cycle": env.channels.cycle}
                if chosen and planes & 1:
                    env.nand.fail_program(die, 1, block=block, wl=wl)
                    failed[chosen] = {"block": block, "wl": wl, "trims": trims, "cycle": env.channels.cycle}
                    env.log.info(f"{chosen} hot program of die {die} fails on plane 0: block {block} word line {wl}, {len(trims)} trims")
        return program(program_die, planes, block, wl, contents)

    env.nand.program = failing
    return failed


async def trims_with_two_failures(dut, die):
    """Lands TWICE_TRIM_LBAS trim records in the hot die word line (word line 1, die), fails its program and
    the hot stream's next program of that die, and writes on until the stream has come back to the die."""
    env = Environment(dut)
    env.dram.read_latency = env.rng.randint(*TWICE_LATENCY)
    env.layout = plan_layout(GEOMETRY, sort_size=env.rng.randint(*TWICE_SORT_SIZE))
    await env.start()
    await env.reset()
    await env.format(TWICE_THRESHOLDS, precleared=True)
    host = env.host
    env.log.info(f"DRAM read latency {env.dram.read_latency} cycles, SORT_SIZE {env.layout.SORT_SIZE}")

    # LBAs to trim, then single writes until the hot stream moves to word line 1
    for lba in range(0, TWICE_TRIM_LBAS, TWICE_WRITE_CHUNK):
        await submit(env, OP_WRITE, lba, TWICE_WRITE_CHUNK)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    lba = TWICE_TRIM_LBAS
    previous = stream_fields(await env.regs.read("STREAM_HOT"))["wl"]
    while True:
        assert lba < TWICE_TRIM_LBAS + TWICE_NEW_LBAS, f"the hot stream did not move to word line {TWICE_WL} in {lba - TWICE_TRIM_LBAS} writes"
        assert await complete(env, host.submit(OP_WRITE, lba, 1)) == STATUS_OK, f"write of LBA {lba} failed"
        lba += 1
        current = stream_fields(await env.regs.read("STREAM_HOT"))["wl"]
        if current == TWICE_WL and previous != TWICE_WL:
            break
        previous = current
    await env.flush(STALL_CYCLES)

    # one write and a flush pad each die word line ahead of the chosen die
    for _ in range(die):
        assert await complete(env, host.submit(OP_WRITE, lba, 1)) == STATUS_OK, f"write of LBA {lba} failed"
        lba += 1
        await env.flush(STALL_CYCLES)
    hot = stream_fields(await env.regs.read("STREAM_HOT"))
    assert hot["wl"] == TWICE_WL, f"STREAM_HOT names word line {hot['wl']} after the pads, not {TWICE_WL}"
    hot_sb = hot["sb"]
    env.log.info(f"hot stream at superblock {hot_sb} word line {TWICE_WL} die {die} at cycle {env.cycle}, {lba - TWICE_TRIM_LBAS} single writes")

    # trims into that die word line, then new writes until the stream has come back to the die
    failed = fail_twice_on_die(env, die, hot_sb)
    trims = [await submit(env, OP_TRIM, lba, TWICE_TRIM_CHUNK) for lba in range(0, TWICE_TRIM_LBAS, TWICE_TRIM_CHUNK)]
    await env.wait_until(lambda: all(trim.completed is not None for trim in trims), STALL_CYCLES, "the trims", step=16)
    first_new = lba
    writes = [await submit(env, OP_WRITE, lba, 1, limit=TWICE_IN_FLIGHT) for lba in range(first_new, first_new + TWICE_NEW_LBAS)]
    flush = host.submit(OP_FLUSH, 0, 1)
    await env.drain()
    env.log.info(f"hot programs of die {die}: {({key: (value['block'], value['wl'], value['cycle']) for key, value in failed.items()})}, flush completed at cycle {flush.completed}")

    # the stimulus as intended
    assert "first" in failed, f"no hot program of die {die} held trim records"
    first = failed["first"]
    assert (first["block"], first["wl"]) == (hot_sb, TWICE_WL), f"the trims went to block {first['block']} word line {first['wl']}, not to the die word line ahead"
    assert len(first["trims"]) == TWICE_TRIM_LBAS, f"the failed program of die {die} holds {len(first['trims'])} trim records, not all {TWICE_TRIM_LBAS}"
    assert "second" in failed, f"the hot stream made no program of die {die} after the first failure"
    assert "return" in failed, f"the hot stream did not come back to die {die} after the second failure"
    for command in trims + writes + [flush]:
        assert command.status == STATUS_OK, f"{command.describe()} completed with status {command.status}"

    # both failures handled and no stream stopped
    status = await env.regs.read("STATUS")
    assert not status & status_bit("STOPPED"), f"STATUS {status:#x} shows a stopped stream"
    assert await env.regs.read("FATAL_CAUSE") == 0, "FATAL_CAUSE is not 0"
    await env.drain()
    await env.flush()
    await env.settle()
    blocks = (first["block"], failed["second"]["block"])
    for block in blocks:
        assert bbt_marked(env, die, 0, block), f"bad-block table misses die {die} plane 0 block {block}"

    # the trims journaled again unchanged in a die word line that programmed
    skipped = {(die, first["block"], first["wl"]), (die, failed["second"]["block"], failed["second"]["wl"])}
    missing = first["trims"] - trims_on_media(env, skipped)
    assert not missing, f"{len(missing)} trim records of the failed die word line were not journaled again, e.g. (seq, lba) {min(missing)}"
    return env, blocks


def check_retired(env, die, blocks):
    retired = retire_records(env)
    for block in blocks:
        assert (die, 0, block) in retired, f"no RETIRE record of die {die} plane 0 block {block} on the media"


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def trims_again_with_two_failures_on_one_die(dut):
    env, blocks = await trims_with_two_failures(dut, die=0)
    await env.finish()
    check_retired(env, 0, blocks)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def trims_again_with_two_failures_on_last_die_then_cut(dut):
    die = GEOMETRY.dies - 1
    env, blocks = await trims_with_two_failures(dut, die)

    # the trims were flushed, so the model keeps every one of them over the cut
    await env.power_cut()
    kept = [lba for lba in range(TWICE_TRIM_LBAS) if env.model.current(lba).read_outcomes() != {(STATUS_UNWRITTEN, None)}]
    assert not kept, f"the model lets {len(kept)} trimmed LBAs read their old data after the cut, e.g. LBA {kept[0]:#x}"
    await mount_and_check(env, TWICE_THRESHOLDS)
    await env.finish()
    check_retired(env, die, blocks)


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_program_fail(case):
    run_top("test_top_program_fail", "program_fail", GEOMETRY, testcase=case)
