import pytest
import cocotb

from tb.env import Environment, plan_layout
from tb.formats import DIE_PROGRAM, OP_FLUSH, OP_TRIM, OP_WRITE, SOURCE_PAD, STATUS_OK, SUMMARY_HEADER, SUMMARY_MAGIC, UNIT_ALLOC
from tb.model import STREAM_GC, STREAM_HOT, Geometry, slot_entries
from tb.regs import status_bit, stream_fields
from tb.runner import cocotb_cases, run_top
from test_top_cut import mount_and_check, report, submit
from test_top_health import bbt_marked, retire_records
from test_top_program_fail import summary_trims, trims_on_media


GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
STALL_CYCLES = 200_000
# a flush behind a read-back waits for every burst of it and for the programs that hold the copies
AGAIN_FLUSH_CYCLES = 800_000

# a smaller sort area, so that each mount clears fewer beats, with the span mark below its throttle span
SORT_PAGES = 320
THRESHOLDS = {"CHECKPOINT_OPENS": 0, "SEQ_SPAN_MARK": 12_000}

# mapped LBAs whose trims fill ten summary slots of one die word line
TRIM_LBAS = 2400
TRIM_CHUNK = 8
WRITE_CHUNK = 4
MIN_TRIMS = 2000
NEW_LBA = 4096
NEW_LBAS = 96

# LBAs that GC relocates under the read-back, and LBAs that bring the hot stream to word line W-1
KEPT_LBAS = 2600
POSITION_LBA = 6000
POSITION_LIMIT = 2 * GEOMETRY.dies * GEOMETRY.wls * (12 * GEOMETRY.planes - 1)

# read-back bursts of eight records, each one DRAM round trip
READ_BACK_LATENCY = 200
JOURNAL_READ_BACK_ID = 0b1_001_10
READ_BACK_RECORDS = 8

# thresholds that make GC collect while the pool is far above them, and the usual ones to let it stop
GC_BUSY = {"GC_START": 28, "GC_STOP": 30}
GC_IDLE = {"GC_START": 4, "GC_STOP": 6}
POLL_CYCLES = 1_000
# read-back bursts that must follow the stream's return to the die, well past the kept queue of 16 records
PROGRESS_BURSTS = 32
MONITOR_CYCLES = 20_000
READ_BACK_BOUND = 400_000


def summary_stream(contents):
    """Stream named by the first summary header among the slot contents of one program, or None."""
    for data, _, _ in contents or []:
        if data is None or data.tag is not None or data.payload is None:
            continue
        entries = slot_entries(data)
        if SUMMARY_HEADER.get(entries[0], "magic") == SUMMARY_MAGIC:
            return SUMMARY_HEADER.get(entries[0], "stream")
    return None


def fail_programs(env, choose):
    """Fails plane 0 of every stream program for which choose(program, failed) is true and returns the
    failed ones in order. A program is a dict of die, block, wl, stream and its trim records.

    The NAND model's program is wrapped because the summary contents are fetched only after the die
    command has arrived, too late for a command listener to see them.
    """
    failed = []
    program = env.nand.program

    def failing(die, planes, block, wl, contents):
        stream = summary_stream(contents)
        if stream is not None and planes & 1:
            candidate = {"die": die, "block": block, "wl": wl, "stream": stream, "trims": summary_trims(contents), "cycle": env.channels.cycle}
            if choose(candidate, failed):
                env.nand.fail_program(die, 1, block=block, wl=wl)
                failed.append(candidate)
                env.log.info(
                    f"program of die {die} superblock {block} word line {wl} (stream {stream}, {len(candidate['trims'])} trims) "
                    f"fails on plane 0 at cycle {candidate['cycle']}"
                )
        return program(die, planes, block, wl, contents)

    env.nand.program = failing
    return failed


async def write_range(env, first, count, chunk=WRITE_CHUNK):
    for lba in range(first, first + count, chunk):
        await submit(env, OP_WRITE, lba, min(chunk, first + count - lba))


