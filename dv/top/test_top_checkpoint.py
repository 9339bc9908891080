import pytest
import cocotb

from tb.env import (
    FAILED_PAD_LIST,
    MOUNT_PAGE_CYCLES,
    MOUNT_RECORD_CYCLES,
    SB_INFO_BUSY,
    SB_INFO_POLLS,
    SB_INFO_STATE_LOW,
    SB_STATES,
    Environment,
)
from tb.formats import DIE_ERASE, DIE_PROGRAM, OP_READ, OP_WRITE, UNIT_ALLOC, UNIT_CKPT
from tb.model import (
    ROOT_SUPERBLOCKS,
    STREAM_NAMES,
    Geometry,
    checkpoint_pages,
    expected_mount_reads,
    format_superblocks,
)
from tb.regs import CONTROL_FORMAT, CONTROL_MOUNT, CONTROL_PRECLEARED, int_bit, status_bit, stream_fields
from tb.roots import (
    check_image,
    check_root,
    checkpoint_programs,
    committed_root,
    expected_location,
    newest_root,
    note_request,
    read_roots,
    run_checkpoint,
    stream_dwls,
)
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)

# a small checkpoint takes an erase, two image programs, the barrier and a root program
CHECKPOINT_CYCLES = 200_000
FORMAT_CYCLES = 200_000
GATE_CYCLES = 100_000
MOUNT_CYCLES = 400_000
# DRAM and register work of a format besides its erases
FORMAT_OVERHEAD_CYCLES = 30_000
ALL_INTERRUPTS = 0xFFFF
FATAL_NO_OPEN_PLACE = 1
FATAL_NO_SUPERBLOCK = 2
LOW_THRESHOLDS = {"RESERVE": 2, "GC_START": 4, "GC_STOP": 6, "SEQ_SPAN_MARK": 1_500, "CHECKPOINT_OPENS": 0}


async def formatted(dut, thresholds=None, bad=()):
    env = Environment(dut)
    await env.start()
    await env.reset()
    for die, plane, block in bad:
        env.nand.add_factory_bad(die, plane, block)
    request = await note_request(env)
    await env.format(thresholds)
    assert read_roots(env.nand, env.geometry), f"format reported mounted with no readable root in either root superblock (ROOT_SEQ {env.root_seq_seen})"
    return env, request


async def write_blocks(env, lbas, cold=False):
    for lba in lbas:
        while len(env.host.in_flight) + len(env.host.queue) >= 32:
            await env.cycles(1)
        env.host.submit(OP_WRITE, lba, 1, cold=cold)


async def sb_state(env, sb):
    await env.regs.write("SB_SELECT", sb)
    for _ in range(SB_INFO_POLLS):
        value = await env.regs.read("SB_INFO")
        if not value >> SB_INFO_BUSY & 1:
            return SB_STATES[value >> SB_INFO_STATE_LOW & 7]
    raise AssertionError(f"SB_INFO stayed busy for {SB_INFO_POLLS} reads after SB_SELECT {sb}")


def report(env, problems, what):
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} problems with {what}, first: {problems[0]}"


async def check_registers(env, root):
    problems = []
    for name, value in (("ROOT_SEQ", root.root_seq), ("CHECKPOINT_SEQ", root.s0)):
        got = await env.regs.read(name)
        if got != value:
            problems.append(f"{name} reads {got:#x} after {root.describe()}")
    status = await env.regs.read("STATUS")
    next_block = expected_location(env.geometry, root.root_seq + 1)[0]
    if bool(status & status_bit("ROOT_SB")) != bool(next_block):
        problems.append(f"STATUS.ROOT_SB reads {int(bool(status & status_bit('ROOT_SB')))}, root {root.root_seq + 1} goes to root superblock {next_block}")
    if status & status_bit("CHECKPOINTING"):
        problems.append("STATUS.CHECKPOINTING still set after the root committed")
    return problems


