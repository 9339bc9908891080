import pytest
import cocotb

from tb.env import Environment, plan_layout
from tb.formats import DIE_PROGRAM, OP_FLUSH, OP_TRIM, OP_WRITE, STATUS_OK, SUMMARY_HEADER, SUMMARY_MAGIC
from tb.model import STREAM_HOT, Geometry, slot_entries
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

# journal read-back bursts on the DRAM port
JOURNAL_READ_BACK_ID = 0b1_001_10
MONITOR_CYCLES = 20_000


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
    names = ("STATUS", "FATAL_CAUSE", "FREE_POOL", "NEXT_SEQ")
    values = [f"{name} {await env.regs.read(name):#x}" for name in names]
    for name in ("STREAM_HOT", "STREAM_GC"):
        fields = stream_fields(await env.regs.read(name))
        values.append(f"{name} superblock {fields['sb']} word line {fields['wl']}")
    programs = [command for command in env.channels.die_commands if command.kind == DIE_PROGRAM]
    last = programs[-1].arrival if programs else None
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
