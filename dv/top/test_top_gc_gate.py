import pytest
import cocotb

from tb.env import SB_INFO_POLLS, SB_STATES, Environment
from tb.formats import OP_FLUSH, OP_READ, OP_TRIM, OP_WRITE, UNIT_ALLOC, UNIT_FRONTEND, Ppa
from tb.model import Geometry
from tb.regs import stream_fields
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
OUTSTANDING = 32
HELD_DIE = 0
LEFT_IN_VICTIM = 12
HOLD_CYCLES = 6_000
REUSE_WRITES = 12_000


async def superblock_state(env, sb):
    await env.regs.write("SB_SELECT", sb)
    for _ in range(SB_INFO_POLLS):
        value = await env.regs.read("SB_INFO")
        if not value >> 31 & 1:
            return SB_STATES[value >> 24 & 7], value & ((1 << 22) - 1)
    raise AssertionError(f"SB_INFO stayed busy for {SB_INFO_POLLS} reads after SB_SELECT {sb}")


def live_lbas(env, block):
    """LBAs whose newest data sits in the superblock, from the NAND contents and the model."""
    found = {}
    for (die, plane, blk, page), contents in env.nand.pages.items():
        if blk != block:
            continue
        for slot, content in enumerate(contents.slots):
            if content is None or content[0] is None or content[1] >= GEOMETRY.lbas:
                continue
            data, lba, _ = content
            if env.model.current(lba).tag == data.tag:
                found[lba] = Ppa(die, plane, blk, page, slot)
    return found


async def room(env):
    while len(env.host.in_flight) + len(env.host.queue) >= OUTSTANDING:
        await env.cycles(1)


async def write_range(env, lbas):
    for lba in lbas:
        await room(env)
        env.host.submit(OP_WRITE, lba, 1)
    await env.drain()


