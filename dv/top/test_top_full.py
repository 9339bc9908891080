import pytest
import cocotb

from tb.env import Environment
from tb.formats import OP_READ, OP_TRIM, OP_WRITE, STATUS_OK, STATUS_UNWRITTEN, UNIT_FRONTEND
from tb.ideal import IdealFtl, load_nand, placement, rate_workload
from tb.model import Geometry
from tb.nand import CAPACITY, NOMINAL, SCALED, NandArray, Timing
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry.full()
MISS_TARGET = 8
HIT_TARGET = 2
DRAM_LATENCY = 200
LINE = 16
READ_RATE_TARGET = 3.4e6
CAPACITY_FLOOR = 4.5e6
NOMINAL_SHARE = 0.95

# Erases of 100 cycles end far sooner than the read counts of their blocks can be cleared through a
# DRAM of 200-cycle latency, so the read-count events queue up during format.
FAST_ERASE = Timing(read=100, program=1_500, erase=100, suspend=20, transfer=8)


async def formatted(dut, read_latency=20):
    env = Environment(dut, read_latency=read_latency)
    await env.start()
    await env.reset()
    await env.format()
    return env


def cycles_per_result(commands):
    """Cycles per result over the middle three quarters of the run, away from its start and tail."""
    cycles = sorted(cycle for command in commands for cycle in command.result_cycles)
    skip = len(cycles) // 8
    window = cycles[skip : len(cycles) - skip]
    return (window[-1] - window[0]) / (len(window) - 1)


async def read_rate(env, lbas):
    """Issues one-block reads back to back and returns cycles per result."""
    commands = [env.host.submit(OP_READ, lba, 1) for lba in lbas]
    await env.drain()
    for command in commands:
        if command.results[0][0] not in (STATUS_OK, STATUS_UNWRITTEN):
            raise AssertionError(f"{command.describe()} gave status {command.results[0][0]}")
    return cycles_per_result(commands)


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def lookup_rate(dut):
    env = await formatted(dut, read_latency=DRAM_LATENCY)

    # every lookup misses: each read touches a map line nothing has touched since format
    base = 1 << 24
    misses = [base + LINE * k for k in range(2048)]
    miss_rate = await read_rate(env, misses)
    dut._log.info(f"lookups with every one missing, DRAM latency {DRAM_LATENCY}: one every {miss_rate:.2f} cycles")

    # every lookup hits: the last 64 lines fetched above, read entry by entry
    hits = [base + LINE * line + offset for offset in range(LINE) for line in range(2048 - 64, 2048)]
    hit_rate = await read_rate(env, hits)
    dut._log.info(f"lookups with every one hitting: one every {hit_rate:.2f} cycles")

    assert miss_rate <= MISS_TARGET, f"missing lookups: one every {miss_rate:.2f} cycles, target {MISS_TARGET}"
    assert hit_rate <= HIT_TARGET, f"hitting lookups: one every {hit_rate:.2f} cycles, target {HIT_TARGET}"
    await env.finish(lbas=misses[:256])


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def read_latency(dut):
    env = await formatted(dut)
    write = env.host.submit(OP_WRITE, 777, 1)
    await env.drain()
    await env.flush()
    await env.settle()

    samples = []
    for _ in range(4):
        read = env.host.submit(OP_READ, 777, 1)
        await env.drain()
        assert read.results[0] == (STATUS_OK, write.data_tags[0])
        samples.append(env.block_read_latency(read))
    dut._log.info(f"block's own read latency: {min(samples)} to {max(samples)} cycles (command to die beat plus status to result)")
    assert samples and all(sample > 0 for sample in samples)
    await env.finish(lbas=[777])


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def write_read_trim_flush(dut):
    env = await formatted(dut)
    host = env.host
    lbas = [0, 15, 16, 1 << 20, GEOMETRY.lbas - 40, 1_234_567_000]
    for lba in lbas:
        host.submit(OP_WRITE, lba, 32)
    await env.drain()
    for lba in lbas:
        host.submit(OP_READ, lba, 32)
    host.submit(OP_TRIM, lbas[3] + 4, 8)
    host.submit(OP_WRITE, lbas[4] + 30, 10)
    host.submit(OP_READ, 0, 1)
    await env.drain()
    await env.flush()
    touched = sorted({lba + offset for lba in lbas for offset in range(40) if lba + offset < GEOMETRY.lbas})
    for lba in touched:
        host.submit(OP_READ, lba, 1)
    await env.drain()
    await env.finish(lbas=touched)


