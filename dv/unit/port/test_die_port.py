import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tb.runner import run_unit

CLIENTS = 6
NUM_DIES = 8
MAX_DIES = 64
BEAT_W = 136
STATUS_W = 120
HOST = 0
DIE_READ, DIE_PROGRAM, DIE_ERASE = 0, 1, 2


def beat(die, first, last, data):
    return (die << 130) | (first << 129) | (last << 128) | data


def header(kind, die, unit, index, tag):
    return (kind << 126) | (die << 120) | (unit << 117) | (index << 104) | tag


def status(unit, index, last, tag):
    return (unit << 117) | (index << 104) | (last << 92) | tag


def tag_of(data):
    return data & 0xFFFFFF


class Bench:
    """Die clients as the port expects them.

    The host client keeps its read offered until it is taken. Every other client offers a first
    beat only while that die is ready, may drop it when it is not taken, and holds a later beat
    once offered. Such a client can have commands open on several dies and picks any die each cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.queues = [{} for _ in range(CLIENTS)]
        self.host_offer = None
        self.held = [None] * CLIENTS
        self.present_chance = 1.0
        self.ready_chance = 0.6
        self.blocked = set()
        self.idle = 0
        self.delivered = [[] for _ in range(CLIENTS)]
        self.die_open = {}
        self.beats = 0
        self.numbers = [0] * CLIENTS
        self.host_first_checks = 0
        self.withdrawn = 0
        self.interleaved = 0
        self.order = []
        self.statuses = deque()
        self.status_seen = [[] for _ in range(CLIENTS)]
        self.status_ready_chance = 0.7

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_cmd_valid.value = 0
        dut.i_cmd.value = 0
        dut.i_die_ready.value = 0
        dut.i_die_idle.value = 0
        dut.i_status_valid.value = 0
        dut.i_status.value = 0
        dut.i_status_ready.value = 0
        dut.i_epoch_flip.value = 0
        dut.i_read_begin_valid.value = 0
        dut.i_read_begin_epoch.value = 0
        dut.i_read_end_valid.value = 0
        dut.i_read_end_epoch.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            assert int(dut.o_cmd_ready.value) == 0 and int(dut.o_die_valid.value) == 0
            assert int(dut.o_status_ready.value) == 0
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def add_command(self, client, kind, die, beats, index=0):
        self.numbers[client] += 1
        queue = self.queues[client].setdefault(die, deque())
        for position in range(beats):
            tag = (client << 20) | ((self.numbers[client] & 0xFFF) << 8) | position
            data = header(kind, die, client, index, tag) if position == 0 else tag
            queue.append((die, position == 0, position == beats - 1, data))

    def pending(self, client):
        return any(self.queues[client].values())

    def expected(self):
        """Beats still to go, per client and die."""
        return [{die: [item[3] for item in queue] for die, queue in self.queues[client].items()}
                for client in range(CLIENTS)]

    def delivered_on(self, client, die, start=0):
        return [data for beat_die, data in self.delivered[client][start:] if beat_die == die]

    def choose(self, client, ready):
        """The die whose next beat the client offers this cycle, or None."""
        if self.held[client] is not None:
            return self.held[client]
        if client == HOST:
            if self.host_offer is None:
                waiting = [die for die, queue in self.queues[HOST].items() if queue]
                if waiting and random.random() < self.present_chance:
                    self.host_offer = random.choice(waiting)
            return self.host_offer
        dies = [die for die, queue in self.queues[client].items() if queue and (ready >> die) & 1]
        if dies and random.random() < self.present_chance:
            return random.choice(dies)
        return None

    async def drive(self):
        """Clients, die ready and the die-side checks, one cycle per loop."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            ready = sum(1 << die for die in range(NUM_DIES)
                        if die not in self.blocked and random.random() < self.ready_chance)
            offers = [self.choose(client, ready) for client in range(CLIENTS)]
            valid = 0
            vector = 0
            for client, die in enumerate(offers):
                if die is not None:
                    _, first, last, data = self.queues[client][die][0]
                    valid |= 1 << client
                    vector |= beat(die, int(first), int(last), data) << (client * BEAT_W)
            dut.i_cmd_valid.value = valid
            dut.i_cmd.value = vector
            dut.i_die_ready.value = ready
            dut.i_die_idle.value = self.idle

            await ReadOnly()
            open_before = dict(self.die_open)
            open_mask = sum(1 << die for die in open_before)
            assert int(dut.o_die_open.value) == open_mask, "open dies reported wrongly"
            taken = int(dut.o_cmd_ready.value)
            assert taken & ~valid == 0, "ready to a client with no beat"
            assert taken & (taken - 1) == 0, "two clients taken in one cycle"
            client = taken.bit_length() - 1
            if int(dut.o_die_valid.value):
                die = int(dut.o_die_id.value)
                assert (ready >> die) & 1, f"beat to die {die} while not ready"
                assert client >= 0, "beat with no client taken"
                head = self.queues[client][offers[client]][0]
                assert die == head[0] and int(dut.o_die_first.value) == head[1]
                assert int(dut.o_die_last.value) == head[2] and int(dut.o_die_beat.value) == head[3]
                if head[1]:
                    assert die not in self.die_open, f"command interleaved on die {die}"
                else:
                    assert self.die_open.get(die) == client, f"beat outside its command on die {die}"
                if head[2]:
                    self.die_open.pop(die, None)
                else:
                    self.die_open[die] = client
                    owned = sum(1 for owner in self.die_open.values() if owner == client)
                    self.interleaved += int(owned > 1)
                self.delivered[client].append((die, head[3]))
                self.order.append((client, die, head[3]))
                self.beats += 1
            else:
                assert taken == 0
            # a host beat that could go must win
            host_die = offers[HOST]
            if host_die is not None and int(dut.o_die_valid.value):
                if (ready >> host_die) & 1 and open_before.get(host_die) in (None, HOST):
                    self.host_first_checks += int(valid & ~(1 << HOST) != 0)
                    assert (taken >> HOST) & 1, "host read passed over"

            await RisingEdge(dut.i_clk)
            for other, die in enumerate(offers):
                if die is None:
                    continue
                if (taken >> other) & 1:
                    self.queues[other][die].popleft()
                    self.held[other] = None
                    if other == HOST:
                        self.host_offer = None
                elif not self.queues[other][die][0][1]:
                    self.held[other] = die
                elif other != HOST:
                    self.withdrawn += 1

    def started(self):
        return self.idle_seen == (1 << NUM_DIES) - 1

    async def watch_idle(self):
        dut = self.dut
        self.idle_seen = 0
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_die_valid.value):
                assert self.started(), "command before every die was seen idle"
            self.idle_seen |= self.idle

    async def status_path(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            if self.statuses:
                dut.i_status_valid.value = 1
                dut.i_status.value = self.statuses[0]
            else:
                dut.i_status_valid.value = 0
            ready = sum(1 << c for c in range(CLIENTS) if random.random() < self.status_ready_chance)
            dut.i_status_ready.value = ready
            await ReadOnly()
            accepted = bool(self.statuses) and int(dut.o_status_ready.value) == 1
            routed = int(dut.o_status_valid.value)
            assert routed & (routed - 1) == 0, "status routed to two clients"
            if routed & ready:
                client = routed.bit_length() - 1
                value = int(dut.o_status.value)
                assert (value >> 117) & 0x7 == client, "status routed by the wrong unit"
                self.status_seen[client].append(value)
            await RisingEdge(dut.i_clk)
            if accepted:
                self.statuses.popleft()

    async def drain(self, limit=5000):
        for _ in range(limit):
            if not any(self.pending(client) for client in range(CLIENTS)) and not self.statuses:
                await ClockCycles(self.dut.i_clk, 4)
                return
            await RisingEdge(self.dut.i_clk)
        raise AssertionError("die port did not drain")


async def start(dut, seed):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    bench.tasks = [cocotb.start_soon(bench.watch_idle()), cocotb.start_soon(bench.drive()),
                   cocotb.start_soon(bench.status_path())]
    return bench


@cocotb.test(timeout_time=500, timeout_unit="us")
async def no_command_before_dies_idle(dut):
    bench = await start(dut, 1)
    for client in range(CLIENTS):
        bench.add_command(client, DIE_PROGRAM if client else DIE_READ, client % NUM_DIES, 3 if client else 1)
    await ClockCycles(dut.i_clk, 20)
    assert bench.beats == 0

    # dies report idle at different times, and a pulse is enough
    for die in random.sample(range(NUM_DIES), NUM_DIES - 1):
        bench.idle = 1 << die
        await ClockCycles(dut.i_clk, 3)
        assert bench.beats == 0, "command before the last die reported idle"
    bench.idle = 0
    await ClockCycles(dut.i_clk, 10)
    assert bench.beats == 0
    missing = [die for die in range(NUM_DIES) if not (bench.idle_seen >> die) & 1][0]
    bench.idle = 1 << missing
    await ClockCycles(dut.i_clk, 2)
    bench.idle = 0
    await bench.drain()
    assert sum(len(items) for items in bench.delivered) == 1 + 3 * (CLIENTS - 1)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def arbitration_under_die_ready(dut):
    bench = await start(dut, 2)
    bench.idle = (1 << NUM_DIES) - 1
    bench.present_chance = 0.7
    bench.ready_chance = 0.5
    for _ in range(60):
        start_at = [len(items) for items in bench.delivered]
        for client in range(CLIENTS):
            if random.random() < 0.6:
                if client == HOST:
                    for index in range(random.randrange(1, 4)):
                        bench.add_command(client, DIE_READ, random.randrange(NUM_DIES), 1, index=index)
                else:
                    for _ in range(random.randrange(1, 4)):
                        kind = random.choice((DIE_PROGRAM, DIE_ERASE, DIE_READ))
                        beats = 1 + (random.randrange(1, 6) if kind == DIE_PROGRAM else 0)
                        bench.add_command(client, kind, random.randrange(4), beats)
        expected = bench.expected()
        await bench.drain()
        for client in range(CLIENTS):
            for die, beats in expected[client].items():
                assert bench.delivered_on(client, die, start_at[client]) == beats, f"client {client} die {die} beats"

        # host read indices are free again once their statuses have returned
        reads = sum(len(beats) for beats in expected[HOST].values())
        seen = len(bench.status_seen[HOST])
        bench.statuses.extend(status(HOST, index, 1, 0) for index in range(reads))
        for _ in range(200):
            if len(bench.status_seen[HOST]) == seen + reads:
                break
            await RisingEdge(dut.i_clk)
        assert len(bench.status_seen[HOST]) == seen + reads, "host read status lost"
    assert bench.host_first_checks > 20, "host priority was never exercised"
    assert bench.withdrawn > 20 and bench.interleaved > 5, (bench.withdrawn, bench.interleaved)
    assert not bench.die_open


@cocotb.test(timeout_time=500, timeout_unit="us")
async def status_routing(dut):
    bench = await start(dut, 3)
    bench.idle = (1 << NUM_DIES) - 1

    # statuses follow at least one command after reset
    bench.add_command(1, DIE_ERASE, 0, 1)
    await bench.drain()
    sent = [[] for _ in range(CLIENTS)]
    for number in range(400):
        unit = random.randrange(1, CLIENTS)
        value = status(unit, random.randrange(1 << 13), random.getrandbits(1), number)
        sent[unit].append(value)
        bench.statuses.append(value)
    await bench.drain()
    for unit in range(CLIENTS):
        assert bench.status_seen[unit] == sent[unit], f"statuses of unit {unit} lost or reordered"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def read_epoch_drain(dut):
    """The front end reports each host read from its lookup to its end."""
    bench = await start(dut, 4)
    bench.idle = (1 << NUM_DIES) - 1
    await ClockCycles(dut.i_clk, 3)

    async def cycle(begin=None, ends=(), flip=False):
        await FallingEdge(dut.i_clk)
        dut.i_read_begin_valid.value = int(begin is not None)
        dut.i_read_begin_epoch.value = begin or 0
        dut.i_read_end_valid.value = sum(1 << port for port in range(len(ends)))
        dut.i_read_end_epoch.value = sum(epoch << port for port, epoch in enumerate(ends))
        dut.i_epoch_flip.value = int(flip)
        await FallingEdge(dut.i_clk)
        dut.i_read_begin_valid.value = 0
        dut.i_read_end_valid.value = 0
        dut.i_epoch_flip.value = 0
        await ReadOnly()
        return int(dut.o_epoch.value), int(dut.o_epoch_drained.value)

    await ReadOnly()
    assert int(dut.o_epoch.value) == 0 and int(dut.o_epoch_drained.value) == 1
    assert int(dut.o_dies_idle.value) == 1
    for _ in range(4):
        assert await cycle(begin=0) == (0, 1)

    # two ends and a begin in one cycle leave three reads in epoch 0
    assert await cycle(begin=0, ends=(0, 0)) == (0, 1)
    assert await cycle(flip=True) == (1, 0), "flip drained with reads of the old epoch outstanding"

    # reads of the new epoch do not hold the old one
    assert await cycle(begin=1) == (1, 0)
    assert await cycle(begin=1, ends=(0,)) == (1, 0)
    assert await cycle(ends=(1, 1)) == (1, 0)
    assert await cycle(ends=(0,)) == (1, 0)
    assert await cycle(ends=(0,)) == (1, 1), "old epoch never drained"

    # the next flip waits for the reads begun in epoch 1
    assert await cycle(begin=1) == (1, 1)
    assert await cycle(flip=True) == (0, 0)
    assert await cycle(ends=(1,)) == (0, 1)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def busy_die_held_low(dut):
    """One die stays not ready with commands queued for it, and every other die keeps being served."""
    bench = await start(dut, 5)
    bench.idle = (1 << NUM_DIES) - 1
    bench.ready_chance = 0.7
    busy = 2
    bench.blocked = {busy}
    for _ in range(8):
        for client in range(1, CLIENTS):
            bench.add_command(client, DIE_PROGRAM, busy, 4)
            bench.add_command(client, DIE_PROGRAM, random.choice([0, 1, 3]), 1 + random.randrange(1, 6))
            bench.add_command(client, DIE_ERASE, random.choice([4, 5, 6, 7]), 1)
        bench.add_command(HOST, DIE_READ, random.choice([0, 1, 3, 4]), 1)
    expected = bench.expected()
    for _ in range(3000):
        others = [queue for client in range(CLIENTS) for die, queue in bench.queues[client].items() if die != busy]
        if not any(others):
            break
        await RisingEdge(dut.i_clk)
    assert not any(others), "commands to ready dies held up behind the busy die"
    assert all(die != busy for client in range(CLIENTS) for die, _ in bench.delivered[client])
    assert all(len(bench.queues[client][busy]) == 32 for client in range(1, CLIENTS))
    for client in range(CLIENTS):
        for die, beats in expected[client].items():
            if die != busy:
                assert bench.delivered_on(client, die) == beats, f"client {client} die {die} beats"

    bench.blocked = set()
    await bench.drain()
    for client in range(1, CLIENTS):
        assert bench.delivered_on(client, busy) == expected[client][busy], f"client {client} busy die beats"
    assert not bench.die_open


@cocotb.test(timeout_time=500, timeout_unit="us")
async def open_command_on_not_ready_die(dut):
    """A client whose program waits on a die that went busy starts and ends commands on others."""
    bench = await start(dut, 6)
    bench.idle = (1 << NUM_DIES) - 1
    bench.ready_chance = 1.0
    bench.add_command(1, DIE_PROGRAM, 0, 6)
    while len(bench.queues[1][0]) > 3:
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert bench.held[1] is None, "slot beat held while every die was ready"
    bench.blocked = {0}
    for die in (1, 2, 3):
        bench.add_command(1, DIE_PROGRAM, die, 3)
        bench.add_command(2, DIE_ERASE, 0, 1)
    bench.add_command(HOST, DIE_READ, 0, 1)
    for _ in range(200):
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert bench.die_open == {0: 1}, bench.die_open
    assert all(not bench.queues[1][die] for die in (1, 2, 3)), "client 1 held up by its own open command"
    assert len(bench.queues[2][0]) == 3 and len(bench.queues[HOST][0]) == 1
    assert int(dut.o_die_open.value) == 1

    # the program on die 0 finishes before the erases and the read of die 0 can start
    await FallingEdge(dut.i_clk)
    bench.blocked = set()
    await bench.drain()
    on_die = [client for client, die, _ in bench.order if die == 0]
    assert on_die[:6] == [1] * 6 and sorted(on_die[6:]) == [HOST, 2, 2, 2], on_die
    assert not bench.die_open


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reset_in_traffic(dut):
    """Nothing transfers in any cycle of a reset, the first included, and the port starts again."""
    bench = await start(dut, 7)
    bench.idle = (1 << NUM_DIES) - 1
    for die in range(NUM_DIES - 1):
        bench.add_command(HOST, DIE_READ, die, 1)
        for client in range(1, CLIENTS):
            bench.add_command(client, DIE_PROGRAM, die, 5)
    await ClockCycles(dut.i_clk, 10)
    assert bench.beats > 0
    bench.statuses.extend(status(1, 0, 1, number) for number in range(50))
    await ClockCycles(dut.i_clk, 20)
    for task in bench.tasks:
        task.cancel()

    # In the first cycle of reset a host read waits for the one die that no command holds, with
    # every die ready, and a status waits. Either would transfer without the reset.
    for cycle in range(4):
        await FallingEdge(dut.i_clk)
        if cycle == 0:
            last = NUM_DIES - 1
            assert int(dut.o_dies_idle.value) == 1 and not (int(dut.o_die_open.value) >> last) & 1
            dut.i_cmd.value = beat(last, 1, 1, header(DIE_READ, last, HOST, 0, 0)) << (HOST * BEAT_W)
            dut.i_cmd_valid.value = 1 << HOST
            dut.i_die_ready.value = (1 << MAX_DIES) - 1
            dut.i_status_valid.value = 1
            dut.i_status_ready.value = (1 << CLIENTS) - 1
        dut.i_rst_n.value = 0
        dut.i_die_idle.value = (1 << NUM_DIES) - 1
        await ReadOnly()
        assert int(dut.o_die_valid.value) == 0, f"die beat in reset cycle {cycle}"
        assert int(dut.o_cmd_ready.value) == 0, f"client taken in reset cycle {cycle}"
        assert int(dut.o_status_ready.value) == 0, f"status taken in reset cycle {cycle}"

    # after reset the open commands are gone, and nothing goes until every die was seen idle
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_die_idle.value = 0
    dut.i_status_valid.value = 0
    for _ in range(5):
        await ReadOnly()
        assert int(dut.o_die_valid.value) == 0 and int(dut.o_die_open.value) == 0
        await FallingEdge(dut.i_clk)
    dut.i_die_idle.value = (1 << NUM_DIES) - 1
    taken = 0
    for _ in range(10):
        await FallingEdge(dut.i_clk)
        await ReadOnly()
        if int(dut.o_die_valid.value):
            assert int(dut.o_die_first.value) == 1
            taken += 1
    assert taken > 0, "no command after the dies reported idle"


UNIT_ALLOC, UNIT_CKPT = 1, 4
STREAM_HOT, STREAM_COLD, STREAM_GC = 0, 1, 2
SOURCE_HANDLE, SOURCE_DRAM, SOURCE_PAD = 0, 1, 2
PROGRAM_FAIL, ERASE_FAIL, UNCORRECTABLE = 1, 2, 3
ROOT_SBS = 2
STAT_KEYS = ("data", "relocation", "padding", "summary", "checkpoint", "read", "program", "erase")
ERROR_KEYS = ("program_fail", "erase_fail", "uncorrectable")
OUTPUTS = {"data": "o_slots_data", "relocation": "o_slots_relocation", "padding": "o_slots_padding",
           "summary": "o_slots_summary", "checkpoint": "o_slots_checkpoint", "read": "o_nand_read",
           "program": "o_nand_program", "erase": "o_nand_erase", "program_fail": "o_program_fail",
           "erase_fail": "o_erase_fail", "uncorrectable": "o_uncorrectable"}


def expected_counts(kind, unit, index, block, sources):
    """Statistics of one die command, from the register table and the counter rules."""
    counts = dict.fromkeys(STAT_KEYS, 0)
    counts[("read", "program", "erase")[kind]] = 1
    if kind != DIE_PROGRAM:
        return counts
    if unit == UNIT_ALLOC:
        stream = (index >> 10) & 0x3
        counts["relocation" if stream == STREAM_GC else "data"] = sources.count(SOURCE_HANDLE)
        counts["padding"] = sources.count(SOURCE_PAD)
        counts["summary"] = sources.count(SOURCE_DRAM)
    elif unit == UNIT_CKPT and block >= ROOT_SBS:
        counts["checkpoint"] = len(sources)
    return counts


class StatMonitor:
    """Expects each command's counts two cycles after its last beat and each failed status one
    cycle after it transfers, and zero in every other cycle."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.by_last = {}
        self.due = {}
        self.cycle = 0
        self.totals = dict.fromkeys(STAT_KEYS + ERROR_KEYS, 0)
        self.checked = 0

    def expect(self, at, counts):
        slot = self.due.setdefault(at, dict.fromkeys(STAT_KEYS + ERROR_KEYS, 0))
        for key, value in counts.items():
            slot[key] += value

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.i_rst_n.value):
                self.due.clear()
                continue
            if int(dut.o_die_valid.value) and int(dut.o_die_last.value):
                counts = self.by_last[int(dut.o_die_beat.value)]
                self.expect(self.cycle + 2, counts)
            if int(dut.i_status_valid.value) and int(dut.o_status_ready.value):
                result = (int(dut.i_status.value) >> 95) & 0x7
                if result in (PROGRAM_FAIL, ERASE_FAIL, UNCORRECTABLE):
                    self.expect(self.cycle + 1, {ERROR_KEYS[result - 1]: 1})
            want = self.due.pop(self.cycle, dict.fromkeys(STAT_KEYS + ERROR_KEYS, 0))
            for key, name in OUTPUTS.items():
                seen = int(getattr(dut, name).value)
                assert seen == want[key], f"{name} is {seen}, expected {want[key]} in cycle {self.cycle}"
                self.totals[key] += seen
            self.checked += 1


def add_counted(bench, monitor, client, kind, die, index=0, block=0, sources=()):
    """A command with its statistics; slot beats carry their source and a unique tag."""
    bench.numbers[client] += 1
    queue = bench.queues[client].setdefault(die, deque())
    beats = 1 + len(sources)
    for position in range(beats):
        tag = (client << 20) | ((bench.numbers[client] & 0xFFF) << 8) | position
        if position == 0:
            data = header(kind, die, client, index, tag) | (block << 88)
        else:
            data = (sources[position - 1] << 126) | tag
        queue.append((die, position == 0, position == beats - 1, data))
    monitor.by_last[queue[-1][3]] = expected_counts(kind, client, index, block, sources)
    return monitor.by_last[queue[-1][3]]


@cocotb.test(timeout_time=800, timeout_unit="us")
async def statistics_per_command(dut):
    """Programs of every unit and stream with mixed slot sources, reads and erases interleaved over
    the dies, and failed statuses, each counted once at the cycle its last beat or status transfers."""
    bench = await start(dut, 8)
    monitor = StatMonitor(dut, bench)
    cocotb.start_soon(monitor.run())
    bench.idle = (1 << NUM_DIES) - 1
    bench.present_chance = 0.8
    bench.ready_chance = 0.5
    totals = dict.fromkeys(STAT_KEYS, 0)
    for _ in range(40):
        for client in range(CLIENTS):
            for _ in range(random.randrange(0, 3)):
                die = random.randrange(NUM_DIES)
                if client == HOST:
                    counts = add_counted(bench, monitor, client, DIE_READ, die)
                else:
                    kind = random.choice((DIE_PROGRAM, DIE_PROGRAM, DIE_ERASE, DIE_READ))
                    stream = random.choice((STREAM_HOT, STREAM_COLD, STREAM_GC))
                    index = (int(kind == DIE_ERASE) << 12) | (stream << 10) | (die << 4)
                    block = random.choice((0, 1, 2, 3, 700))
                    planes = random.randrange(1, 5)
                    sources = []
                    if kind == DIE_PROGRAM:
                        sources = random.choices((SOURCE_HANDLE, SOURCE_DRAM, SOURCE_PAD),
                                                 weights=(6, 1, 2), k=12 * planes)
                    counts = add_counted(bench, monitor, client, kind, die, index, block, sources)
                for key, value in counts.items():
                    totals[key] += value
        await bench.drain()

    # failed and good statuses of every kind
    results = [random.choice((0, PROGRAM_FAIL, ERASE_FAIL, UNCORRECTABLE, 4)) for _ in range(300)]
    bench.statuses.extend(status(random.randrange(1, CLIENTS), 0, 1, 0) | (result << 95)
                          for result in results)
    await bench.drain()
    await ClockCycles(dut.i_clk, 4)
    assert not monitor.due, "counts still expected after the drain"
    for key in STAT_KEYS:
        assert monitor.totals[key] == totals[key], f"{key}: {monitor.totals[key]} != {totals[key]}"
    for result, key in ((PROGRAM_FAIL, "program_fail"), (ERASE_FAIL, "erase_fail"),
                        (UNCORRECTABLE, "uncorrectable")):
        assert monitor.totals[key] == results.count(result), key
    assert all(totals[key] > 0 for key in STAT_KEYS), totals
    assert bench.interleaved > 5, "programs never interleaved over dies"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def statistics_across_reset(dut):
    """A program cut by reset is never counted, and nothing is counted in reset cycles."""
    bench = await start(dut, 9)
    monitor = StatMonitor(dut, bench)
    cocotb.start_soon(monitor.run())
    bench.idle = (1 << NUM_DIES) - 1
    bench.ready_chance = 1.0
    for die in range(NUM_DIES):
        add_counted(bench, monitor, UNIT_ALLOC, DIE_PROGRAM, die, 0, 5, [SOURCE_HANDLE] * 48)
    for _ in range(30):
        await RisingEdge(dut.i_clk)
    assert bench.die_open, "no program open at the reset"
    for task in bench.tasks:
        task.cancel()
    await FallingEdge(dut.i_clk)
    dut.i_cmd_valid.value = 0
    dut.i_status_valid.value = 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert all(int(getattr(dut, name).value) == 0 for name in OUTPUTS.values()), "event in reset"
    await FallingEdge(dut.i_clk)
    counted = monitor.totals["program"]
    bench = Bench(dut)
    monitor.bench = bench
    bench.idle = (1 << NUM_DIES) - 1
    bench.ready_chance = 1.0
    dut.i_rst_n.value = 1
    bench.tasks = [cocotb.start_soon(bench.watch_idle()), cocotb.start_soon(bench.drive()),
                   cocotb.start_soon(bench.status_path())]

    # the cut programs' dies start again with a fresh header
    for die in range(NUM_DIES):
        add_counted(bench, monitor, UNIT_ALLOC, DIE_PROGRAM, die, STREAM_GC << 10, 5,
                    [SOURCE_PAD] * 12)
    await bench.drain()
    await ClockCycles(dut.i_clk, 4)
    assert monitor.totals["program"] == counted + NUM_DIES
    assert monitor.totals["padding"] == 12 * NUM_DIES and monitor.totals["relocation"] == 0


def test_die_port():
    run_unit(
        "dcf_die_port",
        "test_die_port",
        "unit_port/die_port",
        lists=["port.f"],
        parameters={"NUM_DIES": NUM_DIES},
        seed=3,
        expected=9,
    )