@cocotb.test(timeout_time=2_000_000, timeout_unit="us")
async def gate_read_epoch(dut):
    env = Environment(dut)
    env.keep_log()
    await env.start()
    await env.reset()
    await env.format(thresholds={"CHECKPOINT_OPENS": 1})

    # fill the hot stream's first superblock and move past it; the superblock is the one that LBA 0 went to
    capacity = GEOMETRY.capacity
    await write_range(env, range(capacity + capacity // 4))
    await env.flush()
    await env.settle()
    hot = stream_fields(await env.regs.read("STREAM_HOT"))
    first = [program for program in env.channels.programs if program.unit == UNIT_ALLOC and program.handles]
    assert first, "the fill programmed nothing"
    victim = min(first, key=lambda program: program.cycle).block
    env.log.info(f"first hot superblock {victim}, STREAM_HOT now names superblock {hot['sb']} (open {hot['open']})")
    inside = live_lbas(env, victim)
    assert len(inside) > LEFT_IN_VICTIM, f"superblock {victim} holds only {len(inside)} live LBAs after the fill"
    state, count = await superblock_state(env, victim)
    assert state == "CLOSED" and count == len(inside), f"superblock {victim} is {state} with count {count}, {len(inside)} LBAs live"

    # empty it down to a few slots
    order = sorted(inside)
    await write_range(env, order[:-LEFT_IN_VICTIM])
    last = order[-LEFT_IN_VICTIM:]

    # two host reads held at a die that is not ready, one accepted before the last overwrites and one among them
    outside = []
    for sb in range(2, GEOMETRY.sbs):
        if sb != victim:
            outside += sorted(lba for lba, ppa in live_lbas(env, sb).items() if ppa.die == HELD_DIE and lba not in last)
    assert len(outside) >= 2, f"fewer than two live LBAs outside superblock {victim} on die {HELD_DIE}"
    env.channels.held_dies.add(HELD_DIE)
    statuses = {}

    def on_status(status, cycle):
        if status.fields["unit"] == UNIT_FRONTEND and status.command.die == HELD_DIE:
            statuses.setdefault(cycle, status)

    env.channels.listeners["status"].append(on_status)
    first = env.host.submit(OP_READ, outside[0], 1)
    await env.wait_until(lambda: first.accepted is not None, None, "the first held read to be accepted")
    for index, lba in enumerate(last):
        if index == len(last) // 2:
            second = env.host.submit(OP_READ, outside[1], 1)
        env.host.submit(OP_WRITE, lba, 1)
    await env.wait_until(lambda: all(not command.op == OP_WRITE for command in env.host.in_flight.values()), None, "the last overwrites")

    # the victim reaches the gate while both reads are held
    gated = None
    waited = 0
    while waited < HOLD_CYCLES:
        state, count = await superblock_state(env, victim)
        if state in ("GATED", "FREE"):
            gated = env.cycle
            break
        await env.cycles(64)
        waited += 64
    assert gated is not None, f"superblock {victim} is {state} with count {count} after its last LBA was overwritten"
    assert first.completed is None and second.completed is None, "a read completed while its die was held"
    erased_early = [erase for erase in env.channels.erases if erase[3] == victim and erase[0] >= gated]
    assert not erased_early, f"superblock {victim} erased at cycle {erased_early[0][0]} while host reads of the previous epoch were held"
    await env.cycles(HOLD_CYCLES - waited)
    env.channels.held_dies.discard(HELD_DIE)
    await env.drain()
    assert statuses, f"no host read status came from die {HELD_DIE} after its release"
    ended = max(statuses)

    # reuse: writes elsewhere until a stream opens the victim again
    writes = 0
    while not any(erase[3] == victim and erase[0] > gated for erase in env.channels.erases):
        assert writes < REUSE_WRITES, f"superblock {victim} was not erased again after {writes} writes"
        await room(env)
        env.host.submit(OP_WRITE, env.rng.randrange(2 * capacity, GEOMETRY.lbas), 1)
        writes += 1
    erase = min(erase[0] for erase in env.channels.erases if erase[3] == victim and erase[0] > gated)
    env.log.info(f"superblock {victim} gated at cycle {gated}, held reads ended at {ended}, erased at {erase} after {writes} writes")
    assert erase > ended, f"superblock {victim} erased at cycle {erase}, before the held reads' statuses at {ended}"
    await env.drain()
    await env.finish()


@cocotb.test(timeout_time=3_000_000, timeout_unit="us")
async def reserve_trim_flush(dut):
    env = Environment(dut)
    env.keep_log()
    await env.start()
    await env.reset()
    reserve = 2
    await env.format(thresholds={"RESERVE": reserve, "GC_START": reserve + 2, "GC_STOP": reserve + 3, "CHECKPOINT_OPENS": 1})
    env.drive("i_pool_reserve", reserve)
    env.drive("i_pool_watch", 1)

    # writes until the pool has stood at the reserve plus one
    writes = 0
    while env.value("o_pool_min") > reserve + 1:
        for _ in range(64):
            await room(env)
            env.host.submit(OP_WRITE, env.rng.randrange(GEOMETRY.lbas), 1)
            writes += 1
        assert writes < 4 * GEOMETRY.lbas, f"free pool still above {reserve + 1} after {writes} writes"
    env.log.info(f"free pool down to {env.value('o_pool_min')} after {writes} writes")

    # an uncorrectable slot in every closed superblock, so that GC meets one
    injected = 0
    for sb in range(2, GEOMETRY.sbs):
        slots = live_lbas(env, sb)
        if slots and (await superblock_state(env, sb))[0] == "CLOSED":
            lba, ppa = sorted(slots.items())[0]
            env.nand.inject_uncorrectable(ppa)
            injected += 1
    assert injected, "no closed superblock to inject an uncorrectable slot into"

    # trims, flushes and writes with the pool at the margin
    ops = [OP_WRITE] * 6 + [OP_TRIM] * 3 + [OP_FLUSH]
    for _ in range(3_000):
        await room(env)
        op = env.rng.choice(ops)
        count = env.rng.randint(1, 8) if op == OP_TRIM else 1
        env.host.submit(op, env.rng.randrange(GEOMETRY.lbas - count), count)
    await env.drain()
    await env.flush()
    below = env.value("o_pool_below")
    minimum = env.value("o_pool_min")
    env.log.info(f"free pool never below {minimum} with RESERVE {reserve}")
    assert below == 0, f"free pool below RESERVE {reserve} in {below} cycles, lowest {minimum}"
    await env.finish()
    assert env.value("o_pool_below") == 0, "free pool fell below RESERVE during the end checks"


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_gate(case):
    run_top("test_top_gc_gate", "gc_gate", GEOMETRY, testcase=case)