class ReadProbe:
    """Follows every host read through the die and status ports and samples where the reads in flight wait."""

    STAGES = (
        "at the command port",
        "in the block, die ready for up to 1,000 cycles",
        "in the block, die ready for over 1,000 cycles",
        "in the block, die not ready",
        "queued at the die",
        "in the array or on the channel",
        "status presented",
        "status to result",
        "result to completion",
    )

    def __init__(self, env, slots, commands):
        self.env = env
        self.slots = slots
        self.lba_at = {(ppa.die, ppa.plane, ppa.page, ppa.slot): lba for lba, ppa in slots.items()}
        self.commands = commands
        self.by_lba = {}
        for command in commands:
            self.by_lba.setdefault(command.lba, []).append(command)
        self.die_read = {}
        self.status = {}
        self.by_handle = {}
        self.served = {}
        self.passed = 0
        self.issued = 0
        self.samples = []
        self.oldest_blocked = []
        self.problems = []
        env.channels.listeners["command"].append(self._die_command)
        env.channels.listeners["status"].append(self._status)
        env.host.result_listeners.append(self._result)

    def _die_command(self, die_command, cycle):
        header = die_command.header
        if header["unit"] != UNIT_FRONTEND:
            return
        slot = (header["slots"] & -header["slots"]).bit_length() - 1
        lba = self.lba_at.get((die_command.die, die_command.plane, header["page"], slot))
        waiting = [command for command in self.by_lba.get(lba, []) if command.accepted is not None and id(command) not in self.die_read]
        if not waiting:
            self.problems.append(f"host die read of die {die_command.die} page {header['page']} matches no host read waiting for one")
            return
        command = min(waiting, key=lambda command: command.accepted)
        self.die_read[id(command)] = die_command
        self.issued += 1
        if any(older.accepted < command.accepted for older in self.held()):
            self.passed += 1

    def held(self):
        return [
            command
            for command in self.env.host.in_flight.values()
            if command.op == OP_READ and command.accepted is not None and id(command) not in self.die_read
        ]

    def _status(self, status, cycle):
        if status.fields["unit"] == UNIT_FRONTEND and status.fields["handle"]:
            self.by_handle[status.fields["handle"]] = (cycle, status.command)
        if status.fields["unit"] == UNIT_FRONTEND and status.fields["last"]:
            self.status[id(status.command)] = cycle

    def _result(self, command, result, cycle):
        if result.status != STATUS_OK:
            return
        served = self.by_handle.pop(result.handle, None)
        if served is None:
            self.problems.append(f"{command.describe()}: result handle {result.handle:#06x} came from no die status")
            return
        self.served[id(command)] = served

    def stage(self, command):
        if command.accepted is None:
            return 0
        die_command = self.die_read.get(id(command))
        if die_command is None:
            channels = self.env.channels
            die = self.slots[command.lba].die
            if not channels.ready_driven >> die & 1:
                return 3
            return 2 if self.env.cycle - channels.ready_since[die] > 1_000 else 1
        if command.results:
            return 8
        if id(die_command) in self.status:
            return 7
        if not die_command.started:
            return 4
        if die_command.status_pending:
            return 6
        return 5

    async def sample(self, every=128):
        host = self.env.host
        while host.busy():
            counts = [0] * len(self.STAGES)
            for command in host.in_flight.values():
                counts[self.stage(command)] += 1
            if host.presenting is not None and host.presenting.op == OP_READ:
                counts[0] += 1
            self.samples.append((self.env.cycle, counts))
            held = self.held()
            if held:
                oldest = min(held, key=lambda command: command.accepted)
                ready = self.env.channels.ready_driven >> self.slots[oldest.lba].die & 1
                self.oldest_blocked.append((self.env.cycle, not ready))
            await self.env.cycles(every)

    def latencies(self, start, end):
        """Block's own cycles of every read completed in the window: command to die read, die status to result."""
        front, back = [], []
        for command in self.commands:
            if not start <= command.completed <= end or id(command) not in self.served:
                continue
            status_cycle, die_command = self.served[id(command)]
            front.append(die_command.arrival - command.accepted)
            back.append(command.result_cycles[0] - status_cycle)
        return front, back

    def report(self, log, start, end):
        window = [counts for cycle, counts in self.samples if start <= cycle <= end]
        if not window:
            raise AssertionError("no census sample fell in the measuring window")
        die_reads = sum(start <= die_command.arrival <= end for die_command in self.env.channels.die_commands if die_command.header["unit"] == UNIT_FRONTEND)
        log.info(f"host die reads in the window: one every {(end - start) / max(die_reads, 1):.1f} cycles")
        for index, name in enumerate(self.STAGES):
            log.info(f"  reads {name}: {sum(counts[index] for counts in window) / len(window):.1f} on average")
        blocked = [flag for cycle, flag in self.oldest_blocked if start <= cycle <= end]
        if blocked:
            log.info(f"  oldest read held in the block has its die not ready in {sum(blocked) / len(blocked):.0%} of the samples")
        log.info(f"  die reads issued while an older read was held in the block: {self.passed} of {self.issued}")
        front, back = self.latencies(start, end)
        if front:
            log.info(f"  block's own cycles: command to die read {sum(front) / len(front):.0f} mean, {max(front)} max; "
                     f"status to result {sum(back) / len(back):.0f} mean, {max(back)} max")