async def format_case(dut, bad, first_die, excluded):
    env, request = await formatted(dut, bad=bad)
    roots = read_roots(env.nand, env.geometry)
    assert len(roots) == 1, f"format wrote {len(roots)} roots: {[root.describe() for root in roots]}"
    (root,) = roots
    env.log.info(f"format wrote {root.describe()}")
    assert root.location == (0, 0, first_die), f"{root.describe()}: the first root goes to word line 0 of die {first_die} in root superblock 0"
    problems = check_root(env, root, request, env.cycle, fresh=True, excluded=excluded)
    problems += check_image(env, root, request, fresh=True)[1]
    problems += await check_registers(env, root)
    if await env.regs.read("NEXT_SEQ") != 1:
        problems.append("NEXT_SEQ after format is not 1")
    for stream, name in enumerate(("STREAM_HOT", "STREAM_COLD", "STREAM_GC")):
        fields = stream_fields(await env.regs.read(name))
        position = root.streams[stream]
        if position is None:
            continue
        if not fields["open"] or fields["sb"] != position.sb:
            problems.append(f"{name} names superblock {fields['sb']}, the format root gives {position.sb}")
        if (position.wl, position.die) != stream_dwls(env.geometry, position.mask)[0]:
            problems.append(f"format root gives the {name} stream word line {position.wl} die {position.die}, not its first die word line")
    for position in root.checkpoint:
        state = await sb_state(env, position.sb)
        if state != "CHECKPOINT":
            problems.append(f"checkpoint superblock {position.sb} of the format root reads state {state}")
    pages = checkpoint_pages(env.geometry, fresh=True)
    if len(checkpoint_programs(env, env.format_cycle)) != -(-pages // (3 * env.geometry.planes)):
        problems.append(f"the fresh image of {pages} pages took {len(checkpoint_programs(env, env.format_cycle))} programs")
    report(env, problems, "the format root")
    await env.finish()


@cocotb.test()
async def format_root(dut):
    await format_case(dut, bad=(), first_die=0, excluded=(0, 0))


@cocotb.test()
async def format_root_excluded_die(dut):
    # plane 0 of die 0 is bad in root superblock 0, so that die is excluded there
    await format_case(dut, bad=[(0, 0, 0)], first_die=1, excluded=(0b1, 0))


async def format_at_reserve(dut, reserve, gc_start, gc_stop):
    env = Environment(dut)
    await env.start()
    await env.reset()
    thresholds = {"GC_STOP": gc_stop, "GC_START": gc_start, "RESERVE": reserve, "SEQ_SPAN_MARK": 1_500, "CHECKPOINT_OPENS": 0}
    await env.format(thresholds, FORMAT_CYCLES, precleared=True)
    geometry = env.geometry
    pool = geometry.sbs - ROOT_SUPERBLOCKS - format_superblocks(geometry)
    assert pool <= reserve, f"format leaves {pool} superblocks in the pool, above RESERVE {reserve}"

    problems = []
    interrupts = await env.regs.read("INT_STATUS")
    if not interrupts & int_bit("MOUNT_DONE") or interrupts & int_bit("MOUNT_FAIL"):
        problems.append(f"INT_STATUS {interrupts:#06x} after format, not MOUNT_DONE without MOUNT_FAIL")
    if not interrupts & int_bit("FREE_LOW"):
        problems.append(f"INT_STATUS {interrupts:#06x} lacks FREE_LOW with {pool} superblocks left by format and RESERVE {reserve}")
    free = await env.regs.read("FREE_POOL")
    if free != pool:
        problems.append(f"FREE_POOL reads {free} after format, expected {pool}")
    if not read_roots(env.nand, env.geometry):
        problems.append("format reported mounted with no readable root")
    report(env, problems, f"format at RESERVE {reserve}")

    # The pool stays at or below RESERVE, so GC stays active and the checkpoint that it asks for
    # waits at the reserve. The end checks wait for both to stop, so the case reads back its own
    # writes instead, and no superblock may leave or join the pool meanwhile.
    lbas = list(range(0, 32)) + list(range(4096, 4112))
    await write_blocks(env, lbas[:32])
    await write_blocks(env, lbas[32:], cold=True)
    await env.drain()
    await env.flush()
    await env.read_back(lbas)
    problems = await env.settle()
    free = await env.regs.read("FREE_POOL")
    if free != pool:
        problems.append(f"FREE_POOL reads {free} after the traffic, {pool} after format")
    report(env, problems, f"traffic at RESERVE {reserve}")


@cocotb.test()
async def format_high_reserve(dut):
    await format_at_reserve(dut, reserve=26, gc_start=28, gc_stop=30)


@cocotb.test()
async def format_highest_reserve(dut):
    sbs = GEOMETRY.sbs
    await format_at_reserve(dut, reserve=sbs - 5, gc_start=sbs - 3, gc_stop=sbs - 2)


def mark_bad_superblocks(env, superblocks):
    for sb in superblocks:
        for die in range(env.geometry.dies):
            for plane in range(env.geometry.planes):
                env.nand.add_factory_bad(die, plane, sb)


async def check_failed_start(env, what, cause):
    """Registers, interrupt and host port of a format or mount that gave up (interface specification,
    Control and status, Interrupts and Reset)."""
    problems = []
    status = await env.regs.read("STATUS")
    for name in ("MOUNTED", "FORMATTING", "MOUNTING", "CHECKPOINTING"):
        if status & status_bit(name):
            problems.append(f"STATUS {status:#x} has {name} after {what} gave up")
    interrupts = await env.regs.read("INT_STATUS")
    if not interrupts & int_bit("MOUNT_FAIL") or interrupts & int_bit("MOUNT_DONE"):
        problems.append(f"INT_STATUS {interrupts:#06x} after {what}, not MOUNT_FAIL without MOUNT_DONE")
    if interrupts & int_bit("FREE_LOW"):
        problems.append(f"INT_STATUS {interrupts:#06x} has FREE_LOW, which is raised only once the block is mounted")
    if interrupts & int_bit("COMMAND_ERROR"):
        problems.append(f"INT_STATUS {interrupts:#06x} has COMMAND_ERROR, so the request was refused")
    fatal = await env.regs.read("FATAL_CAUSE")
    if fatal != cause:
        problems.append(f"FATAL_CAUSE reads {fatal} after {what}, expected {cause}")
    await env.cycles(2)
    if env.value("o_irq") != 1:
        problems.append("o_irq low with MOUNT_FAIL set and enabled")

    # the host model expects NOT_READY while the block is unmounted
    env.host.submit(OP_READ, 0, 1)
    await env.drain(FORMAT_OVERHEAD_CYCLES)
    return problems


async def failed_format(env, thresholds, cause):
    """Format with PRECLEARED that must end with MOUNT_FAIL. Before a request can find the pool empty,
    format reads the bad-block table, erases both root superblocks and opens at most one superblock
    per stream, so the bound takes an erase per die for each of them, one after another."""
    env.clear_regions()
    env.write_bad_blocks()
    env.dram.write(env.layout.SCRATCH_BASE + FAILED_PAD_LIST, bytes(16))
    await env.program_layout(thresholds)
    await env.regs.write("INT_STATUS", ALL_INTERRUPTS)
    await env.regs.write("INT_ENABLE", int_bit("MOUNT_FAIL"))
    erases = (ROOT_SUPERBLOCKS + len(STREAM_NAMES)) * env.geometry.dies
    bound = erases * env.channels.timing.erase + FORMAT_OVERHEAD_CYCLES
    start = env.cycle
    await env.regs.write("CONTROL", CONTROL_FORMAT | CONTROL_PRECLEARED)
    await env.wait_register("CONTROL", lambda value: not value & CONTROL_FORMAT, bound, f"format to end within {bound} cycles")
    env.log.info(f"format ended after {env.cycle - start} cycles, bound {bound}")
    return await check_failed_start(env, "format", cause)


async def format_short_of_superblocks(dut, good):
    """Every block of superblocks 2 to NUM_SBS - good - 1 is bad, so format leaves them in QUARANTINE and
    the pool holds the last good superblocks alone (design specification, Format)."""
    env = Environment(dut)
    mark_bad_superblocks(env, range(ROOT_SUPERBLOCKS, env.geometry.sbs - good))
    await env.start()
    await env.reset()
    problems = await failed_format(env, LOW_THRESHOLDS, FATAL_NO_SUPERBLOCK)
    report(env, problems, f"a format with {good} good superblocks")
    return env


@cocotb.test()
async def format_without_stream_superblocks(dut):
    # two superblocks for three streams
    await format_short_of_superblocks(dut, good=2)


@cocotb.test()
async def format_without_checkpoint_superblock(dut):
    # the streams take all three, and the checkpoint of format finds none
    await format_short_of_superblocks(dut, good=3)


async def format_and_serve(env, thresholds):
    await env.reset()
    await env.format(thresholds, FORMAT_CYCLES, precleared=True)
    geometry = env.geometry
    problems = []
    if not read_roots(env.nand, geometry):
        problems.append("format reported mounted with no readable root")
    left_out = {sb for die, plane, sb in env.format_bad}
    good = [sb for sb in range(ROOT_SUPERBLOCKS, geometry.sbs) if sb not in left_out]
    pool = len(good) - format_superblocks(geometry)
    free = await env.regs.read("FREE_POOL")
    if free != pool:
        problems.append(f"FREE_POOL reads {free} after format, {len(good)} good superblocks less {format_superblocks(geometry)} taken")
    report(env, problems, "the format after a failed one")

    lbas = list(range(0, 64)) + list(range(4096, 4128))
    await write_blocks(env, lbas[:64])
    await write_blocks(env, lbas[64:], cold=True)
    await env.drain()
    await env.flush()
    await env.read_back(lbas)
    await env.finish()


@cocotb.test()
async def format_again_after_failure(dut):
    """A failed format leaves nothing that the next one depends on: after a reset, format starts from
    the bad-block table as firmware wrote it and clears the on-chip counts and superblock state
    (design specification, Format and Reset). The first table marks superblocks 20 to 29 bad,
    though only 2 to 19 are, so firmware resets the block, writes the corrected table and formats
    again, and the block mounts and serves writes, a flush and reads."""
    good = 2
    env = await format_short_of_superblocks(dut, good)
    for die in range(env.geometry.dies):
        for plane in range(env.geometry.planes):
            for sb in range(20, env.geometry.sbs - good):
                env.nand.factory_bad.discard((die, plane, sb))
    await format_and_serve(env, LOW_THRESHOLDS)


@cocotb.test()
async def mount_without_fresh_superblock(dut):
    """Format takes every good superblock, so the pool is empty. The hot stream is written up to word
    line W-3, which leaves no room for a mount pad, so after a cut mount must continue the stream in a
    fresh superblock, which the rebuild chooses among the superblocks it would report FREE. It finds
    none, so mount fails with FATAL_NO_OPEN_PLACE (design specification, Resume)."""
    env = Environment(dut)
    geometry = env.geometry
    mark_bad_superblocks(env, range(ROOT_SUPERBLOCKS, geometry.sbs - format_superblocks(geometry)))
    await env.start()
    await env.reset()
    await env.format(LOW_THRESHOLDS, FORMAT_CYCLES, precleared=True)
    assert read_roots(env.nand, geometry), "format reported mounted with no readable root"
    free = await env.regs.read("FREE_POOL")
    assert free == 0, f"FREE_POOL reads {free} after a format that took every good superblock"

    # STREAM_HOT reads 0 until the stream's first program
    await write_blocks(env, [geometry.lbas - 1])
    await env.drain()
    await env.flush()
    hot = stream_fields(await env.regs.read("STREAM_HOT"))
    assert hot["open"], "the hot stream shows no open superblock after a flushed write"

    # With the pool empty the stream cannot take its successor, so it stops before word line W-2 and
    # the writes stall. It is written only until it fills word line W-3, and the flush programs that.
    highest = geometry.wls - 3
    lba = 0
    while stream_fields(await env.regs.read("STREAM_HOT"))["wl"] < highest:
        assert lba < geometry.capacity, f"the hot stream did not reach word line {highest} of superblock {hot['sb']} in {lba} writes"
        await write_blocks(env, [lba])
        lba += 1
    await write_blocks(env, range(lba, lba + 8))
    await env.drain()
    await env.flush()
    written = max((program.wl for program in env.channels.programs if program.block == hot["sb"] and program.unit == UNIT_ALLOC), default=-1)
    assert written >= highest, f"highest word line programmed in superblock {hot['sb']} is {written}, so a mount pad would fit"
    env.log.info(f"hot stream at word line {written} of superblock {hot['sb']} after {lba + 9} writes, cut at cycle {env.cycle}")
    await env.power_cut()

    expected = expected_mount_reads(geometry, env.nand.peek)
    pages = len(expected.summaries) + expected.tail_pages
    bound = MOUNT_CYCLES + MOUNT_PAGE_CYCLES * pages + MOUNT_RECORD_CYCLES * expected.records
    await env.program_layout(LOW_THRESHOLDS)
    await env.regs.write("INT_STATUS", ALL_INTERRUPTS)
    await env.regs.write("INT_ENABLE", int_bit("MOUNT_FAIL"))
    start = env.cycle
    await env.regs.write("CONTROL", CONTROL_MOUNT)
    await env.wait_register("CONTROL", lambda value: not value & CONTROL_MOUNT, bound, f"mount to end within {bound} cycles")
    env.log.info(f"mount ended after {env.cycle - start} cycles, bound {bound}")
    problems = await check_failed_start(env, "mount", FATAL_NO_OPEN_PLACE)
    report(env, problems, "a mount with no free superblock for the hot stream")


@cocotb.test()
async def checkpoint_in_traffic(dut):
    env, _ = await formatted(dut)
    await write_blocks(env, range(0, 1024, 3))
    await env.drain()
    await env.flush()

    stop = False

    async def traffic():
        while not stop:
            await env.random_traffic(40, lbas=2048)

    task = cocotb.start_soon(traffic())
    await env.cycles(env.rng.randint(1_000, 5_000))
    request = await note_request(env)
    root, done = await committed_root(env, request, CHECKPOINT_CYCLES)
    stop = True
    await task
    await env.drain()
    env.log.info(f"checkpoint in traffic wrote {root.describe()}, requested at NEXT_SEQ {request.next_seq:#x}")

    problems = check_root(env, root, request, done, fresh=False)
    problems += check_image(env, root, request, fresh=False)[1]
    problems += await check_registers(env, root)
    report(env, problems, "a checkpoint taken in traffic")
    await env.finish()


@cocotb.test()
async def checkpoint_done_interrupt(dut):
    env, _ = await formatted(dut)
    await write_blocks(env, range(256))
    await write_blocks(env, range(1000, 1100), cold=True)
    await env.drain()
    await env.flush()

    await env.regs.write("INT_STATUS", ALL_INTERRUPTS)
    await env.regs.write("INT_ENABLE", int_bit("CHECKPOINT_DONE"))
    await env.cycles(2)
    assert env.value("o_irq") == 0, "o_irq high with INT_STATUS cleared"

    request = await note_request(env)
    root, done = await committed_root(env, request, CHECKPOINT_CYCLES)
    problems = check_root(env, root, request, done, fresh=False)
    problems += check_image(env, root, request, fresh=False, exact=True)[1]
    problems += await check_registers(env, root)
    if root.s0 != request.next_seq:
        problems.append(f"{root.describe()}: with no traffic S0 is NEXT_SEQ {request.next_seq:#x}")

    status = await env.regs.read("INT_STATUS")
    if not status & int_bit("CHECKPOINT_DONE"):
        problems.append(f"INT_STATUS {status:#06x} lacks CHECKPOINT_DONE after the root committed")
    if status & int_bit("CHECKPOINT_FAIL"):
        problems.append(f"INT_STATUS {status:#06x} has CHECKPOINT_FAIL after a committed checkpoint")
    await env.cycles(2)
    if env.value("o_irq") != 1:
        problems.append("o_irq low with CHECKPOINT_DONE set and enabled")
    await env.regs.write("INT_STATUS", int_bit("CHECKPOINT_DONE"))
    if await env.regs.read("INT_STATUS") & int_bit("CHECKPOINT_DONE"):
        problems.append("CHECKPOINT_DONE still set after writing 1 to it")
    await env.cycles(2)
    if env.value("o_irq") != 0:
        problems.append("o_irq high after CHECKPOINT_DONE was cleared")
    report(env, problems, "the checkpoint status and interrupt")
    await env.finish()


@cocotb.test()
async def checkpoint_opens_trigger(dut):
    opens = 2
    env, _ = await formatted(dut, thresholds={"CHECKPOINT_OPENS": opens})
    formatted_at = env.cycle
    request = await note_request(env)
    written = 0
    while await env.regs.read("ROOT_SEQ") == request.root_seq:
        assert written < 2 * env.geometry.lbas, f"{written} blocks written and no checkpoint after CHECKPOINT_OPENS {opens} opens"
        start = written % env.geometry.lbas
        await write_blocks(env, range(start, start + 64))
        written += 64
        await env.drain()
    await env.wait_register("STATUS", lambda value: not value & status_bit("CHECKPOINTING"), CHECKPOINT_CYCLES, "CHECKPOINTING to drop")
    done = env.cycle
    request.stop(env.model)
    root = newest_root(read_roots(env.nand, env.geometry))
    assert root is not None and root.root_seq == request.root_seq + 1, "ROOT_SEQ advanced with no new root on the media"
    env.log.info(f"{written} blocks written before CHECKPOINT_OPENS {opens} started {root.describe()}")

    # the checkpoint may start only once the streams have opened that many superblocks since format
    first = min(
        [command.arrival for command in env.channels.die_commands if command.header["unit"] == UNIT_CKPT and command.arrival > formatted_at],
        default=None,
    )
    # a stream erases a superblock when it opens it, so the erase commands sent give the opens; an erase
    # can complete long after it was sent
    opened = sorted(
        {
            command.header["block"]
            for command in env.channels.die_commands
            if command.kind == DIE_ERASE and command.header["unit"] == UNIT_ALLOC and formatted_at < command.arrival < (first or done)
        }
    )
    completed = sorted({block for cycle, die, planes, block, unit, failed in env.channels.erases if unit == UNIT_ALLOC and formatted_at < cycle < (first or done)})
    env.log.info(f"stream superblocks erased after format and before the checkpoint's first command: sent {opened}, completed {completed}")
    problems = []
    if first is None:
        problems.append("no command of the checkpoint unit followed format")
    elif len(opened) < opens:
        problems.append(f"the checkpoint started after {len(opened)} stream opens ({opened}), CHECKPOINT_OPENS is {opens}")
    problems += check_root(env, root, request, done, fresh=False)
    problems += check_image(env, root, request, fresh=False)[1]
    report(env, problems, "the checkpoint started by CHECKPOINT_OPENS")
    await env.finish()


@cocotb.test()
async def previous_checkpoint_freed(dut):
    env, _ = await formatted(dut)
    first = newest_root(read_roots(env.nand, env.geometry))
    old = [position.sb for position in first.checkpoint]
    await write_blocks(env, range(300))
    await env.drain()
    await env.flush()
    for sb in old:
        state = await sb_state(env, sb)
        assert state == "CHECKPOINT", f"superblock {sb} of the committed checkpoint reads {state} before a newer root"
    pool = await env.regs.read("FREE_POOL")

    request = await note_request(env)
    root, done = await committed_root(env, request, CHECKPOINT_CYCLES)
    problems = check_root(env, root, request, done, fresh=False)
    new = [position.sb for position in root.checkpoint]

    # every old superblock passes the gate to FREE, and none is erased on the way
    seen = {sb: [] for sb in old}
    waited = 0
    while any(not states or states[-1] != "FREE" for states in seen.values()):
        assert waited < GATE_CYCLES, f"superblocks {old} of the superseded checkpoint did not reach FREE: states seen {seen}"
        for sb in old:
            state = await sb_state(env, sb)
            if not seen[sb] or seen[sb][-1] != state:
                seen[sb].append(state)
        await env.cycles(256)
        waited += 256
    freed_at = env.cycle
    for sb, states in seen.items():
        if any(state not in ("CHECKPOINT", "GATED", "FREE") for state in states):
            problems.append(f"superblock {sb} of the superseded checkpoint went through {states}")
        erased = [cycle for cycle, die, planes, block, unit, failed in env.channels.erases if block == sb and done - 1 <= cycle <= freed_at]
        if erased:
            problems.append(f"superblock {sb} was erased at cycle {erased[0]} before it reached the free pool")
    expected_pool = pool - len(new) + len(old)
    got_pool = await env.regs.read("FREE_POOL")
    if got_pool != expected_pool:
        problems.append(f"FREE_POOL reads {got_pool}, {pool} before the checkpoint less {len(new)} taken plus {len(old)} freed")
    for sb in new:
        state = await sb_state(env, sb)
        if state != "CHECKPOINT":
            problems.append(f"superblock {sb} of the new checkpoint reads {state}")
    env.log.info(f"superblocks {old} of root {first.root_seq} went through {seen} after {root.describe()}")
    report(env, problems, "the superseded checkpoint's superblocks")
    await env.finish()


@cocotb.test()
async def image_program_failure(dut):
    env, _ = await formatted(dut)
    await write_blocks(env, range(200))
    await env.drain()
    await env.flush()
    failed = []
    requested = env.cycle

    def fail_first_image_program(command, cycle):
        if failed or command.kind != DIE_PROGRAM or command.header["unit"] != UNIT_CKPT or command.header["block"] < 2:
            return
        header = command.header
        plane = (header["planes"] & -header["planes"]).bit_length() - 1
        env.nand.fail_program(command.die, 1 << plane, block=header["block"], wl=header["page"] // 3)
        failed.append((command.die, plane, header["block"]))

    env.channels.listeners["command"].append(fail_first_image_program)
    await env.regs.write("INT_STATUS", ALL_INTERRUPTS)
    roots_before = [(root.location, root.root_seq) for root in read_roots(env.nand, env.geometry)]
    root_seq = await env.regs.read("ROOT_SEQ")
    checkpoint_seq = await env.regs.read("CHECKPOINT_SEQ")
    await run_checkpoint(env, CHECKPOINT_CYCLES)
    env.channels.listeners["command"].remove(fail_first_image_program)

    problems = []
    if not failed:
        problems.append("the checkpoint programmed no image page, so no failure could be injected")
    status = await env.regs.read("INT_STATUS")
    if not status & int_bit("CHECKPOINT_FAIL"):
        problems.append(f"INT_STATUS {status:#06x} lacks CHECKPOINT_FAIL after a program failure in the image")
    if status & int_bit("CHECKPOINT_DONE"):
        problems.append(f"INT_STATUS {status:#06x} has CHECKPOINT_DONE for an abandoned checkpoint")
    if await env.regs.read("ROOT_SEQ") != root_seq or await env.regs.read("CHECKPOINT_SEQ") != checkpoint_seq:
        problems.append("ROOT_SEQ or CHECKPOINT_SEQ changed for an abandoned checkpoint")
    roots_after = [(root.location, root.root_seq) for root in read_roots(env.nand, env.geometry)]
    if roots_after != roots_before:
        problems.append(f"an abandoned checkpoint changed the roots on the media from {roots_before} to {roots_after}")
    report(env, problems, "a checkpoint with a failed image program")

    # the next checkpoint commits, with the failed block retired
    request = await note_request(env)
    root, done = await committed_root(env, request, CHECKPOINT_CYCLES)
    problems = check_root(env, root, request, done, fresh=False, retired=failed)
    problems += check_image(env, root, request, fresh=False, retired=failed)[1]
    env.log.info(f"image program failure on {failed} after the request at cycle {requested}, then {root.describe()}")
    report(env, problems, "the checkpoint after the abandoned one")
    await env.finish()


@cocotb.test()
async def root_wrap(dut):
    env, _ = await formatted(dut)
    geometry = env.geometry
    per_superblock = geometry.dies * geometry.wls
    last = 2 * per_superblock + 1
    lba = 0
    commits = {}
    root = newest_root(read_roots(env.nand, geometry))
    commits[root.root_seq] = env.cycle
    while root.root_seq < last:
        await write_blocks(env, range(lba, lba + 3))
        lba = (lba + 3) % geometry.lbas
        await env.drain()
        request = await note_request(env)
        root, done = await committed_root(env, request, CHECKPOINT_CYCLES)
        commits[root.root_seq] = done
        problems = check_root(env, root, request, done, fresh=False)
        problems += check_image(env, root, request, fresh=False, exact=True)[1]
        problems += await check_registers(env, root)
        report(env, problems, root.describe())

    # each root superblock is erased by the checkpoint unit only when the other is full
    erases = [(cycle, block) for cycle, die, planes, block, unit, failed in env.channels.erases if block < 2 and cycle > commits[1]]
    problems = []
    for block, first_root in ((1, per_superblock + 1), (0, 2 * per_superblock + 1)):
        window = (commits[first_root - 1], commits[first_root])
        inside = [cycle for cycle, number in erases if number == block and window[0] <= cycle <= window[1]]
        outside = [cycle for cycle, number in erases if number == block and not window[0] <= cycle <= window[1]]
        if not inside:
            problems.append(f"root superblock {block} was not erased between roots {first_root - 1} and {first_root}")
        if outside:
            problems.append(f"root superblock {block} was erased at cycle {outside[0]}, outside the switch before root {first_root}")
    in_zero = sorted(root.root_seq for root in read_roots(env.nand, geometry) if root.block == 0)
    in_one = sorted(root.root_seq for root in read_roots(env.nand, geometry) if root.block == 1)
    if in_zero != [last] or in_one != list(range(per_superblock + 1, 2 * per_superblock + 1)):
        problems.append(f"root superblock 0 holds roots {in_zero} and 1 holds {in_one}")
    env.log.info(f"{last} roots written, root superblock 0 holds {in_zero}, 1 holds {in_one[:1]} to {in_one[-1:]}")
    report(env, problems, "the root superblock switch")
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_checkpoint(case):
    run_top("test_top_checkpoint", "checkpoint", GEOMETRY, testcase=case)
