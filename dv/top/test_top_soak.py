import os
from dataclasses import dataclass

import pytest
import cocotb
from cocotbext.axi import AxiResp

from tb.buffers import SlotData
from tb.env import Environment
from tb.formats import (
    DIE_ERASE,
    DIE_PROGRAM,
    OOB_NONE,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    SLOT_BYTES,
    SOURCE_DRAM,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    CONTROL_RECORD,
    UNIT_ALLOC,
    UNIT_GC,
    Ppa,
)
from tb.model import CONTROL_OPEN, Geometry, slot_entries
from tb.orphans import OrphanModel
from tb.regs import CONTROL_CHECKPOINT
from tb.roots import read_roots
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
SEEDS = (1, 2, 3)

# The soak keeps to the low quarter of the LBAs and writes it several times over. With GC_START set
# high, GC starts once about eight superblocks have been written, while the victims hold little
# valid data, and runs from then on. DCF_SOAK_FACTOR sets a longer run.
SOAK_LBAS = 2048
WRITE_FACTOR = float(os.environ.get("DCF_SOAK_FACTOR", "3"))
FLUSH_SHARE = 0.025

THRESHOLDS = {"RESERVE": 2, "GC_START": 16, "GC_STOP": 18, "CORRECTED_LIMIT": 96}
CUT_THRESHOLDS = dict(THRESHOLDS, CHECKPOINT_OPENS=6)

OUTSTANDING = 48
MOUNT_CYCLES = 400_000
LINE = 16
BEAT = 4
MAP_FILL_ID_LIMIT = 32
PROGRESS_EVERY = 50_000

# a victim walk at this geometry takes about 20,000 cycles, and pacing can hold a write over several
COMMAND_AGE_LIMIT = 200_000


@dataclass
class Rates:
    program_fail: float = 0.0
    erase_fail: float = 0.0
    uncorrectable_every: int = 0
    corrected_every: int = 0
    fill_error: float = 0.0
    count_error_every: int = 0
    write_back_error_every: int = 0
    checkpoint_every: int = 0
    cut_rounds: int = 0


LAYERS = {
    "soak_gc": Rates(),
    "soak_failures": Rates(
        program_fail=1 / 60,
        erase_fail=1 / 40,
        uncorrectable_every=20_000,
        corrected_every=15_000,
        fill_error=0.05,
        count_error_every=20_000,
    ),
    "soak_cuts": Rates(
        program_fail=1 / 60,
        erase_fail=1 / 40,
        uncorrectable_every=20_000,
        corrected_every=15_000,
        fill_error=0.05,
        count_error_every=20_000,
        write_back_error_every=30_000,
        checkpoint_every=60_000,
        cut_rounds=4,
    ),
}


class PoolWatch:
    """The shell counts the cycles in which the free pool is below RESERVE and keeps its minimum."""

    def __init__(self, env, reserve):
        self.env = env
        self.reserve = reserve

    def start(self):
        self.env.drive("i_pool_reserve", self.reserve)
        self.env.drive("i_pool_watch", 1)

    def stop(self):
        self.env.drive("i_pool_watch", 0)

    @property
    def below(self):
        return self.env.value("o_pool_below")

    @property
    def minimum(self):
        return self.env.value("o_pool_min")


def open_record(env, command):
    """The first OPEN record in a summary slot of the program, read from DRAM staging, or None."""
    for beat in command.beats:
        if beat["source"] != SOURCE_DRAM:
            continue
        entries = slot_entries(SlotData(payload=env.dram.read(beat["dram_addr"], SLOT_BYTES)))
        if SUMMARY_HEADER.get(entries[0], "magic") != SUMMARY_MAGIC:
            continue
        for word in entries[1 : 1 + SUMMARY_HEADER.get(entries[0], "records")]:
            record = CONTROL_RECORD.unpack(word)
            if record.control and record.kind == CONTROL_OPEN:
                return record
    return None


