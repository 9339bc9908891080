import pytest
import cocotb
from cocotbext.axi import AxiResp

from tb.dram import BEAT_BYTES, MOUNT_ID_PREFIX
from tb.env import Environment
from tb.formats import (
    CONTROL_RECORD,
    DIE_ERASE,
    DIE_ERASED,
    DIE_OK,
    DIE_PROGRAM,
    DIE_PROGRAM_FAIL,
    MAP_RECORD,
    OOB_NONE,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    STATUS_UNWRITTEN,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    UNIT_ALLOC,
    UNIT_CKPT,
    UNIT_GC,
    UNIT_MOUNT,
    position_ppa,
)
from tb.model import CONTROL_OPEN, RESUME_POSITIONS, Geometry, checkpoint_pages, die_planes, member_positions, seq_newer, slot_entries
from tb.regs import CONTROL_CHECKPOINT, CONTROL_MOUNT, int_bit, status_bit, stream_fields
from tb.roots import (
    checkpoint_programs,
    committed_root,
    expected_location,
    good_members,
    newest_root,
    note_request,
    read_roots,
    root_ppa,
    run_checkpoint,
    stream_dwls,
)
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
FULL = Geometry.full()
FULL_CASES = ["full_size_cut"]
RANDOM_SEEDS = (1, 2, 3)

# cycle bounds, besides the progress watchdog
CHECKPOINT_CYCLES = 200_000
# a mount's bound grows by a share for each page and record that it may read (environment)
MOUNT_CYCLES = 400_000
WAIT_CYCLES = 200_000
PROGRAM_CYCLES = 1_500
ERASE_CYCLES = 3_500
CUT_ROUNDS = 3
# A full-size mount from the format root first writes zero to the whole 7.5 GB map (469 M DRAM
# beats), which the simulation cannot reach, so the bound only keeps the expected failure short
# and does not grow with the pages and records of the mount.
FULL_MOUNT_CYCLES = 50_000

SCRATCH_MOUNT_SUMMARY = 0x1F_D000
FATAL_NO_OPEN_PLACE = 1
FATAL_CHECKPOINT_READ = 5
# cold superblocks a case fills before it stops waiting for an emptied one to be reused
COLD_SUPERBLOCKS = 8


async def formatted(dut, thresholds=None, timeout=None, needs_checkpoint=True, bad_superblocks=(), bad_blocks=()):
    """Format. A case that takes checkpoints before its cut stops here if format left no root, because
    none of them could commit; the others go on to the cut and stop at the mount. bad_blocks holds
    (die, plane, block) of further factory bad blocks."""
    env = Environment(dut)
    for block in bad_superblocks:
        for die in range(env.geometry.dies):
            for plane in range(env.geometry.planes):
                env.nand.add_factory_bad(die, plane, block)
    for die, plane, block in bad_blocks:
        env.nand.add_factory_bad(die, plane, block)
    await env.start()
    await env.reset()
    await env.format(thresholds, timeout)
    if needs_checkpoint:
        assert read_roots(env.nand, env.geometry), f"format reported mounted with no readable root (ROOT_SEQ {env.root_seq_seen})"
    return env


async def submit(env, op, lba, count=1, cold=False, limit=32):
    while len(env.host.in_flight) + len(env.host.queue) >= limit:
        await env.cycles(1)
    return env.host.submit(op, lba, count, cold=cold)


async def write_blocks(env, lbas, cold=False):
    return [await submit(env, OP_WRITE, lba, 1, cold) for lba in lbas]


async def wait_for(env, condition, what, timeout=WAIT_CYCLES):
    await env.wait_until(condition, timeout, what, step=4)


async def mount_and_check(env, thresholds=None, timeout=MOUNT_CYCLES):
    problems = await env.mount_checked(thresholds, timeout)
    problems += await env.check_by_reads()
    report(env, problems, f"mount {len(env.mount_reads)}")


def report(env, problems, what):
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} problems after {what}, first: {problems[0]}"


async def open_hot_superblock(env):
    """The hot stream's superblock. STREAM_HOT reads 0 until the stream's first program, so one write
    is flushed first if needed."""
    fields = stream_fields(await env.regs.read("STREAM_HOT"))
    if not fields["open"]:
        await write_blocks(env, [env.geometry.lbas - 1])
        await env.drain()
        await env.flush()
        fields = stream_fields(await env.regs.read("STREAM_HOT"))
    assert fields["open"], "the hot stream shows no open superblock after a flushed write"
    return fields["sb"]


def newest_seq(env):
    root = newest_root(read_roots(env.nand, env.geometry))
    return root.root_seq if root is not None else 0


class Traffic:
    """Random reads, writes, trims and flushes over a range of LBAs until stopped."""

    def __init__(self, env, lbas=2048, mix=(3, 5, 1, 1), max_blocks=8):
        self.env = env
        self.lbas = lbas
        self.ops = [OP_READ] * mix[0] + [OP_WRITE] * mix[1] + [OP_TRIM] * mix[2] + [OP_FLUSH] * mix[3]
        self.max_blocks = max_blocks
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        while self.running:
            op = env.rng.choice(self.ops)
            count = env.rng.randint(1, self.max_blocks)
            await submit(env, op, env.rng.randrange(0, self.lbas - count + 1), count, env.rng.random() < 0.25)
            if env.rng.random() < 0.3:
                await env.cycles(env.rng.randint(1, 20))

    async def stop(self):
        self.running = False
        await self.task


def arrivals(env, since, unit, kind=DIE_PROGRAM, block=None):
    return [
        command
        for command in env.channels.die_commands
        if command.arrival >= since
        and command.kind == kind
        and command.header["unit"] == unit
        and (block is None or command.header["block"] == block)
    ]


def confirmed(env, command):
    return command.applied and command not in env.channels.unconfirmed and not command.status_pending


async def cut_within(env, command, span, traffic=None, before_cut=None):
    """Cuts power at a random cycle of a command's run on the die, so that it is torn or lost."""
    await wait_for(env, lambda: command.started, "the command to start on its die")
    await env.cycles(env.rng.randrange(1, span))
    if traffic is not None:
        await traffic.stop()
    if before_cut is not None:
        before_cut()
    await env.power_cut()


# random cuts


@cocotb.test()
async def random_cuts(dut):
    thresholds = {"CHECKPOINT_OPENS": 2}
    env = await formatted(dut, thresholds, needs_checkpoint=False)
    for round_number in range(CUT_ROUNDS):
        traffic = Traffic(env)
        await env.cycles(env.rng.randint(2_000, 20_000))
        if env.rng.random() < 0.5:
            await env.regs.write("CONTROL", CONTROL_CHECKPOINT)
            await env.cycles(env.rng.randint(1, 10_000))
        await traffic.stop()
        await env.power_cut()
        await mount_and_check(env, thresholds)
    env.log.info(
        f"mount reads per mount {env.mount_reads}, of them tail-check pages {[tally['tail'] for tally in env.mount_tallies]} "
        f"and summary pages {[tally['summary'] for tally in env.mount_tallies]}"
    )
    await env.finish()


