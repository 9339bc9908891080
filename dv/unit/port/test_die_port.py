import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from port_sim import run

CLIENTS = 7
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
    def __init__(self, dut):
        self.dut = dut
        self.queues = [deque() for _ in range(CLIENTS)]
        self.presented = 0
        self.present_chance = 1.0
        self.ready_chance = 0.6
        self.idle = 0
        self.delivered = [[] for _ in range(CLIENTS)]
        self.die_open = {}
        self.beats = 0
        self.numbers = [0] * CLIENTS
        self.host_first_checks = 0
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
        for position in range(beats):
            tag = (client << 20) | ((self.numbers[client] & 0xFFF) << 8) | position
            data = header(kind, die, client, index, tag) if position == 0 else tag
            self.queues[client].append((die, position == 0, position == beats - 1, data))

    async def drive(self):
        """Clients, die ready and the die-side checks, one cycle per loop."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            for client in range(CLIENTS):
                if self.queues[client] and not (self.presented >> client) & 1:
                    if random.random() < self.present_chance:
                        self.presented |= 1 << client
            valid = 0
            vector = 0
            for client in range(CLIENTS):
                if (self.presented >> client) & 1:
                    die, first, last, data = self.queues[client][0]
                    valid |= 1 << client
                    vector |= beat(die, int(first), int(last), data) << (client * BEAT_W)
            ready = sum(1 << die for die in range(NUM_DIES) if random.random() < self.ready_chance)
            dut.i_cmd_valid.value = valid
            dut.i_cmd.value = vector
            dut.i_die_ready.value = ready
            dut.i_die_idle.value = self.idle

            await ReadOnly()
            open_before = dict(self.die_open)
            taken = int(dut.o_cmd_ready.value)
            assert taken & ~valid == 0, "ready to a client with no beat"
            assert taken & (taken - 1) == 0, "two clients taken in one cycle"
            if int(dut.o_die_valid.value):
                die = int(dut.o_die_id.value)
                assert (ready >> die) & 1, f"beat to die {die} while not ready"
                client = taken.bit_length() - 1
                assert client >= 0, "beat with no client taken"
                head = self.queues[client][0]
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
                self.delivered[client].append(head[3])
                self.beats += 1
            else:
                assert taken == 0
            # a host beat that could go must win
            if (valid >> HOST) & 1 and int(dut.o_die_valid.value):
                host_die = self.queues[HOST][0][0]
                if (ready >> host_die) & 1 and open_before.get(host_die) in (None, HOST):
                    self.host_first_checks += int(valid & ~(1 << HOST) != 0)
                    assert (taken >> HOST) & 1, "host read passed over"

            await RisingEdge(dut.i_clk)
            for client in range(CLIENTS):
                if (taken >> client) & 1:
                    self.queues[client].popleft()
                    self.presented &= ~(1 << client)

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
            if not any(self.queues) and not self.statuses:
                await ClockCycles(self.dut.i_clk, 4)
                return
            await RisingEdge(self.dut.i_clk)
        raise AssertionError("die port did not drain")


async def start(dut, seed):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    cocotb.start_soon(bench.watch_idle())
    cocotb.start_soon(bench.drive())
    cocotb.start_soon(bench.status_path())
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
                    kind = random.choice((DIE_PROGRAM, DIE_ERASE, DIE_READ))
                    beats = 1 + (random.randrange(1, 6) if kind == DIE_PROGRAM else 0)
                    bench.add_command(client, kind, random.randrange(4), beats)
        expected = [[item[3] for item in queue] for queue in bench.queues]
        await bench.drain()
        for client in range(CLIENTS):
            assert bench.delivered[client][start_at[client] :] == expected[client], f"client {client} beats"

        # the host read's index is free again once its status has returned
        # host read indices are free again once their statuses have returned
        seen = len(bench.status_seen[HOST])
        bench.statuses.extend(status(HOST, index, 1, 0) for index in range(len(expected[HOST])))
        for _ in range(200):
            if len(bench.status_seen[HOST]) == seen + len(expected[HOST]):
                break
            await RisingEdge(dut.i_clk)
        assert len(bench.status_seen[HOST]) == seen + len(expected[HOST]), "host read status lost"
    assert bench.host_first_checks > 20, "host priority was never exercised"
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


def test_die_port():
    run(
        "dcf_die_port",
        "test_die_port",
        "die_port",
        {"NUM_DIES": NUM_DIES},
        expected_tests=4,
    )