async def trim_range(env, first, count):
    trims = []
    for lba in range(first, first + count, TRIM_CHUNK):
        trims.append(await submit(env, OP_TRIM, lba, min(TRIM_CHUNK, first + count - lba)))
    await env.drain(STALL_CYCLES)
    for trim in trims:
        assert trim.status == STATUS_OK, f"{trim.describe()} completed with status {trim.status}"


def check_journaled_again(env, failed):
    """Every trim of the first failed die word line journaled again in a die word line that programmed."""
    skipped = {(program["die"], program["block"], program["wl"]) for program in failed}
    return failed[0]["trims"] - trims_on_media(env, skipped)


def check_retired(env, failed, on_media=True):
    retired = retire_records(env) if on_media else set()
    for program in failed:
        assert bbt_marked(env, program["die"], 0, program["block"]), f"bad-block table misses die {program['die']} plane 0 block {program['block']}"
        if on_media:
            assert (program["die"], 0, program["block"]) in retired, f"no RETIRE record of die {program['die']} plane 0 block {program['block']} on the media"


def watch_read_backs(env):
    """Cycles of the journal's read-back bursts (DRAM sub-ID 2)."""
    cycles = []
    env.dram.read_listeners.append(lambda address, beats, axi_id: axi_id == JOURNAL_READ_BACK_ID and cycles.append(env.cycle))
    return cycles


async def state(env, read_backs):
    names = ("STATUS", "FATAL_CAUSE", "FREE_POOL", "NEXT_SEQ", "RELOCATIONS")
    values = [f"{name} {await env.regs.read(name):#x}" for name in names]
    for name in ("STREAM_HOT", "STREAM_GC"):
        fields = stream_fields(await env.regs.read(name))
        values.append(f"{name} superblock {fields['sb']} word line {fields['wl']}")
    programs = [command for command in env.channels.die_commands if command.kind == DIE_PROGRAM]
    last = programs[-1].arrival if programs else None
    slots = [beat["source"] for command in programs if command.header["unit"] == UNIT_ALLOC for beat in command.beats]
    values.append(f"{len(slots)} stream program slots, {slots.count(SOURCE_PAD)} of them padding")
    values.append(f"{len(read_backs)} read-back bursts, the last at cycle {read_backs[-1] if read_backs else None}")
    values.append(f"last program at cycle {last}, {len(env.host.in_flight)} host commands in flight")
    return ", ".join(values)


async def log_state(env, read_backs, period=MONITOR_CYCLES):
    while True:
        await env.cycles(period)
        env.log.info(await state(env, read_backs))


async def flush_or_report(env, read_backs, what, timeout=STALL_CYCLES):
    command = await submit(env, OP_FLUSH, 0, 1)
    try:
        await env.wait_until(lambda: command.completed is not None, timeout, what, step=16)
    except AssertionError as error:
        raise AssertionError(f"{error} ({await state(env, read_backs)})") from None
    assert command.status == STATUS_OK, f"{command.describe()} completed with status {command.status}"
    return command


async def check_running(env):
    status = await env.regs.read("STATUS")
    assert not status & status_bit("STOPPED"), f"STATUS {status:#x} shows a stopped stream"
    cause = await env.regs.read("FATAL_CAUSE")
    assert cause == 0, f"FATAL_CAUSE is {cause}"