# cuts during a checkpoint


async def checkpoint_cut(dut, phase):
    env = await formatted(dut)
    await write_blocks(env, range(0, 1536, 2))
    await env.drain()
    await env.flush()
    traffic = Traffic(env, lbas=1024)
    previous = newest_seq(env)
    since = env.cycle
    await env.regs.write("CONTROL", CONTROL_CHECKPOINT)

    root_started = []

    def note_root():
        root_started.append(any(command.started for command in checkpoint_programs(env, since, image=False)))

    if phase == "segments":
        await wait_for(env, lambda: checkpoint_programs(env, since), "the first image program")
        await cut_within(env, checkpoint_programs(env, since)[0], PROGRAM_CYCLES, traffic, note_root)
    elif phase == "barrier":
        dwls = -(-checkpoint_pages(env.geometry) // (3 * env.geometry.planes))
        await wait_for(
            env,
            lambda: len(checkpoint_programs(env, since)) >= dwls and all(confirmed(env, command) for command in checkpoint_programs(env, since)),
            "every image program confirmed",
        )
        await traffic.stop()
        note_root()
        await env.power_cut()
    else:
        await wait_for(env, lambda: checkpoint_programs(env, since, image=False), "the root program")
        await cut_within(env, checkpoint_programs(env, since, image=False)[0], PROGRAM_CYCLES, traffic, note_root)
    found = newest_seq(env)
    env.log.info(f"cut in the checkpoint's {phase} (root program started: {root_started[0]}): newest readable root {found}, the one before the request {previous}")
    if not root_started[0]:
        assert found == previous, f"root {found} is on the media though its program had not started at the cut"
    assert found in (previous, previous + 1), f"newest readable root {found} after a cut in checkpoint {previous + 1}"
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def cut_during_checkpoint_segments(dut):
    await checkpoint_cut(dut, "segments")


@cocotb.test()
async def cut_during_checkpoint_barrier(dut):
    await checkpoint_cut(dut, "barrier")


@cocotb.test()
async def cut_during_checkpoint_root(dut):
    await checkpoint_cut(dut, "root")


@cocotb.test()
async def cut_after_summary_before_checkpoint(dut):
    env = await formatted(dut, needs_checkpoint=False)
    await write_blocks(env, range(0, 600))
    await env.drain()
    flush = await env.flush()
    root_seq = await env.regs.read("ROOT_SEQ")
    await write_blocks(env, range(300, 340))
    await env.cycles(env.rng.randint(1, 400))
    assert await env.regs.read("ROOT_SEQ") == root_seq, "a checkpoint committed before the cut"
    summaries = [command for command in arrivals(env, env.format_cycle, UNIT_ALLOC) if confirmed(env, command)]
    env.log.info(f"flush completed at cycle {flush.completed}, {len(summaries)} stream programs confirmed, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def cut_during_mount(dut):
    env = await formatted(dut)
    await write_blocks(env, range(0, 900))
    await env.drain()
    await env.flush()
    await write_blocks(env, range(2000, 2040))
    await env.cycles(500)
    await env.power_cut()

    first = len(env.channels.page_reads)
    await env.program_layout()
    await env.regs.write("CONTROL", CONTROL_MOUNT)
    await wait_for(env, lambda: len(env.channels.page_reads) - first >= 8, "eight page reads of the first mount", timeout=MOUNT_CYCLES)
    await env.cycles(env.rng.randint(1, 20_000))
    assert not await env.regs.read("STATUS") & 1, "the first mount finished before the cut meant for it"
    env.log.info(f"cut during mount after {len(env.channels.page_reads) - first} page reads")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


# cuts after failures and at stream changes


@cocotb.test()
async def program_fail_flush_cut(dut):
    env = await formatted(dut, needs_checkpoint=False)
    await write_blocks(env, range(0, 200))
    await env.drain()
    await env.flush()
    failed = []

    def fail_next_stream_program(command, cycle):
        if failed or command.kind != DIE_PROGRAM or command.header["unit"] != UNIT_ALLOC:
            return
        header = command.header
        env.nand.fail_program(command.die, header["planes"] & -header["planes"], block=header["block"], wl=header["page"] // 3)
        failed.append(command)

    env.channels.listeners["command"].append(fail_next_stream_program)
    await write_blocks(env, range(400, 430))
    await env.drain()
    flush = env.host.submit(OP_FLUSH, 0, 1)
    await wait_for(env, lambda: failed and any(status.command is failed[0] and status.fields["result"] == DIE_PROGRAM_FAIL for _, status in env.status_cycles), "the failed program's status")
    await wait_for(env, lambda: flush.completed is not None, "the flush behind the failed program")
    env.channels.listeners["command"].remove(fail_next_stream_program)
    env.log.info(f"program of die {failed[0].die} block {failed[0].header['block']} failed, flush completed at {flush.completed}, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def cut_after_open(dut):
    thresholds = {"RESERVE": 2, "GC_START": 4, "GC_STOP": 5}
    env = await formatted(dut, thresholds, needs_checkpoint=False)
    first = await open_hot_superblock(env)
    lba = 0
    while stream_fields(await env.regs.read("STREAM_HOT"))["sb"] == first:
        assert lba < 4 * env.geometry.lbas, f"the hot stream kept superblock {first} through {lba} writes"
        await submit(env, OP_WRITE, lba % 4096, 1)
        if lba % 97 == 0:
            await submit(env, OP_TRIM, (lba * 7) % 4096, 4)
        if lba % 211 == 0:
            await submit(env, OP_FLUSH, 0, 1)
        lba += 1
    env.log.info(f"hot stream left superblock {first} after {lba} writes, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env, thresholds)
    await env.finish()


@cocotb.test()
async def double_cut(dut):
    env = await formatted(dut, needs_checkpoint=False)
    await write_blocks(env, range(0, 700))
    await env.drain()
    await env.flush()
    await env.power_cut()
    await mount_and_check(env)

    root_seq = await env.regs.read("ROOT_SEQ")
    await write_blocks(env, range(100, 400))
    await env.drain()
    await env.flush()
    assert await env.regs.read("ROOT_SEQ") == root_seq, "a checkpoint committed between the mount and the second cut"
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def unmapped_trim_span(dut):
    env = await formatted(dut, needs_checkpoint=False)
    await write_blocks(env, range(0, 64))
    await env.drain()
    before = await env.regs.read("NEXT_SEQ")
    for lba in range(4096, 8192, 256):
        await submit(env, OP_TRIM, lba, 256)
    await env.drain()
    after_trim = await env.regs.read("NEXT_SEQ")
    assert after_trim == before, f"a trim of 4,096 unmapped LBAs moved NEXT_SEQ from {before:#x} to {after_trim:#x}"
    await write_blocks(env, range(4100, 4108))
    await env.drain()
    await env.flush()
    after_write = await env.regs.read("NEXT_SEQ")
    assert after_write == before + 8, f"eight one-block writes moved NEXT_SEQ from {before:#x} to {after_write:#x}"
    await env.power_cut()
    await mount_and_check(env)
    resumed = await env.regs.read("NEXT_SEQ")
    assert (resumed - after_write) % (1 << 32) < 1 << 31, f"NEXT_SEQ resumed at {resumed:#x}, below {after_write:#x}"
    await env.finish()


@cocotb.test()
async def cut_during_root_switch(dut):
    env = await formatted(dut)
    per_superblock = env.geometry.dies * env.geometry.wls
    lba = 0
    while newest_seq(env) < per_superblock:
        await write_blocks(env, range(lba, lba + 2))
        lba += 2
        await env.drain()
        request = await note_request(env)
        await committed_root(env, request, CHECKPOINT_CYCLES)
    assert all(root.block == 0 for root in read_roots(env.nand, env.geometry)), "a root reached root superblock 1 before 0 was full"

    since = env.cycle
    await env.regs.write("CONTROL", CONTROL_CHECKPOINT)
    await wait_for(env, lambda: arrivals(env, since, UNIT_CKPT, DIE_ERASE, block=1), "the erase of root superblock 1")
    erase = arrivals(env, since, UNIT_CKPT, DIE_ERASE, block=1)[0]
    await cut_within(env, erase, ERASE_CYCLES + PROGRAM_CYCLES)
    found = newest_seq(env)
    env.log.info(f"cut during the switch to root superblock 1: newest readable root {found}")
    assert found in (per_superblock, per_superblock + 1), f"newest readable root {found} after a cut at root {per_superblock + 1}"
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def lost_record_orphan(dut):
    env = await formatted(dut)
    target = 77
    await write_blocks(env, [target])
    await env.drain()
    await env.flush()
    request = await note_request(env)
    await committed_root(env, request, CHECKPOINT_CYCLES)

    # the hot record moving the target stays in an unprogrammed die word line, the cold one programs
    since = env.cycle
    await write_blocks(env, [target])
    await env.drain()
    await write_blocks(env, [target] + list(range(5000, 5000 + 2 * 12 * env.geometry.planes)), cold=True)
    await env.drain()
    await wait_for(env, lambda: any(confirmed(env, command) for command in arrivals(env, since, UNIT_ALLOC)), "a confirmed cold stream program")
    env.log.info(f"{len(arrivals(env, since, UNIT_ALLOC))} stream programs since the hot overwrite, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def checkpoint_dram_error_cut(dut):
    env = await formatted(dut)
    await write_blocks(env, range(0, 500))
    await env.drain()
    await env.flush()
    root_seq = await env.regs.read("ROOT_SEQ")

    # both write-backs of the line holding LBA 100 fail, so the drain cannot complete
    await write_blocks(env, [100])
    await env.drain()
    line = env.layout.MAP_BASE + 4 * (100 & ~15)
    env.dram.inject_error(True, line, line + 64, AxiResp.SLVERR, count=2)
    await env.regs.write("INT_STATUS", 0xFFFF)
    await run_checkpoint(env, CHECKPOINT_CYCLES)
    status = await env.regs.read("INT_STATUS")
    problems = []
    if not status & int_bit("CHECKPOINT_FAIL"):
        problems.append(f"INT_STATUS {status:#06x} lacks CHECKPOINT_FAIL after two write-back errors in the drain")
    if await env.regs.read("ROOT_SEQ") != root_seq or newest_seq(env) != root_seq:
        problems.append("a root committed over a failed write-back")
    report(env, problems, "a checkpoint with a failed drain")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def checkpoint_after_failed_drain(dut):
    env = await formatted(dut)
    await write_blocks(env, range(0, 128))
    await env.drain()
    await env.flush()

    # the write-back slot keeps the line of LBA 100 after two errors, and the next checkpoint must write it
    line = env.layout.MAP_BASE + 4 * (100 & ~15)
    env.dram.inject_error(True, line, line + 64, AxiResp.SLVERR, count=2)
    root_seq = await env.regs.read("ROOT_SEQ")
    await run_checkpoint(env, CHECKPOINT_CYCLES)
    problems = []
    if await env.regs.read("ROOT_SEQ") != root_seq:
        problems.append("a root committed over a failed write-back")
    await run_checkpoint(env, CHECKPOINT_CYCLES)
    if await env.regs.read("ROOT_SEQ") == root_seq:
        problems.append("the checkpoint after the failed one committed no root")
    report(env, problems, "two checkpoints, the first with a failed drain")

    # nothing is written after the second checkpoint, so mount takes the line from its image
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def mount_bad_summary(dut):
    env = await formatted(dut)
    hot = newest_root(read_roots(env.nand, env.geometry)).streams[0]
    await write_blocks(env, range(0, 1200))
    await env.drain()
    await env.flush()
    await env.power_cut()

    # the summary of word line 1 on the first member die reads uncorrectable, later word lines do not
    wl, die = stream_dwls(env.geometry, hot.mask)[env.geometry.dies]
    positions = member_positions(hot.mask >> 4 * die & 0xF)
    env.nand.inject_uncorrectable(position_ppa(die, hot.sb, wl, positions[-1]))
    lost = set()
    for position in positions:
        content = env.nand.slot(position_ppa(die, hot.sb, wl, position))
        if content is not None and content[0] is not None and content[0].tag is not None:
            lost.add(content[1])
    for lba in lost:
        version = env.model.current(lba)
        version.outcomes = frozenset(set(version.outcomes) | {(STATUS_UNWRITTEN, None)})
    env.log.info(f"summary of die {die} word line {wl} in superblock {hot.sb} made uncorrectable, {len(lost)} LBAs may lose their records")

    await env.regs.write("INT_STATUS", 0xFFFF)
    lost_before = await env.regs.read("ERR_SUMMARY_LOST")
    problems = await env.mount_checked()
    if await env.regs.read("ERR_SUMMARY_LOST") <= lost_before:
        problems.append("ERR_SUMMARY_LOST did not count the skipped summary")
    if not await env.regs.read("INT_STATUS") & int_bit("SUMMARY_LOST"):
        problems.append("SUMMARY_LOST not raised for the skipped summary")
    problems += await env.check_by_reads()
    report(env, problems, "a mount over an uncorrectable summary")
    await env.finish()


@cocotb.test()
async def uncorrectable_slot_in_tail(dut):
    env = await formatted(dut)
    hot = newest_root(read_roots(env.nand, env.geometry)).streams[0]
    await write_blocks(env, range(0, 200))
    await env.drain()
    await env.flush()
    await env.power_cut()

    # one data slot of the first member die's tail word line reads uncorrectable, the others hold flushed data
    die = stream_dwls(env.geometry, hot.mask)[0][1]
    positions = member_positions(hot.mask >> 4 * die & 0xF)
    tail = max(wl for wl in range(env.geometry.wls) if env.nand.slot(position_ppa(die, hot.sb, wl, positions[-1])) is not None)
    held = []
    for position in positions:
        content = env.nand.slot(position_ppa(die, hot.sb, tail, position))
        if content is not None and content[0] is not None and content[0].tag is not None:
            held.append(position)
    assert len(held) > 1, f"die {die} word line {tail} of superblock {hot.sb} holds {len(held)} data slots"
    env.nand.inject_uncorrectable(position_ppa(die, hot.sb, tail, held[0]))
    env.log.info(f"data slot {held[0]} of die {die} word line {tail} in superblock {hot.sb} made uncorrectable, {len(held) - 1} other data slots")
    await mount_and_check(env)
    await env.finish()


# holes found after the design


def summary_records(contents):
    """Records of the summary slots among the slot contents of one program."""
    records = []
    for data, _, _ in contents or []:
        if data is None or data.tag is not None:
            continue
        entries = slot_entries(data)
        if SUMMARY_HEADER.get(entries[0], "magic") == SUMMARY_MAGIC:
            records += entries[1 : 1 + SUMMARY_HEADER.get(entries[0], "records")]
    return records


def fail_next_program(env, die=None, block=None):
    """Fails the lowest plane of the next stream program, on one die or superblock if given."""
    failed = []

    def listener(command, cycle):
        if failed or command.kind != DIE_PROGRAM or command.header["unit"] != UNIT_ALLOC:
            return
        header = command.header
        if (die is not None and command.die != die) or (block is not None and header["block"] != block):
            return
        env.nand.fail_program(command.die, header["planes"] & -header["planes"], block=header["block"], wl=header["page"] // 3)
        failed.append(command)

    env.channels.listeners["command"].append(listener)
    return failed, listener


async def failed_status(env, failed):
    await wait_for(
        env,
        lambda: failed and any(status.command is failed[0] and status.fields["result"] == DIE_PROGRAM_FAIL for _, status in env.status_cycles),
        "the failed program's status",
    )
    return next(cycle for cycle, status in env.status_cycles if status.command is failed[0])


def open_record_copies(env, sb, mask, stream, successor):
    """Summary slots of a superblock that hold a stream's OPEN records for its successor, in stream order."""
    copies = []
    for wl, die in stream_dwls(env.geometry, mask):
        positions = member_positions(die_planes(mask, die))
        for index in range(len(positions)):
            ppa = position_ppa(die, sb, wl, positions[-1 - index])
            outcome = env.nand.peek(ppa)
            if outcome.result != DIE_OK or outcome.data is None or outcome.data.tag is not None:
                break
            entries = slot_entries(outcome.data)
            header = entries[0]
            if SUMMARY_HEADER.get(header, "magic") != SUMMARY_MAGIC:
                break
            for word in entries[1 : 1 + SUMMARY_HEADER.get(header, "records")]:
                record = CONTROL_RECORD.unpack(word)
                if record.control and record.kind == CONTROL_OPEN and record.stream == stream and record.sb == successor:
                    copies.append((ppa, wl, die))
                    break
            if index + 1 >= SUMMARY_HEADER.get(header, "summaries"):
                break
    return copies


def may_read_unwritten(env, die, sb, wl, mask):
    """LBAs whose data sits in a die word line whose records mount cannot read may keep their older outcome."""
    lost = set()
    for position in member_positions(die_planes(mask, die)):
        content = env.nand.slot(position_ppa(die, sb, wl, position))
        if content is not None and content[0] is not None and content[0].tag is not None:
            lost.add(content[1])
    for lba in lost:
        version = env.model.current(lba)
        version.outcomes = frozenset(set(version.outcomes or version.read_outcomes()) | {(STATUS_UNWRITTEN, None)})
    return lost


def watch_protection(env):
    """Notes every erase of a die block that still holds data recorded at or after the newest root's S0."""
    violations = []

    def listener(command, cycle):
        if command.kind != DIE_ERASE or command.header["block"] < 2:
            return
        block = command.header["block"]
        root = newest_root(read_roots(env.nand, env.geometry))
        for (die, plane, sb, page), content in env.nand.pages.items():
            if die != command.die or sb != block or content.uncorrectable:
                continue
            for slot in content.slots:
                if slot is None or slot[0] is None or slot[0].tag is None or slot[1] == OOB_NONE:
                    continue
                oob_lba, oob_seq = slot[1], slot[2]
                if root is None or not seq_newer(root.s0, oob_seq):
                    violations.append(
                        f"cycle {cycle}: erase of die {die} block {block} with LBA {oob_lba:#x} recorded at {oob_seq:#x}, "
                        f"not below S0 of {root.describe() if root else 'no root'}"
                    )
                    return

    env.channels.listeners["command"].append(listener)
    return violations, listener


@cocotb.test()
async def trim_in_failed_word_line(dut):
    env = await formatted(dut, needs_checkpoint=False)
    target = 40
    await write_blocks(env, range(0, 96))
    await env.drain()
    await env.flush()

    await submit(env, OP_TRIM, target, 1)
    await env.drain()
    failed, listener = fail_next_program(env)
    flush = env.host.submit(OP_FLUSH, 0, 1)
    failed_at = await failed_status(env, failed)
    await wait_for(env, lambda: flush.completed is not None, "the flush behind the failed program")
    env.channels.listeners["command"].remove(listener)
    header = failed[0].header
    trims = [
        word
        for word in summary_records(failed[0].contents)
        if not MAP_RECORD.get(word, "control") and MAP_RECORD.get(word, "lba") == target and MAP_RECORD.get(word, "desired") == 0
    ]
    assert trims, f"the failed program of die {failed[0].die} block {header['block']} page {header['page']} holds no trim record of LBA {target}"
    env.log.info(
        f"trim of LBA {target} journaled in die {failed[0].die} word line {header['page'] // 3} of superblock {header['block']}, "
        f"program failed at cycle {failed_at}, flush completed at {flush.completed}"
    )
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def open_records_unreadable(dut):
    env = await formatted(dut, needs_checkpoint=False)
    first = await open_hot_superblock(env)
    mask = good_members(env.nand, env.geometry, first)
    lba = 0
    while (successor := stream_fields(await env.regs.read("STREAM_HOT"))["sb"]) == first:
        assert lba < 4096, f"the hot stream kept superblock {first} through {lba} writes"
        await submit(env, OP_WRITE, lba, 1)
        lba += 1
    later = list(range(6000, 6000 + 8 * env.geometry.dies))
    await write_blocks(env, later)
    await env.drain()
    await env.flush()
    await env.power_cut()

    copies = open_record_copies(env, first, mask, 0, successor)
    assert copies, f"no readable summary of superblock {first} holds the hot stream's OPEN records for superblock {successor}"
    ppa, wl, die = copies[0]
    env.nand.inject_uncorrectable(ppa)
    lost = may_read_unwritten(env, die, first, wl, mask)
    env.log.info(
        f"hot stream moved from superblock {first} to {successor} after {lba} writes; OPEN records in {len(copies)} summaries, "
        f"the first (die {die} word line {wl}) made uncorrectable, {len(lost)} LBAs there may read unwritten"
    )
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def retired_die_in_checkpoint(dut):
    env = await formatted(dut)
    geometry = env.geometry
    line = geometry.dies * (12 * geometry.planes - 1)
    await write_blocks(env, range(0, line))
    await env.drain()
    await env.flush()
    hot = await open_hot_superblock(env)
    root_seq = await env.regs.read("ROOT_SEQ")
    await env.regs.write("CONTROL", CONTROL_CHECKPOINT)

    # flushed data numbered after S0 on every die, then a retirement on die 1 while the checkpoint runs
    await write_blocks(env, range(1000, 1000 + line))
    await env.drain()
    await env.flush()
    failed, listener = fail_next_program(env, die=1, block=hot)
    await write_blocks(env, range(2000, 2000 + line))
    await env.drain()
    await env.flush()
    failed_at = await failed_status(env, failed)
    env.channels.listeners["command"].remove(listener)
    await env.wait_register("CONTROL", lambda value: not value & CONTROL_CHECKPOINT, CHECKPOINT_CYCLES, "the checkpoint request to end")
    await env.wait_register("STATUS", lambda value: not value & status_bit("CHECKPOINTING"), CHECKPOINT_CYCLES, "CHECKPOINTING to drop")
    root = newest_root(read_roots(env.nand, env.geometry))
    assert root is not None and root.root_seq > root_seq, f"the checkpoint committed no root (ROOT_SEQ {await env.regs.read('ROOT_SEQ')})"
    roots = checkpoint_programs(env, env.format_cycle + 1, image=False)
    last_root = max((command.arrival for command in roots), default=None)
    position = root.streams[0]
    env.log.info(
        f"die 1 of superblock {hot} failed at word line {failed[0].header['page'] // 3} (status at cycle {failed_at}), "
        f"last root program arrived at {last_root}; {root.describe()} has hot position superblock {position.sb} word line "
        f"{position.wl} with die 1 planes {die_planes(position.mask, 1):#x}"
    )
    await write_blocks(env, range(3000, 3016))
    await env.drain()
    await env.flush()
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


@cocotb.test()
async def mount_pad_no_room(dut):
    env = await formatted(dut, needs_checkpoint=False)
    wls = env.geometry.wls
    first = await open_hot_superblock(env)
    seen = []

    def last_word_lines(command, cycle):
        if command.kind == DIE_PROGRAM and command.header["unit"] == UNIT_ALLOC and command.header["block"] == first:
            seen.append(command.header["page"] // 3)

    env.channels.listeners["command"].append(last_word_lines)
    lba = 0
    while max(seen, default=-1) < wls - 3:
        assert lba < 2 * env.geometry.capacity, f"no program reached word line {wls - 3} of superblock {first} in {lba} writes"
        await submit(env, OP_WRITE, lba, 1)
        lba += 1
    env.channels.listeners["command"].remove(last_word_lines)
    await write_blocks(env, range(lba, lba + 8))
    await env.drain()
    await env.flush()
    written = max((program.wl for program in env.channels.programs if program.block == first and program.unit == UNIT_ALLOC), default=-1)
    assert written + 2 > wls - 2, f"highest word line programmed in superblock {first} is {written}, so a mount pad would fit"
    env.log.info(f"hot stream at word line {written} of superblock {first} after {lba + 8} writes, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env)

    # the stream goes on in a fresh superblock, which the next mount must reach
    resumes = newest_root(read_roots(env.nand, env.geometry)).resumes[0]
    since = env.cycle
    await write_blocks(env, range(5000, 5064))
    await env.drain()
    await env.flush()
    blocks = sorted({program.block for program in env.channels.programs if program.cycle >= since and program.unit == UNIT_ALLOC and program.handles})
    problems = []
    if not resumes or resumes[-1].sb == first or resumes[-1].wl != 0:
        problems.append(f"the mount root's hot resume positions {resumes} do not name word line 0 of a fresh superblock")
    elif blocks != [resumes[-1].sb]:
        problems.append(f"writes after the mount went to superblocks {blocks}, not to the resume superblock {resumes[-1].sb}")
    report(env, problems, "a mount with no room for the pad")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


def highest_written(env, sb):
    """Highest word line programmed on any die of a superblock since its last erase, -1 if none."""
    erased = max((cycle for cycle, die, planes, block, unit, failed in env.channels.erases if block == sb), default=-1)
    return max((program.wl for program in env.channels.programs if program.block == sb and program.cycle > erased), default=-1)


@cocotb.test()
async def ninth_resume_position(dut):
    """Each round fills the hot stream's superblock to word line W-3, so that the mount after the cut has
    no room for its pad there. By the design specification (Resume), a mount adds a resume position
    for a stream that continues in a fresh superblock and for no other, and the mount that would need
    a ninth takes a checkpoint instead, whose root holds none. The idle streams take the same rule."""
    thresholds = {"CHECKPOINT_OPENS": 0}
    env = await formatted(dut, thresholds, needs_checkpoint=False)
    wls = env.geometry.wls
    root = newest_root(read_roots(env.nand, env.geometry))
    current = [position.sb for position in root.streams]
    lba = 0
    started = []

    def hot_word_lines(command, cycle):
        if command.kind == DIE_PROGRAM and command.header["unit"] == UNIT_ALLOC and command.header["block"] == current[0]:
            started.append(command.header["page"] // 3)

    env.channels.listeners["command"].append(hot_word_lines)
    for round_number in range(1, RESUME_POSITIONS + 2):
        # programs are watched as they are sent, because the stream runs ahead of the programs that complete
        hot = current[0]
        started.clear()
        first = lba
        while max(started, default=-1) < wls - 3:
            assert lba - first < 2 * env.geometry.capacity, f"no program reached word line {wls - 3} of superblock {hot} in {lba - first} writes"
            await submit(env, OP_WRITE, lba % env.geometry.lbas, 1)
            lba += 1
        await write_blocks(env, [(lba + offset) % env.geometry.lbas for offset in range(8)])
        lba += 8
        await env.drain()
        await env.flush()
        assert highest_written(env, hot) == wls - 3, f"the hot stream wrote up to word line {highest_written(env, hot)} of superblock {hot}, not {wls - 3}"

        before = newest_root(read_roots(env.nand, env.geometry))
        moves = [highest_written(env, sb) + 2 > wls - 2 for sb in current]
        ninth = any(moved and len(positions) == RESUME_POSITIONS for moved, positions in zip(moves, before.resumes))
        await env.power_cut()
        await mount_and_check(env, thresholds)
        after = newest_root(read_roots(env.nand, env.geometry))
        counts = [len(positions) for positions in after.resumes]
        env.log.info(f"mount {round_number}: {after.describe()}, streams moving to a fresh superblock {moves}, resume positions per stream {counts}")

        problems = []
        if ninth:
            if not seq_newer(after.s0, before.s0):
                problems.append(f"mount {round_number} needed a ninth resume position and left S0 at {after.s0:#x}, so it took no checkpoint")
            if any(counts):
                problems.append(f"the checkpoint taken by mount {round_number} holds {counts} resume positions per stream")
            report(env, problems, f"mount {round_number}")
            break
        if after.s0 != before.s0:
            problems.append(f"mount {round_number} root has S0 {after.s0:#x}, not the {before.s0:#x} of the root it mounted from")
        for stream, (moved, kept, positions) in enumerate(zip(moves, before.resumes, after.resumes)):
            if positions[: len(kept)] != kept:
                problems.append(f"mount {round_number} root changed the resume positions {kept} of stream {stream} to {positions}")
            added = positions[len(kept):]
            if len(added) != int(moved):
                problems.append(f"mount {round_number} root added {len(added)} resume positions for stream {stream}, whose superblock {current[stream]} {'has' if not moved else 'lacks'} room for a mount pad")
            elif moved:
                if added[0].sb == current[stream] or (added[0].wl, added[0].die) != (0, 0):
                    problems.append(f"mount {round_number} root gives stream {stream} the resume position {added[0]}, not word line 0 of a fresh superblock")
                current[stream] = added[0].sb
        report(env, problems, f"mount {round_number}")
    else:
        raise AssertionError(f"no stream needed a ninth resume position in {RESUME_POSITIONS + 1} mounts")
    env.channels.listeners["command"].remove(hot_word_lines)
    await env.finish()


@cocotb.test()
async def gc_empties_new_superblock(dut):
    # superblocks 18 and up are bad in every block, so that format leaves 16 in the pool and they are reused soon
    thresholds = {"CHECKPOINT_OPENS": 0, "RESERVE": 2, "GC_START": 6, "GC_STOP": 8}
    env = await formatted(dut, thresholds, needs_checkpoint=False, bad_superblocks=range(18, GEOMETRY.sbs))
    violations, listener = watch_protection(env)
    span = 768
    for command in range(12 * span // 4):
        await submit(env, OP_WRITE, 4 * command % span, 4)
        if command % 100 == 99:
            await submit(env, OP_FLUSH, 0, 1)
        if violations:
            break
    await env.drain()
    await env.flush()
    env.channels.listeners["command"].remove(listener)
    walked = sorted({command.header["block"] for command in env.channels.die_commands if command.header["unit"] == UNIT_GC})
    reopened = sum(1 for cycle, die, planes, block, unit, failed in env.channels.erases if unit == UNIT_ALLOC) // env.geometry.dies
    env.log.info(
        f"GC read superblocks {walked}; about {reopened} stream opens, {len(read_roots(env.nand, env.geometry))} roots on the media, "
        f"cut at {env.cycle}"
    )
    report(env, violations, "writes with GC running")
    await env.power_cut()

    # the pool stands at GC_START after mount, so GC runs again before the end reads
    await mount_and_check(env, thresholds)
    await env.finish()


@cocotb.test()
async def torn_root_middle_page(dut):
    thresholds = {"CHECKPOINT_OPENS": 0}
    env = await formatted(dut, thresholds)
    await write_blocks(env, range(0, 200))
    await env.drain()
    await env.flush()
    root_seq = await env.regs.read("ROOT_SEQ")
    target = expected_location(env.geometry, root_seq + 1)
    block, wl, die = target

    # the root program runs its array time, and the cut leaves only the middle page of plane 0
    since = env.cycle
    await env.regs.write("CONTROL", CONTROL_CHECKPOINT)
    await wait_for(env, lambda: checkpoint_programs(env, since, image=False), "the root program", timeout=CHECKPOINT_CYCLES)
    program = checkpoint_programs(env, since, image=False)[0]
    assert (program.header["block"], program.header["page"] // 3, program.die) == target, (
        f"root {root_seq + 1} went to root superblock {program.header['block']} word line {program.header['page'] // 3} "
        f"die {program.die}, not to {target}"
    )
    state = env.channels.die_state[die]
    await wait_for(env, lambda: state.long is not None and state.long.command is program and state.long.phase == "array", "the root program's array time")
    await env.cycles(PROGRAM_CYCLES // 4)
    assert not program.applied, "the root program finished before the cut meant for it"
    for level, result in enumerate((DIE_ERASED, DIE_OK, DIE_ERASED)):
        env.nand.choose_tear(die, 0, block, 3 * wl + level, result)
    await env.power_cut()
    assert env.nand.peek(root_ppa(block, wl, die)).result == DIE_ERASED, "the torn root slot does not read erased"
    assert newest_seq(env) == root_seq, f"newest readable root is {newest_seq(env)} after a cut in root {root_seq + 1}"

    # any program of the torn die word line would meet a programmed middle page
    def torn_word_line(command, cycle):
        header = command.header
        if command.kind == DIE_PROGRAM and (header["block"], header["page"] // 3, command.die) == target:
            raise AssertionError(
                f"cycle {cycle}: program of root superblock {block} word line {wl} die {die}, whose middle page on plane 0 "
                f"holds a torn root's padding"
            )

    env.channels.listeners["command"].append(torn_word_line)
    await mount_and_check(env, thresholds)
    env.channels.listeners["command"].remove(torn_word_line)
    root = newest_root(read_roots(env.nand, env.geometry))
    following = expected_location(env.geometry, root_seq + 2)
    assert root.location == following, f"mount {root.describe()}, expected at the die word line after the torn one {following}"
    await env.finish()


async def mount_failed(env, thresholds=None, timeout=MOUNT_CYCLES):
    """Requests a mount that is expected to fail. Returns whether the request ended within timeout
    cycles, then STATUS, INT_STATUS and FATAL_CAUSE."""
    await env.program_layout(thresholds)
    await env.regs.write("INT_STATUS", 0xFFFF)
    await env.regs.write("CONTROL", CONTROL_MOUNT)
    start = env.cycle
    while await env.regs.read("CONTROL") & CONTROL_MOUNT and env.cycle - start < timeout:
        await env.cycles(64)
    ended = not await env.regs.read("CONTROL") & CONTROL_MOUNT
    return ended, await env.regs.read("STATUS"), await env.regs.read("INT_STATUS"), await env.regs.read("FATAL_CAUSE")


async def mount_read_error(dut, target):
    env = await formatted(dut, needs_checkpoint=False)
    traffic = Traffic(env)
    await env.cycles(10_000)
    await traffic.stop()
    await env.drain()
    await env.flush()
    await env.power_cut()

    # the first mount read of the target gets SLVERR and noise on one beat
    sort_low = env.layout.SORT_BASE
    sort_high = sort_low + 4096 * env.layout.SORT_SIZE
    summary = env.layout.SCRATCH_BASE + SCRATCH_MOUNT_SUMMARY
    failed = []

    def inject(address, beats, arid):
        if failed or arid >> 2 != MOUNT_ID_PREFIX:
            return
        if target == "sort entry" and beats == 1 and sort_low <= address < sort_high:
            beat = address
        elif target == "summary records" and summary < address < summary + 4096:
            beat = address + BEAT_BYTES * (beats - 1)
        else:
            return
        env.dram.inject_error(False, beat, beat + BEAT_BYTES, AxiResp.SLVERR, noise=True)
        failed.append(beat)
        env.log.info(f"{target} beat at {beat:#x} (ID {arid:#04x}, burst of {beats} at {address:#x}) gets SLVERR at cycle {env.cycle}")

    env.dram.read_listeners.append(inject)
    ended, status, interrupts, cause = await mount_failed(env)
    env.dram.read_listeners.remove(inject)
    assert failed, f"mount made no read of a {target}"
    problems = []
    if not ended:
        problems.append(f"mount still running {MOUNT_CYCLES} cycles after its request, past an error response on a {target} read")
    elif status & status_bit("MOUNTED"):
        problems.append(f"mount reported mounted after an error response on a {target} read")
    if not interrupts & int_bit("MOUNT_FAIL"):
        problems.append(f"INT_STATUS {interrupts:#06x} lacks MOUNT_FAIL")
    if cause != FATAL_CHECKPOINT_READ:
        problems.append(f"FATAL_CAUSE reads {cause}, not {FATAL_CHECKPOINT_READ} (checkpoint read)")
    report(env, problems, f"a mount with a failed {target} read")


@cocotb.test()
async def mount_sort_read_error(dut):
    await mount_read_error(dut, "sort entry")


@cocotb.test()
async def mount_summary_read_error(dut):
    await mount_read_error(dut, "summary records")


@cocotb.test()
async def mount_pad_bad_planes(dut):
    bad = [(0, 0, block) for block in range(2, 5)] + [(1, 1, block) for block in range(5, 14)]
    env = await formatted(dut, bad_blocks=bad)
    wls = env.geometry.wls
    cold = newest_root(read_roots(env.nand, env.geometry)).streams[1].sb
    started = []

    def cold_word_lines(command, cycle):
        if command.kind == DIE_PROGRAM and command.header["unit"] == UNIT_ALLOC and command.header["block"] == cold:
            started.append(command.header["page"] // 3)

    # cold writes up to word line W-3, so the cold stream has no room for a pad
    env.channels.listeners["command"].append(cold_word_lines)
    lba = 0
    while max(started, default=-1) < wls - 3:
        assert lba < 2 * env.geometry.capacity, f"no program reached word line {wls - 3} of superblock {cold} in {lba} writes"
        await submit(env, OP_WRITE, lba, 1, cold=True)
        lba += 1
    env.channels.listeners["command"].remove(cold_word_lines)
    await write_blocks(env, range(lba, lba + 8), cold=True)
    await write_blocks(env, range(4096, 4112))
    await env.drain()
    await env.flush()
    written = highest_written(env, cold)
    assert written == wls - 3, f"the cold stream wrote up to word line {written} of superblock {cold}, not {wls - 3}"
    env.log.info(f"cold stream at word line {written} of superblock {cold} after {lba + 8} writes, cut at {env.cycle}")
    await env.power_cut()
    await mount_and_check(env)
    await env.finish()


def fail_pad_listener(env, retired, failed):
    """Fails the first mount pad program on its lowest plane, unless that block is already retired."""

    def listener(command, cycle):
        header = command.header
        if failed or command.kind != DIE_PROGRAM or header["unit"] != UNIT_MOUNT:
            return
        plane = (header["planes"] & -header["planes"]).bit_length() - 1
        if any((command.die, plane, header["block"]) == place[:3] for place in retired):
            return
        env.nand.fail_program(command.die, 1 << plane, block=header["block"], wl=header["page"] // 3)
        failed.append((command.die, plane, header["block"], header["page"] // 3))

    return listener


def guard_retired(env, retired):
    """Fails the case at any program of a block in retired, given as (die, plane, block, word line)."""

    def listener(command, cycle):
        header = command.header
        if command.kind != DIE_PROGRAM:
            return
        for die, plane, block, wl in retired:
            if command.die == die and header["block"] == block and header["planes"] >> plane & 1:
                raise AssertionError(
                    f"cycle {cycle}: program of die {die} plane {plane} block {block} word line {header['page'] // 3} "
                    f"by unit {header['unit']}, whose mount pad failed at word line {wl}"
                )

    env.channels.listeners["command"].append(listener)
    return listener


@cocotb.test()
async def mount_pad_program_fail(dut):
    env = await formatted(dut)
    await write_blocks(env, range(0, 64))
    await env.drain()
    await env.flush()
    await env.power_cut()

    # the first mount pad fails on its lowest plane
    failed = []
    listener = fail_pad_listener(env, [], failed)
    env.channels.listeners["command"].append(listener)
    ended, status, interrupts, cause = await mount_failed(env)
    env.channels.listeners["command"].remove(listener)
    assert failed, "mount programmed no pad"
    die, plane, block, wl = failed[0]
    assert ended and not status & status_bit("MOUNTED") and cause == FATAL_NO_OPEN_PLACE, (
        f"a mount whose pad failed ended with STATUS {status:#x} and FATAL_CAUSE {cause}, not unmounted with {FATAL_NO_OPEN_PLACE}"
    )
    env.log.info(f"mount pad at die {die} plane {plane} block {block} word line {wl} failed")

    # the failed block is retired, so no later program may reach it
    guard = guard_retired(env, failed)
    await mount_and_check(env)
    await env.finish()
    env.channels.listeners["command"].remove(guard)


async def failed_pads(dut, failures, reset):
    """After a cut, failures mounts each fail at a mount pad in another place, and a mount with no
    failure follows, after a reset if asked. No later program may reach a block whose pad failed."""
    env = await formatted(dut)
    await write_blocks(env, range(0, 64))
    await env.drain()
    await env.flush()
    await env.power_cut()

    retired = []
    guard = guard_retired(env, retired)
    for attempt in range(failures):
        failed = []
        listener = fail_pad_listener(env, retired, failed)
        env.channels.listeners["command"].append(listener)
        ended, status, interrupts, cause = await mount_failed(env)
        env.channels.listeners["command"].remove(listener)
        assert failed, f"mount {attempt + 1} programmed no pad outside the retired blocks"
        assert ended and not status & status_bit("MOUNTED") and interrupts & int_bit("MOUNT_FAIL") and cause == FATAL_NO_OPEN_PLACE, (
            f"a mount whose pad failed ended with STATUS {status:#x}, INT_STATUS {interrupts:#06x} and FATAL_CAUSE {cause}, "
            f"not unmounted with MOUNT_FAIL and {FATAL_NO_OPEN_PLACE}"
        )
        retired += failed
        die, plane, block, wl = failed[0]
        env.log.info(f"mount {attempt + 1}: pad at die {die} plane {plane} block {block} word line {wl} failed")
    if reset:
        await env.reset()
    await mount_and_check(env)

    # hot and cold writes reach the resumed superblocks
    await write_blocks(env, range(64, 256))
    await write_blocks(env, range(4096, 4160), cold=True)
    await env.drain()
    await env.flush()
    await env.finish()
    env.channels.listeners["command"].remove(guard)


@cocotb.test()
async def mount_pad_fail_reset(dut):
    await failed_pads(dut, failures=1, reset=True)


@cocotb.test()
async def mount_pads_fail_twice(dut):
    await failed_pads(dut, failures=2, reset=False)


@cocotb.test()
async def mount_pads_fail_twice_reset(dut):
    await failed_pads(dut, failures=2, reset=True)


def lbas_held(env, sb):
    """LBAs whose data a superblock holds, in order."""
    lbas = set()
    for (die, plane, block, page), content in env.nand.pages.items():
        if block != sb or content.uncorrectable:
            continue
        for slot in content.slots:
            if slot is not None and slot[0] is not None and slot[0].tag is not None and slot[1] != OOB_NONE:
                lbas.add(slot[1])
    return sorted(lbas)


async def trim_all(env, lbas):
    runs = []
    for lba in lbas:
        if runs and runs[-1][0] + runs[-1][1] == lba:
            runs[-1][1] += 1
        else:
            runs.append([lba, 1])
    for lba, count in runs:
        await submit(env, OP_TRIM, lba, count)


@cocotb.test()
async def reused_superblock_after_trim(dut):
    # superblocks 2 to 14 keep die 0 alone and the rest are bad, so every data superblock has one member die
    geometry = GEOMETRY
    bad = [(die, plane, block) for block in range(2, 15) for die in range(1, geometry.dies) for plane in range(geometry.planes)]
    thresholds = {"CHECKPOINT_OPENS": 0, "ERASE_GATE_TIMEOUT": 2_000}
    env = await formatted(dut, thresholds, bad_superblocks=range(15, geometry.sbs), bad_blocks=bad)
    thresholds.update(GC_START=4, GC_STOP=5)
    await env.regs.write("GC_START", thresholds["GC_START"])
    await env.regs.write("GC_STOP", thresholds["GC_STOP"])
    streams = newest_root(read_roots(env.nand, env.geometry)).streams

    # hot writes through superblocks A and B into C, then 32 LBAs more. One write at a time, so that
    # the stream registers follow the writes closely.
    hot = [streams[0].sb]
    lba = 0x100
    while len(hot) < 3:
        assert lba < 0x100 + 2 * env.geometry.capacity, f"the hot stream kept superblocks {hot} through {lba - 0x100} LBAs"
        await submit(env, OP_WRITE, lba, 4, limit=1)
        lba += 4
        fields = stream_fields(await env.regs.read("STREAM_HOT"))
        if fields["open"] and fields["sb"] != hot[-1]:
            hot.append(fields["sb"])
    for offset in range(0, 32, 4):
        await submit(env, OP_WRITE, lba + offset, 4, limit=1)
    await env.drain()
    await env.flush()
    middle, last = hot[1:]
    held = lbas_held(env, last)
    assert held, f"superblock {last}, where the hot stream went after {middle}, holds no data"
    env.log.info(f"hot stream through superblocks {hot}, LBAs {held[0]:#x} to {held[-1]:#x} in superblock {last}")

    # B empties and, unprotected, may go back to the pool
    trimmed = lbas_held(env, middle)
    await trim_all(env, trimmed)
    await env.drain()
    await env.flush()
    since = env.cycle

    # cold writes, each full superblock trimmed, until the cold stream erases B as its successor
    cold = [streams[1].sb]
    lba = 0x1000
    while not arrivals(env, since, UNIT_ALLOC, DIE_ERASE, block=middle) and len(cold) <= COLD_SUPERBLOCKS:
        await submit(env, OP_WRITE, lba, 4, cold=True, limit=1)
        lba += 4
        fields = stream_fields(await env.regs.read("STREAM_COLD"))
        if fields["open"] and fields["sb"] != cold[-1]:
            cold.append(fields["sb"])
            await env.drain()
            await env.flush()
            await trim_all(env, lbas_held(env, cold[-2]))
    await env.drain()
    await env.flush()
    reopened = bool(arrivals(env, since, UNIT_ALLOC, DIE_ERASE, block=middle))
    env.log.info(
        f"{len(trimmed)} LBAs of superblock {middle} trimmed, cold stream through superblocks {cold}, superblock {middle} "
        f"{'reopened' if reopened else 'not reopened'}, CHECKPOINT_SEQ {await env.regs.read('CHECKPOINT_SEQ')}, cut at {env.cycle}"
    )
    await env.power_cut()
    await mount_and_check(env, thresholds)
    await env.finish()


# full size


@cocotb.test()
async def full_size_cut(dut):
    env = await formatted(dut, needs_checkpoint=False)
    dies = env.geometry.dies
    lbas = list(range(0, 47 * dies, 1))
    await write_blocks(env, lbas)
    await env.drain()
    await env.flush()
    since = env.cycle
    more = list(range(1_000_000, 1_000_000 + 23 * dies))
    await write_blocks(env, more)
    await wait_for(env, lambda: arrivals(env, since, UNIT_ALLOC), "a program of the second batch", timeout=2_000_000)
    await cut_within(env, arrivals(env, since, UNIT_ALLOC)[0], PROGRAM_CYCLES)
    problems = await env.mount_checked(timeout=FULL_MOUNT_CYCLES, scaled=False)
    problems += await env.check_by_reads(lbas + more)
    report(env, problems, "a mount at full size")
    await env.finish(lbas=lbas + more)


SMALL_CASES = [
    (case, seed)
    for case in cocotb_cases(__file__)
    if case not in FULL_CASES
    for seed in (RANDOM_SEEDS if case == "random_cuts" else (1,))
]


@pytest.mark.parametrize("case,seed", SMALL_CASES)
def test_top_cut(case, seed):
    run_top("test_top_cut", "cut", GEOMETRY, testcase=case, seeds=(seed,))


@pytest.mark.parametrize("case", FULL_CASES)
def test_top_cut_full(case):
    run_top("test_top_cut", "cut_full", FULL, testcase=case)