async def measured_read_rate(dut, timing, name):
    """Writes the rate workload at the scaled timings, then reads its trace at the given timings with 256 in flight."""
    env = await formatted(dut, read_latency=DRAM_LATENCY)
    lbas, trace, window = rate_workload(GEOMETRY)
    slots = placement(GEOMETRY, lbas)

    # fill through the host port, one block per write, in the order the model placed them
    for lba in lbas:
        env.host.submit(OP_WRITE, lba, 1)
    await env.drain()
    await env.flush()
    problems = await env.settle()
    assert not problems, problems[0]
    check_placement(env, slots)
    dut._log.info(f"{len(lbas)} LBAs written and placed as the model placed them, cycle {env.cycle}")

    # the NAND model alone on the same trace
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    load_nand(nand, slots)
    ideal = window.rate(IdealFtl(GEOMETRY, nand, slots, timing).run(trace))

    env.channels.timing = timing
    dut._log.info(f"reading {len(trace)} blocks at the {name} timings, cycle {env.cycle}")
    commands = [env.host.submit(OP_READ, lba, 1) for lba in trace]
    probe = ReadProbe(env, slots, commands)
    census = cocotb.start_soon(probe.sample())
    await env.drain(timeout=4_000_000)
    await census
    env.channels.timing = SCALED

    bad = [command for command in commands if command.results.get(0, (None,))[0] != STATUS_OK]
    assert not bad, f"{len(bad)} reads did not return their data, first {bad[0].describe()}"
    assert not probe.problems, probe.problems[0]
    finished = sorted(command.completed for command in commands)
    block = window.rate(finished)
    start, end = finished[window.warmup], finished[window.warmup + window.reads]
    dut._log.info(f"{name} timings, {len(trace)} reads, window of {window.reads} after {window.warmup}")
    dut._log.info(f"  block: {block}")
    dut._log.info(f"  NAND model under the ideal FTL: {ideal}")
    dut._log.info(f"  block over ideal: {block.per_second / ideal.per_second:.1%}")
    probe.report(dut._log, start, end)
    return env, lbas, block, ideal


def check_placement(env, slots):
    """Every LBA sits where the model placed it; the block number is free because it changes no timing."""
    placed = {}
    for (die, plane, _, page), contents in env.nand.pages.items():
        for slot, content in enumerate(contents.slots):
            if content is not None and content[1] in slots:
                placed[content[1]] = (die, plane, page, slot)
    wrong = [lba for lba, ppa in slots.items() if placed.get(lba) != (ppa.die, ppa.plane, ppa.page, ppa.slot)]
    assert not wrong, f"{len(wrong)} LBAs not where the model placed them, e.g. LBA {wrong[0]:#x} at {placed.get(wrong[0])}, model {slots[wrong[0]]}"


@cocotb.test(timeout_time=30_000, timeout_unit="us")
async def read_rate_nominal(dut):
    env, lbas, block, ideal = await measured_read_rate(dut, NOMINAL, "nominal")
    assert block.per_second >= NOMINAL_SHARE * ideal.per_second, (
        f"block {block.per_second / 1e6:.2f} M reads/s, {NOMINAL_SHARE:.0%} of the ideal {ideal.per_second / 1e6:.2f} M is the target"
    )
    await env.finish(lbas=lbas)


@cocotb.test(timeout_time=30_000, timeout_unit="us")
async def read_rate_capacity(dut):
    env, lbas, block, ideal = await measured_read_rate(dut, CAPACITY, "capacity")
    assert ideal.per_second > CAPACITY_FLOOR, f"the NAND model alone reaches {ideal}, the capacity timings must exceed 4.5 M"
    assert block.per_second >= READ_RATE_TARGET, f"block {block}, target {READ_RATE_TARGET / 1e6:.1f} M reads/s"
    await env.finish(lbas=lbas)


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def format_fast_erases_slow_dram(dut):
    env = Environment(dut, timing=FAST_ERASE, read_latency=DRAM_LATENCY)
    await env.start()
    await env.reset()
    await env.format(precleared=True)
    write = env.host.submit(OP_WRITE, 777, 1)
    await env.drain()
    assert write.status == STATUS_OK
    await env.finish(lbas=[777])


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_full(case):
    run_top("test_top_full", "full", GEOMETRY, testcase=case)