async def hold_hot_open_set(env):
    """Writes until the hot stream has sealed word line W-2 of its superblock, with the status of the
    program of die 1 in that word line, which holds the second set of OPEN records, held back. The stream
    then waits at word line W-1 for its OPEN records to become durable. Returns the held program and the
    LBAs written."""
    channels = env.channels
    held = []

    def hold(command, cycle):
        header = command.header
        if held or command.kind != DIE_PROGRAM or header["unit"] != UNIT_ALLOC or command.die != 1:
            return
        if header["page"] // 3 == env.geometry.wls - 2:
            channels.held_statuses.add(id(command))
            held.append(command)

    channels.listeners["command"].append(hold)
    lba = POSITION_LBA
    while True:
        assert lba < POSITION_LBA + POSITION_LIMIT, f"the hot stream did not reach word line W-1 with its second OPEN set held after {POSITION_LIMIT} writes"
        count = 1 if held else WRITE_CHUNK
        write = await submit(env, OP_WRITE, lba, count)
        lba += count
        await env.wait_until(lambda: write.completed is not None, STALL_CYCLES, write.describe(), step=16)
        hot = stream_fields(await env.regs.read("STREAM_HOT"))
        if held and hot["sb"] == held[0].header["block"] and hot["wl"] == env.geometry.wls - 1:
            break
    channels.listeners["command"].remove(hold)
    env.log.info(
        f"hot stream at superblock {hot['sb']} word line {hot['wl']} after {lba - POSITION_LBA} writes, status of die 1 "
        f"word line {env.geometry.wls - 2} held"
    )
    return held[0], range(POSITION_LBA, lba)