class Soak:
    """Random host traffic over the soaked LBAs with failures injected at fixed rates."""

    def __init__(self, env, rates):
        self.env = env
        self.rates = rates
        self.rng = env.rng
        self.ops = [OP_READ] * 3 + [OP_WRITE] * 6 + [OP_TRIM] * 1
        self.fenced = set()
        self.filled = set()
        self.running = False
        self.task = None
        self.injected = {
            "program": 0,
            "erase": 0,
            "uncorrectable": 0,
            "corrected": 0,
            "fill": 0,
            "count": 0,
            "write_back": 0,
            "checkpoint": 0,
            "program_open_records": 0,
        }
        self.target_blocks = int(WRITE_FACTOR * SOAK_LBAS)
        self.written = 0
        self.fill_end = None
        env.channels.listeners["command"].append(self._die_command)
        env.dram.read_listeners.append(self._dram_read)

    # media failures at program and erase issue
    def _die_command(self, command, cycle):
        header = command.header
        if header["unit"] != UNIT_ALLOC or header["block"] < 2:
            return
        rng = self.rng
        if command.kind == DIE_PROGRAM and rng.random() < self.rates.program_fail:
            planes = header["planes"]
            choices = [plane for plane in range(4) if planes >> plane & 1]
            plane = rng.choice(choices)
            word_line = header["page"] // 3
            self.env.nand.fail_program(command.die, 1 << plane, block=header["block"], wl=word_line)
            self.injected["program"] += 1
            record = open_record(self.env, command)
            carried = ""
            if record is not None:
                self.injected["program_open_records"] += 1
                carried = f", with OPEN records of stream {record.stream} for superblock {record.sb}"
            self.env.log.info(f"program failure at cycle {cycle}: die {command.die}, plane {plane}, block {header['block']}, word line {word_line}{carried}")
        elif command.kind == DIE_ERASE and rng.random() < self.rates.erase_fail:
            planes = header["planes"]
            plane = rng.choice([plane for plane in range(4) if planes >> plane & 1])
            self.env.nand.fail_erase(command.die, 1 << plane, block=header["block"])
            self.injected["erase"] += 1

    def _dram_read(self, address, beats, axi_id):
        base = self.env.layout.MAP_BASE
        if base <= address < base + 4 * self.env.geometry.lbas and axi_id < MAP_FILL_ID_LIMIT:
            self.filled.add((address - base) // (4 * LINE))

    # host traffic
    def busy_lines(self):
        lines = set()
        for command in list(self.env.host.in_flight.values()) + list(self.env.host.queue):
            if command.op in (OP_READ, OP_WRITE, OP_TRIM):
                lines.update(range(command.lba // LINE, (command.lba + command.nlb - 1) // LINE + 1))
        return lines

    async def submit(self, op, lba, count, cold=False):
        env = self.env
        while len(env.host.in_flight) + len(env.host.queue) >= OUTSTANDING:
            await env.cycles(1)
        command = env.host.submit(op, lba, count, cold=cold)
        if op == OP_WRITE:
            self.written += count
        return command

    async def traffic(self, blocks):
        env = self.env
        lbas = SOAK_LBAS
        goal = self.written + blocks
        while self.running and self.written < goal:
            op = OP_FLUSH if self.rng.random() < FLUSH_SHARE else self.rng.choice(self.ops)
            count = self.rng.randint(1, 8)
            lba = self.rng.randrange(0, lbas - count + 1)
            lines = range(lba // LINE, (lba + count - 1) // LINE + 1)
            if any(line in self.fenced for line in lines):
                await env.cycles(1)
                continue
            await self.submit(op, lba, count, cold=self.rng.random() < 0.25)
            if self.rng.random() < 0.2:
                await env.cycles(self.rng.randint(1, 20))

    async def fill_error(self, line):
        """An error response on one beat of the next fill of a line that is not cached.

        Host traffic is held off the line until a read of the whole line returns, so the poisoned
        entries are exactly those the model was told of, and each held what the model holds now.
        """
        env = self.env
        self.fenced.add(line)
        try:
            while line in self.busy_lines():
                await env.cycles(4)
            if line in self.filled:
                return
            base = env.layout.MAP_BASE + 4 * LINE * line
            env.dram.inject_error(False, base, base + 4 * LINE, resp=self.rng.choice([AxiResp.SLVERR, AxiResp.DECERR]), beats=1 << self.rng.randrange(BEAT))
            self.injected["fill"] += 1
            command = await self.submit(OP_READ, line * LINE, LINE)
            await env.wait_until(lambda: command.completed is not None, None, f"read of poisoned line {line:#x}", step=4)
        finally:
            self.fenced.discard(line)

    # media and DRAM injection by cycle
    def data_slots(self):
        env = self.env
        slots = []
        for (die, plane, block, page), stored in env.nand.pages.items():
            if block < 2 or stored.uncorrectable:
                continue
            for slot, content in enumerate(stored.slots):
                if content is not None and content[0] is not None and content[0].tag is not None and content[1] != OOB_NONE:
                    slots.append(Ppa(die, plane, block, page, slot))
        return slots

    def check_ages(self):
        """Ends a livelock that the progress watchdog misses because reads and DRAM traffic go on."""
        env = self.env
        for command in env.host.in_flight.values():
            if command.accepted is not None and env.cycle - command.accepted > COMMAND_AGE_LIMIT:
                # the traffic loop stops at its next env.cycles through env.failure
                env.failure = AssertionError(
                    f"{command.describe()} accepted at cycle {command.accepted} is still in flight at cycle {env.cycle}, "
                    f"more than {COMMAND_AGE_LIMIT} cycles later"
                )
                raise env.failure

    async def injector(self):
        env = self.env
        rates = self.rates
        tick = 0
        step = 500
        while self.running:
            await env.cycles(step)
            tick += step
            if tick % PROGRESS_EVERY == 0:
                self.progress("running")
            self.check_ages()
            if rates.uncorrectable_every and tick % rates.uncorrectable_every == 0:
                slots = self.data_slots()
                if slots:
                    env.nand.inject_uncorrectable(self.rng.choice(slots), sticky=self.rng.random() < 0.5)
                    self.injected["uncorrectable"] += 1
            if rates.corrected_every and tick % rates.corrected_every == 0:
                slots = self.data_slots()
                if slots:
                    value = self.rng.choice([self.rng.randint(1, 95), self.rng.randint(97, 255)])
                    env.nand.inject_corrected(self.rng.choice(slots), value)
                    self.injected["corrected"] += 1
            if rates.count_error_every and tick % rates.count_error_every == 0:
                low = env.layout.READ_COUNT_BASE
                env.dram.inject_error(self.rng.random() < 0.5, low, low + env.geometry.sbs * 512)
                self.injected["count"] += 1
            if rates.write_back_error_every and tick % rates.write_back_error_every == 0:
                low = env.layout.MAP_BASE
                env.dram.inject_error(True, low, low + 4 * env.geometry.lbas, count=self.rng.choice([1, 1, 2]))
                self.injected["write_back"] += 1
            if rates.checkpoint_every and tick % rates.checkpoint_every == 0:
                await env.regs.write("CONTROL", CONTROL_CHECKPOINT)
                self.injected["checkpoint"] += 1

    async def fill(self):
        """Every LBA of the range written once, in large sequential writes."""
        for lba in range(0, SOAK_LBAS, 8):
            line = lba // LINE
            if lba % LINE == 0 and line not in self.filled and self.rng.random() < self.rates.fill_error:
                await self.fill_error(line)
            await self.submit(OP_WRITE, lba, 8, cold=self.rng.random() < 0.25)

    async def run(self, blocks):
        """Traffic until blocks more host blocks are submitted, with the injector alongside."""
        self.running = True
        injector = cocotb.start_soon(self.injector())
        try:
            await self.traffic(blocks)
        finally:
            self.running = False
            await injector

    def progress(self, what):
        env = self.env
        env.log.info(
            f"{what}: cycle {env.cycle}, {self.written} of {self.target_blocks} blocks written, "
            f"injected {self.injected}"
        )


async def start(dut, thresholds):
    env = Environment(dut)
    env.keep_log()
    await env.start()
    await env.reset()
    # a precleared format leaves out the clear of 8 MiB of bitmap, which other tests cover
    await env.format(thresholds, precleared=True)
    env.model = env.host.model = OrphanModel(env.geometry)
    return env


def report(env, problems, what):
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} problems after {what}, first: {problems[0]}"


async def run_layer(dut, name):
    rates = LAYERS[name]
    thresholds = CUT_THRESHOLDS if rates.cut_rounds else THRESHOLDS
    env = await start(dut, thresholds)
    if rates.cut_rounds:
        assert read_roots(env.nand, env.geometry), f"format reported mounted with no readable root (ROOT_SEQ {env.root_seq_seen})"
    pool = PoolWatch(env, thresholds["RESERVE"])
    pool.start()
    soak = Soak(env, rates)

    # the pool may dip into the reserve only for a re-drive destination or for records with no place
    floor = thresholds["RESERVE"] if not rates.program_fail else 1

    await soak.fill()
    soak.fill_end = env.cycle
    soak.progress("fill")
    rounds = max(1, rates.cut_rounds)
    per_round = (soak.target_blocks - soak.written) // rounds
    for round_number in range(rounds):
        await soak.run(per_round)
        soak.progress(f"round {round_number}")
        if pool.minimum < floor:
            raise AssertionError(f"free pool fell to {pool.minimum}, below {floor}, with RESERVE {thresholds['RESERVE']} ({pool.below} cycles below RESERVE)")
        if not rates.cut_rounds:
            continue

        # cut at a random cycle with traffic still running
        soak.running = True
        traffic = cocotb.start_soon(soak.traffic(1 << 30))
        await env.cycles(env.rng.randint(1, 20_000))
        soak.running = False
        await traffic
        pool.stop()
        env.dram.rules.clear()
        soak.filled.clear()
        await env.power_cut()
        problems = await env.mount_checked(thresholds, MOUNT_CYCLES)
        problems += await env.check_by_reads()
        report(env, problems, f"mount {len(env.mount_reads)}")
        pool.start()

    await env.finish()
    soak.progress("end")
    below = pool.below
    if rates.program_fail:
        assert pool.minimum >= floor, f"free pool fell to {pool.minimum}, below {floor}"
    else:
        assert not below, f"free pool below RESERVE {thresholds['RESERVE']} in {below} cycles, lowest {pool.minimum}"
    gc_reads = [read.cycle for read in env.channels.page_reads if read.unit == UNIT_GC and read.block >= 2]
    env.log.info(
        f"free pool lowest {pool.minimum}, {below} cycles below RESERVE, {len(gc_reads)} GC page reads "
        f"from cycle {min(gc_reads, default=None)}, fill ended at cycle {soak.fill_end}"
    )
    assert gc_reads, "GC never read a victim, so the soak did not reach GC"


@cocotb.test()
async def soak_gc(dut):
    await run_layer(dut, "soak_gc")


@cocotb.test()
async def soak_failures(dut):
    await run_layer(dut, "soak_failures")


@cocotb.test()
async def soak_cuts(dut):
    await run_layer(dut, "soak_cuts")


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_soak(case, seed):
    run_top("test_top_soak", "soak", GEOMETRY, testcase=case, seeds=(seed,))
