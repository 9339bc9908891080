from collections import deque

import pytest
import cocotb

from tb.env import Environment
from tb.formats import DIE_PROGRAM, DIE_READ, OP_TRIM, OP_WRITE, SOURCE_HANDLE, UNIT_ALLOC, UNIT_GC, Ppa
from tb.model import Geometry
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
REGION = 4096
OUTSTANDING = 32

# relocation windows measured before the sweep, and the longest window swept
CALIBRATION_LBAS = 64
WINDOW_LIMIT = 2048

# background writes allowed per offset still to place before the run is declared short of GC work
WRITES_PER_OFFSET = 16


async def gc_drive(env, background, checkpoint_opens=1):
    """Reset, format, fill the region and overwrite it once, then thresholds that start GC at once.

    GC starts only once the region has been overwritten, because a victim that holds no stale slot
    earns no pacing grant, and GC started on full superblocks would hold every host write.
    """
    await env.start()
    await env.reset()
    await env.format(thresholds={"CHECKPOINT_OPENS": checkpoint_opens})
    await background.fill()
    for _ in range(background.region):
        await background.step()
    await env.drain()
    pool = await env.regs.read("FREE_POOL")
    reserve = await env.regs.read("RESERVE")
    start = max(reserve + 2, pool - 1)
    stop = min(GEOMETRY.sbs - 2, start + 2)
    await env.regs.write("GC_STOP", stop)
    await env.regs.write("GC_START", start)
    env.log.info(f"free pool {pool} after the region was overwritten, GC_START {start}, GC_STOP {stop}, RESERVE {reserve}")
    return start, stop


class GcObserver:
    """Follows GC from the die port: victim reads by LBA, and the programs that carry each LBA again."""

    def __init__(self, env):
        self.env = env
        self.victim_reads = 0
        self.read_at = {}
        self.windows = []
        self.gc_programs = set()
        self.program_listeners = []
        self.read_listeners = []
        env.channels.listeners["command"].append(self._command)

    def _command(self, command, cycle):
        header = command.header
        if command.kind == DIE_READ and header["unit"] == UNIT_GC:
            self.victim_reads += 1
            for slot in range(4):
                if not header["slots"] >> slot & 1:
                    continue
                content = self.env.nand.slot(Ppa(command.die, command.plane, header["block"], header["page"], slot))
                if content is None or content[0] is None or content[1] >= GEOMETRY.lbas:
                    continue
                lba = content[1]
                self.read_at[lba] = command.arrival
                for listener in self.read_listeners:
                    listener(lba, command.arrival)
        elif command.kind == DIE_PROGRAM and header["unit"] == UNIT_ALLOC:
            lbas = [beat["oob_lba"] for beat in command.beats if beat["source"] == SOURCE_HANDLE and beat["oob_lba"] < GEOMETRY.lbas]
            for lba in lbas:
                read = self.read_at.pop(lba, None)
                if read is not None:
                    self.windows.append((lba, read, command.arrival))
                    self.gc_programs.add(id(command))
            for listener in self.program_listeners:
                listener(command, lbas)


class Background:
    """One-block overwrites of the region, never of an LBA a directed case has claimed."""

    def __init__(self, env, region=REGION):
        self.env = env
        self.region = region
        self.claimed = set()
        self.writes = 0

    async def fill(self):
        for lba in range(self.region):
            await self.room()
            self.env.host.submit(OP_WRITE, lba, 1)
        await self.env.drain()
        pool = await self.env.regs.read("FREE_POOL")
        self.env.log.info(f"{self.region} LBAs written by cycle {self.env.cycle}, free pool {pool}")

    async def room(self):
        host = self.env.host
        while len(host.in_flight) + len(host.queue) >= OUTSTANDING:
            await self.env.cycles(1)

    async def step(self):
        await self.room()
        while True:
            lba = self.env.rng.randrange(self.region)
            if lba not in self.claimed:
                break
        self.env.host.submit(OP_WRITE, lba, 1)
        self.writes += 1