@cocotb.test(timeout_time=60_000, timeout_unit="us")
async def gc_stream_trims_fail_twice_on_one_die(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format(THRESHOLDS)
    channels = env.channels

    # LBAs to trim, LBAs for GC to relocate, and a checkpoint that ends the protection of their superblocks
    await write_range(env, 0, TRIM_LBAS + KEPT_LBAS)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    await env.checkpoint(STALL_CYCLES)

    # the hot stream waits for its OPEN records, so every trim goes to the GC stream's filling die word line
    held, positioned = await hold_hot_open_set(env)
    gc_first = stream_fields(await env.regs.read("STREAM_GC"))
    env.dram.read_latency = READ_BACK_LATENCY
    read_backs = watch_read_backs(env)
    monitor = cocotb.start_soon(log_state(env, read_backs))

    def choose(program, failed):
        if program["stream"] != STREAM_GC:
            return False
        if not failed:
            return len(program["trims"]) >= MIN_TRIMS
        return len(failed) == 1 and program["die"] == failed[0]["die"] and program["block"] != failed[0]["block"]

    failed = fail_programs(env, choose)
    await trim_range(env, 0, TRIM_LBAS)
    first_flush = await submit(env, OP_FLUSH, 0, 1)
    await env.wait_until(lambda: failed, STALL_CYCLES, f"a GC-stream program with at least {MIN_TRIMS} trim records", step=16)
    first = failed[0]
    read_backs_before = len(read_backs)
    env.log.info(
        f"GC stream at superblock {gc_first['sb']} word line {gc_first['wl']} before the trims, hot stream held in superblock "
        f"{held.header['block']} after writes to LBAs {positioned.start} to {positioned.stop - 1}"
    )

    # GC relocations carry the GC stream on over its dies, past a second failure on the same die
    pool = await env.regs.read("FREE_POOL")
    for name, value in GC_BUSY.items():
        await env.regs.write(name, value)
    env.log.info(f"GC started with {pool} superblocks free")
    await env.wait_until(lambda: len(failed) == 2, READ_BACK_BOUND, f"a second GC-stream program on die {first['die']}", step=64)
    second = failed[1]

    # the GC stream comes back to the die in a third superblock while the first read-back is still running
    waited = 0
    while True:
        gc = stream_fields(await env.regs.read("STREAM_GC"))
        if gc["open"] and gc["sb"] not in (first["block"], second["block"]):
            break
        assert waited < READ_BACK_BOUND, f"the GC stream stayed in superblock {gc['sb']} for {READ_BACK_BOUND} cycles after the second failure"
        await env.cycles(64)
        waited += 64
    bursts = len(read_backs) - read_backs_before
    needed = -(-len(first["trims"]) // READ_BACK_RECORDS)
    env.log.info(f"GC stream reached superblock {gc['sb']} word line {gc['wl']} at cycle {env.cycle} after {bursts} journal read-back bursts")
    assert bursts < needed, (
        f"{bursts} read-back bursts had been issued when the GC stream reached superblock {gc['sb']}, at least {needed} "
        f"for the {len(first['trims'])} trims, so the case did not bring the stream back during the read-back"
    )

    # the read-back goes on while the hot stream still waits
    try:
        await env.wait_until(
            lambda: len(read_backs) >= bursts + read_backs_before + PROGRESS_BURSTS,
            READ_BACK_BOUND,
            f"{PROGRESS_BURSTS} more read-back bursts after the GC stream came back to die {first['die']}",
            step=64,
        )
    except AssertionError as error:
        raise AssertionError(f"{error} ({await state(env, read_backs)})") from None
    channels.held_statuses.discard(id(held))
    monitor.cancel()
    env.log.info(f"read-back went on to {len(read_backs) - read_backs_before} bursts, held status let go at cycle {env.cycle}")

    # every trim journaled again, and every command and a flush complete
    waited = 0
    while missing := check_journaled_again(env, failed):
        assert waited < READ_BACK_BOUND, (
            f"{len(missing)} trims of the failed die word line not journaled again {READ_BACK_BOUND} cycles after the held "
            f"status was let go ({await state(env, read_backs)})"
        )
        await env.cycles(POLL_CYCLES)
        waited += POLL_CYCLES
    for name, value in GC_IDLE.items():
        await env.regs.write(name, value)
    await env.drain(STALL_CYCLES)
    assert first_flush.status == STATUS_OK, f"{first_flush.describe()} completed with status {first_flush.status}"
    await flush_or_report(env, read_backs, "a flush after the read-back")
    await check_running(env)
    report(env, await env.settle(), "the flush")
    check_retired(env, failed, on_media=False)
    await env.finish()


@cocotb.test(timeout_time=60_000, timeout_unit="us")
async def trims_again_then_cut(dut):
    env = Environment(dut)
    env.layout = plan_layout(env.geometry, SORT_PAGES)
    await env.start()
    await env.reset()
    await env.format(THRESHOLDS)
    format_root = await env.regs.read("ROOT_SEQ")

    # mapped LBAs, then their trims, all in the hot stream's filling die word line
    await write_range(env, 0, TRIM_LBAS)
    await env.drain(STALL_CYCLES)
    await env.flush(STALL_CYCLES)
    read_backs = watch_read_backs(env)
    monitor = cocotb.start_soon(log_state(env, read_backs))
    failed = fail_programs(env, lambda program, failed: not failed and program["stream"] == STREAM_HOT and len(program["trims"]) >= MIN_TRIMS)
    await trim_range(env, 0, TRIM_LBAS)

    # new writes fill that die word line, whose program fails, and a flush covers the trims journaled again
    for lba in range(NEW_LBA, NEW_LBA + NEW_LBAS):
        await submit(env, OP_WRITE, lba, 1, limit=16)
    await env.drain(STALL_CYCLES)
    await env.wait_until(lambda: failed, STALL_CYCLES, f"a hot program with at least {MIN_TRIMS} trim records", step=16)
    flush = await flush_or_report(env, read_backs, "the flush after the failure", AGAIN_FLUSH_CYCLES)
    monitor.cancel()
    first = failed[0]
    env.log.info(f"flush completed at cycle {flush.completed}")
    await check_running(env)
    report(env, await env.settle(), "the flush")
    missing = check_journaled_again(env, failed)
    assert not missing, f"{len(missing)} of {len(first['trims'])} trims of the failed die word line were not journaled again, e.g. (seq, lba) {min(missing)}"
    check_retired(env, failed)
    assert await env.regs.read("ROOT_SEQ") == format_root, "a checkpoint committed before the cut, so mount would not replay the trims"
    env.log.info(f"{len(first['trims'])} trims of die {first['die']} superblock {first['block']} word line {first['wl']} journaled again")

    # every trimmed LBA reads unwritten and every written LBA its data after the cut
    await env.power_cut()
    await mount_and_check(env, THRESHOLDS)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_again(case):
    run_top("test_top_again", "again", GEOMETRY, testcase=case)
