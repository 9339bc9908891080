import pytest
import cocotb

from tb.dram import GC_READ_ID_PREFIX
from tb.env import KIB, SB_INFO_POLLS, SB_STATES, Environment
from tb.formats import DIE_OK, DIE_PROGRAM, OP_FLUSH, OP_READ, OP_TRIM, OP_WRITE, UNIT_ALLOC, UNIT_FRONTEND, Ppa
from tb.model import Geometry
from tb.regs import int_bit, stream_fields
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
OUTSTANDING = 32
HELD_DIE = 0
LEFT_IN_VICTIM = 12
HOLD_CYCLES = 6_000
REUSE_WRITES = 12_000

# buffered sets
SET_WINDOW = 64
SET_HOLD = 2_500
GATE_TIMEOUT = 2_000
FREE_WAIT = 200_000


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


class BitmapWatch:
    """The bitmap words of one superblock in DRAM. While holding is on, a write that sets a bit there
    gets its response SET_HOLD cycles late. Each GC read of the words is checked against the slots that
    the model and the NAND contents show live, and against set writes still without a response."""

    def __init__(self, env, sb):
        self.env = env
        self.sb = sb
        self.base = env.layout.BITMAP_BASE + sb * 256 * KIB
        self.end = self.base + 3 * env.geometry.wls * 128
        self.shadow = {address: env.dram.read_word(address) for address in range(self.base, self.end, 16)}
        self.holding = False
        self.watching = True
        self.programs = 0
        self.set_writes = []
        self.issued = {}
        self.held = 0
        self.confirmed = set()
        self.closed = None
        self.at_close = None
        self.gc_reads = 0
        self.first_read = None
        self.problems = []
        env.dram.write_hold = self._hold
        env.dram.read_listeners.append(self._read)
        env.channels.listeners["command"].append(self._command)
        env.channels.listeners["status"].append(self._status)

    def word_of(self, ppa):
        index = (ppa.die << 4) | (ppa.plane << 2) | ppa.slot
        return self.base + 128 * ppa.page + 16 * (index // 128), index % 128

    def live_words(self):
        words = {}
        for ppa in live_lbas(self.env, self.sb).values():
            address, bit = self.word_of(ppa)
            words[address] = words.get(address, 0) | 1 << bit
        return words

    def pending_sets(self):
        # by identity, because a later write of the same word and ID gives an equal entry
        pending = {id(entry) for entry in self.env.dram.pending_writes}
        return [entry for entry in self.set_writes if id(entry) in pending]

    def missing(self, low, high):
        """Live slots whose bit DRAM lacks, over the words from low to high."""
        gaps = []
        for address, bits in self.live_words().items():
            if low <= address < high:
                lacking = bits & ~self.env.dram.read_word(address)
                if lacking:
                    gaps.append((address, lacking))
        return gaps

    def _hold(self, address, beats):
        if not self.watching or address >= self.end or address + 16 * beats <= self.base:
            return 0
        sets = 0
        for word in range(max(address, self.base), min(address + 16 * beats, self.end), 16):
            value = self.env.dram.read_word(word)
            sets |= value & ~self.shadow[word]
            self.shadow[word] = value
        if not sets:
            return 0
        entry = self.env.dram.pending_writes[-1]
        self.set_writes.append(entry)
        self.issued[id(entry)] = (self.env.cycle, sets, self.holding)
        if not self.holding:
            return 0
        self.held += 1
        return SET_HOLD

    def _read(self, address, beats, arid):
        end = address + 16 * beats
        if not self.watching or arid >> 2 != GC_READ_ID_PREFIX or end <= self.base or address >= self.end:
            return
        self.gc_reads += 1
        self.holding = False
        if self.first_read is None:
            self.first_read = self.env.cycle
        pending = self.pending_sets()
        for entry in pending:
            cycle, sets, held = self.issued[id(entry)]
            self.problems.append(
                f"GC read bitmap words {address:#x} to {end:#x} of superblock {self.sb} at cycle {self.env.cycle} while the "
                f"write at {entry[0]:#x} (ID {entry[2]:#x}, taken at cycle {cycle}, {'held' if held else 'not held'}) that set "
                f"bits {sets:#x} had no response"
            )
        for word, lacking in self.missing(address, end):
            self.problems.append(
                f"GC read bitmap word {word:#x} of superblock {self.sb} at cycle {self.env.cycle} without the bits "
                f"{lacking:#x} of live slots"
            )

    def _command(self, command, cycle):
        # holding starts once the programs reach word line W-2, as counted at the die port
        if command.kind != DIE_PROGRAM or command.header["unit"] != UNIT_ALLOC or command.header["block"] != self.sb:
            return
        self.programs += 1
        if self.programs > self.env.geometry.dies * (self.env.geometry.wls - 2) and not self.gc_reads:
            self.holding = True

    def _status(self, status, cycle):
        command = status.command
        if self.closed is not None or command.kind != DIE_PROGRAM or status.fields["unit"] != UNIT_ALLOC:
            return
        if command.header["block"] != self.sb or status.fields["result"] != DIE_OK:
            return
        self.confirmed.add((command.die, command.header["page"] // 3))
        if len(self.confirmed) == self.env.geometry.dies * self.env.geometry.wls:
            self.closed = cycle
            self.at_close = (len(self.pending_sets()), sum(bin(bits).count("1") for _, bits in self.missing(self.base, self.end)))


@cocotb.test(timeout_time=3_000_000, timeout_unit="us")
async def buffered_set_drain(dut):
    env = Environment(dut)
    env.keep_log()
    await env.start()
    await env.reset()
    geometry = env.geometry
    await env.format(thresholds={"RESERVE": 2, "GC_START": 4, "GC_STOP": 6, "ERASE_GATE_TIMEOUT": GATE_TIMEOUT})

    # the hot stream's first superblock, written over a window of LBAs so that most of it goes stale
    written = 0
    victim = None
    while victim is None:
        assert written < geometry.capacity, f"STREAM_HOT shows no open superblock after {written} writes"
        for _ in range(16):
            await room(env)
            env.host.submit(OP_WRITE, written % SET_WINDOW, 1)
            written += 1
        hot = stream_fields(await env.regs.read("STREAM_HOT"))
        if hot["open"]:
            victim = hot["sb"]
    watch = BitmapWatch(env, victim)

    # GC active with nothing eligible, so the victim is chosen as soon as it closes
    pool = await env.regs.read("FREE_POOL")
    start, stop = geometry.sbs - 3, geometry.sbs - 2
    assert pool <= start, f"free pool {pool} after format, above the highest GC_START {start}"
    await env.regs.write("GC_STOP", stop)
    await env.regs.write("GC_START", start)
    env.log.info(f"victim {victim}, free pool {pool}, GC_START {start}, GC_STOP {stop}")

    # fill it exactly; sets made from its word line W-2 on are answered late
    while True:
        hot = stream_fields(await env.regs.read("STREAM_HOT"))
        if hot["sb"] != victim:
            break
        assert written < 3 * geometry.capacity, f"the hot stream kept superblock {victim} through {written} writes"
        for _ in range(8):
            await room(env)
            env.host.submit(OP_WRITE, written % SET_WINDOW, 1)
            written += 1
    await env.drain()
    await env.flush()
    await env.wait_until(lambda: watch.closed is not None, FREE_WAIT, f"superblock {victim} to close", step=16)
    await env.wait_until(lambda: watch.gc_reads, FREE_WAIT, f"GC to read the bitmap of superblock {victim}", step=16)
    pending, missing = watch.at_close
    env.log.info(
        f"superblock {victim} closed at cycle {watch.closed} after {written} writes with {pending} set writes unanswered "
        f"and {missing} live slots missing in DRAM ({watch.held} responses held), first GC bitmap read at cycle {watch.first_read}"
    )
    assert pending or missing, f"superblock {victim} closed with every set in DRAM, so the case was not reached"

    # collected to the free pool, not quarantined
    waited = 0
    while True:
        state, count = await superblock_state(env, victim)
        reused = any(erase[3] == victim and erase[0] > watch.closed for erase in env.channels.erases)
        if state in ("FREE", "QUARANTINE") or reused:
            break
        assert waited < FREE_WAIT, f"superblock {victim} is {state} with count {count} {waited} cycles after its walk began"
        await env.cycles(256)
        waited += 256
    watch.watching = False
    env.dram.write_hold = None
    quarantined = await env.regs.read("QUARANTINED")
    interrupts = await env.regs.read("INT_STATUS")
    env.log.info(f"superblock {victim} {'reused' if reused else state} with count {count}, QUARANTINED {quarantined}")
    for problem in watch.problems:
        env.log.error(problem)
    assert not watch.problems, f"{len(watch.problems)} problems in the GC bitmap reads, first: {watch.problems[0]}"
    assert state != "QUARANTINE", f"superblock {victim} quarantined with count {count}"
    assert reused or count == 0, f"superblock {victim} FREE with count {count}"
    assert quarantined == 0 and not interrupts & int_bit("QUARANTINE"), f"QUARANTINED {quarantined}, INT_STATUS {interrupts:#06x}"

    await env.regs.write("GC_START", 4)
    await env.regs.write("GC_STOP", 6)
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_gate(case):
    run_top("test_top_gc_gate", "gc_gate", GEOMETRY, testcase=case)