class RelocationSweep:
    """Places one host operation per offset from the GC read of an LBA's victim slot."""

    def __init__(self, env, observer, background, op):
        self.env = env
        self.observer = observer
        self.background = background
        self.op = op
        self.offsets = deque()
        self.due = []
        self.placed = []
        observer.read_listeners.append(self._victim_read)

    def _victim_read(self, lba, cycle):
        if not self.offsets or lba in self.background.claimed:
            return
        offset = self.offsets.popleft()
        self.background.claimed.add(lba)
        self.due.append((cycle + offset, lba, offset, cycle))

    def issue_due(self):
        now = self.env.cycle
        keep = []
        for entry in self.due:
            when, lba, offset, read = entry
            if when > now:
                keep.append(entry)
                continue
            command = self.env.host.submit(self.op, lba, 1)
            self.placed.append({"lba": lba, "offset": offset, "read": read, "submitted": now, "command": command})
        self.due = keep

    async def run(self, offsets):
        self.offsets.extend(offsets)
        budget = WRITES_PER_OFFSET * len(self.offsets) + 4 * REGION
        while self.offsets or self.due:
            assert self.background.writes < budget, (
                f"{len(self.offsets)} offsets still unplaced after {self.background.writes} background writes; "
                f"GC read {self.observer.victim_reads} victim pages"
            )
            self.issue_due()
            await self.background.step()
            self.issue_due()
        await self.env.drain()

    def inside(self, windows):
        """Placed operations accepted between the victim read and the program of the GC copy."""
        ends = {}
        for lba, read, program in windows:
            ends.setdefault((lba, read), program)
        hits = 0
        for entry in self.placed:
            end = ends.get((entry["lba"], entry["read"]))
            accepted = entry["command"].accepted
            if accepted is not None and end is not None and entry["read"] <= accepted <= end:
                hits += 1
        return hits


async def calibrate(env, observer, background):
    """Relocation windows of LBAs no host operation touches, from victim read to the program of their copy."""
    assert CALIBRATION_LBAS <= REGION
    while len(observer.windows) < CALIBRATION_LBAS:
        assert background.writes < 8 * REGION, (
            f"only {len(observer.windows)} relocations seen after {background.writes} background writes; "
            f"GC read {observer.victim_reads} victim pages"
        )
        await background.step()
    lengths = sorted(program - read for _, read, program in observer.windows)
    longest = min(lengths[-1], WINDOW_LIMIT)
    env.log.info(
        f"relocation windows over {len(lengths)} LBAs: {lengths[0]} to {lengths[-1]} cycles, median "
        f"{lengths[len(lengths) // 2]}; sweeping offsets 0 to {longest}"
    )
    return longest


async def sweep_case(dut, op):
    env = Environment(dut)
    env.keep_log()
    background = Background(env)
    await gc_drive(env, background)
    observer = GcObserver(env)
    longest = await calibrate(env, observer, background)

    sweep = RelocationSweep(env, observer, background, op)
    await sweep.run(range(longest + 1))
    inside = sweep.inside(observer.windows)
    env.log.info(
        f"{len(sweep.placed)} host operations placed at offsets 0 to {longest} from their victim read, "
        f"{inside} accepted inside their own relocation window, {background.writes} background writes"
    )
    assert len(sweep.placed) == longest + 1
    assert inside > 0, "no host operation was accepted inside a relocation window"
    touched = sorted({entry["lba"] for entry in sweep.placed})
    await env.read_back(touched)
    await env.finish()


@cocotb.test(timeout_time=3_000_000, timeout_unit="us")
async def trim_during_relocation(dut):
    await sweep_case(dut, OP_TRIM)


@cocotb.test(timeout_time=3_000_000, timeout_unit="us")
async def overwrite_during_relocation(dut):
    await sweep_case(dut, OP_WRITE)


@cocotb.test(timeout_time=3_000_000, timeout_unit="us")
async def overwrite_pending_program_with_gc(dut):
    env = Environment(dut)
    env.keep_log()
    background = Background(env)
    await gc_drive(env, background)
    observer = GcObserver(env)
    while not observer.victim_reads:
        assert background.writes < 8 * REGION, f"GC read no victim page in {background.writes} background writes"
        await background.step()

    # overwrite an LBA in the cycle its program (host or GC copy) reaches the die, before its status
    target = 256
    pending = []
    statuses = {}

    def on_program(command, lbas):
        if len(pending) >= target:
            return
        for lba in lbas[:2]:
            if lba in background.claimed:
                continue
            background.claimed.add(lba)
            pending.append((lba, command, env.host.submit(OP_WRITE, lba, 1)))

    def on_status(status, cycle):
        if status.command.kind == DIE_PROGRAM:
            statuses[id(status.command)] = cycle

    observer.program_listeners.append(on_program)
    env.channels.listeners["status"].append(on_status)
    while len(pending) < target:
        assert background.writes < 8 * REGION, f"only {len(pending)} overwrites placed after {background.writes} writes"
        await background.step()
    await env.drain()
    await env.settle()

    early = sum(
        1
        for _, command, write in pending
        if write.completed is not None and id(command) in statuses and write.completed < statuses[id(command)]
    )
    gc_copies = sum(1 for _, command, _ in pending if id(command) in observer.gc_programs)
    env.log.info(f"{len(pending)} overwrites of a copy awaiting program status, {early} completed before that status, {gc_copies} of GC copies")
    assert early > 0, "no overwrite completed while the previous copy awaited its program status"
    assert observer.victim_reads > 0, "GC read no victim page, so the overwrites did not run with GC"
    await env.read_back(sorted(lba for lba, _, _ in pending))
    await env.finish()


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_gc_race(case):
    run_top("test_top_gc_race", "gc_race", GEOMETRY, testcase=case)
