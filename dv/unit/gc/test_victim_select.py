import json
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from victim_model import (
    BUCKETS,
    CLOSED,
    COLLECTING,
    FREE,
    GATED,
    GENERATIONS,
    OPEN,
    QUARANTINE,
    ROOT,
    ROOT_SBS,
    Info,
    VictimModel,
    capacity,
    threshold,
)
from tb.runner import run_unit


OP_COUNT, OP_STATE, OP_CLOSE, OP_PROTECT, OP_UNPROTECT, OP_OPEN = 1, 2, 3, 4, 5, 6
LATENCY = 4
# an event is ordered before a choice when it is presented at least this many cycles before the
# cycle in which the request is accepted
EVENT_LEAD = 2
# cycles from a cycle with room to the event it allows, for a state operation and for a pool grant
EVENT_DELAYS = (1, 2, 3)
# REQUEST_WAIT of the selector, the longest drain of its event queue (64 entries of at most four
# cycles each) and the answer latency
REQUEST_BOUND = 16 + 64 * 4 + LATENCY

REDUCED = {"NUM_DIES": 2, "NUM_PLANES": 2, "NUM_SBS": 64, "NUM_WLS": 10}
FULL = {"NUM_DIES": 64, "NUM_PLANES": 4, "NUM_SBS": 1024, "NUM_WLS": 682}
TINY = {"NUM_DIES": 1, "NUM_PLANES": 1, "NUM_SBS": 32, "NUM_WLS": 3}


def geometry():
    return json.loads(os.environ["VICTIM_GEOMETRY"])


class Bench:
    """Drives the tracker's event stream and the GC request port, one step per clock cycle."""

    def __init__(self, dut, epoch_closes):
        self.dut = dut
        params = geometry()
        self.num_sbs = params["NUM_SBS"]
        self.cap = capacity(params["NUM_DIES"], params["NUM_PLANES"], params["NUM_WLS"])
        self.epoch_closes = epoch_closes
        self.step_index = 0
        self.tracker = [Info() for _ in range(self.num_sbs)]
        for sb in range(ROOT_SBS):
            self.tracker[sb].state = ROOT
        self.tracker_epoch = 0
        self.tracker_closes = 0
        self.model = VictimModel(self.cap)
        self.pending = []
        self.expected = []
        self.answers = []
        self.listed_at_choice = []
        self.request_on = False
        self.requested = 0
        # events the tracker holds for room, and those it has let go, by the cycle they arrive
        self.waiting = deque()
        self.scheduled = {}
        self.last_scheduled = -1
        self.room_low_cycles = 0

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.event_valid.value = 0
        dut.req_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.req_ready.value) == 0, "request ready in reset"
            assert int(dut.victim_valid.value) == 0, "answer in reset"
            assert int(dut.event_room.value) == 0, "event room in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def present(self):
        dut = self.dut
        event = self.scheduled.pop(self.step_index, None)
        if event is None:
            dut.event_valid.value = 0
            return
        sb, kind, previous, info, epoch_end, epoch_closes = event
        dut.event_valid.value = 1
        dut.event_kind.value = kind
        dut.event_sb.value = sb
        dut.previous_count.value = previous.count
        dut.previous_state.value = previous.state
        dut.previous_protected.value = int(previous.protected)
        dut.previous_epoch.value = previous.epoch
        dut.event_count.value = info.count
        dut.event_state.value = info.state
        dut.event_protected.value = int(info.protected)
        dut.event_epoch.value = info.epoch
        dut.event_epoch_end.value = int(epoch_end)
        self.pending.append((self.step_index, sb, kind == OP_CLOSE, info.copy(), epoch_closes))

    async def step(self):
        """One cycle: present the event due now and the request, then observe."""
        dut = self.dut
        self.present()
        dut.req_valid.value = int(self.request_on)
        await ReadOnly()

        # the tracker lets its oldest held event go in a cycle with room, in order
        if int(dut.event_room.value):
            if self.waiting:
                delay = random.choice(EVENT_DELAYS)
                due = max(self.step_index + delay, self.last_scheduled + 1)
                assert due <= self.step_index + max(EVENT_DELAYS)
                self.scheduled[due] = self.waiting.popleft()
                self.last_scheduled = due
        else:
            self.room_low_cycles += 1

        if self.request_on and int(dut.req_ready.value):
            self.request_on = False
            self.apply_before(self.step_index - EVENT_LEAD)
            self.listed_at_choice.append(self.model.listed())
            self.expected.append((self.step_index + LATENCY, self.model.choose()))
        if int(dut.victim_valid.value):
            assert self.expected, f"answer without a request at step {self.step_index}"
            due, sb = self.expected.pop(0)
            assert due == self.step_index, f"answer at step {self.step_index}, due at {due}"
            found = int(dut.victim_found.value)
            got = int(dut.victim_sb.value) if found else None
            assert got == sb, f"victim {got}, model chose {sb} (step {self.step_index})"
            self.answers.append(got)
        if self.expected:
            assert self.expected[0][0] > self.step_index, "answer missing"

        await FallingEdge(dut.clk)
        self.step_index += 1

    def apply_before(self, last_step):
        while self.pending and self.pending[0][0] <= last_step:
            _, sb, is_close, info, epoch_closes = self.pending.pop(0)
            self.model.apply(sb, is_close, info, epoch_closes)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def send(self, sb, kind, info):
        """Issue one tracker operation, waiting as the tracker does while the selector has no room.

        The close epoch and the epoch end are taken at issue, in issue order.
        """
        epoch_end = False
        if kind == OP_CLOSE:
            info.epoch = self.tracker_epoch % 256
            self.tracker_closes += 1
            if self.tracker_closes >= max(self.epoch_closes, 1):
                self.tracker_closes = 0
                self.tracker_epoch += 1
                epoch_end = True
        previous = self.tracker[sb]
        self.tracker[sb] = info
        self.waiting.append((sb, kind, previous, info.copy(), epoch_end, self.epoch_closes))
        while self.waiting:
            await self.step()

    async def set_epoch_closes(self, value):
        """Change the epoch length register between closes."""
        self.epoch_closes = value

    async def settle(self):
        """Wait until every event has arrived and the selector has applied it."""
        while self.waiting or self.scheduled:
            await self.step()
        await self.idle(EVENT_LEAD)
        while not (int(self.dut.req_ready.value) and not self.request_on and not self.expected):
            await self.step()
        self.apply_before(self.step_index)

    def dut_lists(self):
        """Every non-empty list of the selector by (age, bucket), walked from its head."""
        lists = self.dut.u_dut.u_lists
        nonempty = int(lists.nonempty_r.value)
        newest = int(lists.epoch_r.value) % GENERATIONS
        found = {}
        for generation in range(GENERATIONS):
            age = (newest - generation) % GENERATIONS + 1
            for bucket in range(BUCKETS):
                if not (nonempty >> (generation * BUCKETS + bucket)) & 1:
                    continue
                members = []
                sb = int(lists.head_r[generation][bucket].value)
                while sb != 0:
                    members.append(sb)
                    assert len(members) <= self.num_sbs, f"list ({age}, {bucket}) does not end"
                    sb = int(lists.u_next.g_flops.mem[sb].value)
                backward = []
                sb = int(lists.tail_r[generation][bucket].value)
                while sb != 0 and len(backward) <= self.num_sbs:
                    backward.append(sb)
                    sb = int(lists.u_prev.g_flops.mem[sb].value)
                assert backward[::-1] == members, f"list ({age}, {bucket}) links disagree"
                found[(age, bucket)] = members
        return found

    def model_lists(self):
        model = self.model
        return {
            (model.epoch - epoch + 1, bucket): list(members)
            for epoch, buckets in model.lists.items()
            for bucket, members in buckets.items()
            if members
        }

    async def check_lists(self):
        """Compare every list, its generation, bucket and order, with the model."""
        await self.settle()
        lists = self.dut.u_dut.u_lists
        assert int(lists.epoch_r.value) == self.model.epoch % 65536, "epoch count differs"
        found = self.dut_lists()
        expected = self.model_lists()
        for key in sorted(set(found) | set(expected)):
            assert found.get(key) == expected.get(key), (
                f"list (age, bucket) {key} holds {found.get(key)}, model {expected.get(key)}"
            )
        members = int(lists.member_r.value)
        listed = {sb for sb in range(self.num_sbs) if (members >> sb) & 1}
        assert listed == set(self.model.place), "membership differs"

    async def request(self, settle=True):
        """Ask for a victim and wait for the answer; returns the superblock or None.

        With settle, every event issued before is let through first, as it would be for a GC
        engine that asks after its own state changes.
        """
        if settle:
            while self.waiting or self.scheduled:
                await self.step()
        self.request_on = True
        self.requested += 1
        while len(self.answers) < self.requested:
            await self.step()
        return self.answers[-1]

    async def drain(self):
        """Check the lists, then take victims until none is left; each must match the model."""
        await self.check_lists()
        taken = []
        while True:
            sb = await self.request()
            if sb is None:
                break
            taken.append(sb)
            await self.collect(sb)
        assert int(self.dut.no_victim.value) == 1
        self.apply_before(self.step_index)
        assert self.model.listed() == 0, "model still holds listed superblocks"
        return taken

    # tracker actions

    def info(self, sb):
        return self.tracker[sb].copy()

    async def open(self, sb):
        info = Info(0, OPEN, True, self.tracker[sb].epoch)
        await self.send(sb, OP_OPEN, info)

    async def count(self, sb, value):
        info = self.info(sb)
        info.count = value
        if value == 0 and info.state in (CLOSED, COLLECTING):
            info.state = GATED
        await self.send(sb, OP_COUNT, info)

    async def close(self, sb):
        info = self.info(sb)
        info.state = CLOSED
        await self.send(sb, OP_CLOSE, info)

    async def protect(self, sb, value):
        info = self.info(sb)
        info.protected = value
        await self.send(sb, OP_PROTECT if value else OP_UNPROTECT, info)

    async def state(self, sb, value):
        info = self.info(sb)
        info.state = value
        await self.send(sb, OP_STATE, info)

    async def collect(self, sb):
        await self.state(sb, COLLECTING)
        if random.random() < 0.1:
            await self.state(sb, QUARANTINE)
        else:
            await self.count(sb, 0)
            await self.state(sb, FREE)

    async def enrol(self, sb, value):
        """Open, fill, close and unprotect one superblock."""
        await self.open(sb)
        await self.count(sb, value)
        await self.close(sb)
        await self.protect(sb, False)

    # random traffic

    def pick(self, condition):
        choices = [sb for sb in range(ROOT_SBS, self.num_sbs) if condition(self.tracker[sb])]
        return random.choice(choices) if choices else None

    async def random_action(self):
        cap = self.cap
        roll = random.random()
        if roll < 0.08:
            sb = self.pick(lambda info: info.state == FREE)
            if sb is not None:
                await self.open(sb)
        elif roll < 0.16:
            sb = self.pick(lambda info: info.state == OPEN)
            if sb is not None:
                await self.count(sb, min(cap, self.tracker[sb].count + random.randint(1, cap // 3)))
        elif roll < 0.24:
            sb = self.pick(lambda info: info.state == OPEN and info.count > 0)
            if sb is not None:
                await self.close(sb)
        elif roll < 0.32:
            sb = self.pick(lambda info: info.state == CLOSED and info.protected)
            if sb is not None:
                await self.protect(sb, False)
        elif roll < 0.72:
            sb = self.pick(lambda info: info.state in (CLOSED, COLLECTING) and info.count > 0)
            if sb is not None:
                step = random.choice([1, 2, 3, cap // 64 + 1, cap // 16 + 1])
                await self.count(sb, max(0, self.tracker[sb].count - random.randint(1, step)))
        elif roll < 0.76:
            sb = self.pick(lambda info: info.state == CLOSED and info.count > 0)
            if sb is not None:
                await self.count(sb, min(cap, self.tracker[sb].count + random.randint(1, 3)))
        elif roll < 0.78:
            sb = self.pick(lambda info: info.state == CLOSED and not info.protected)
            if sb is not None:
                await self.protect(sb, True)
        elif roll < 0.79:
            sb = self.pick(lambda info: info.state == CLOSED and not info.protected)
            if sb is not None:
                await self.state(sb, random.choice([COLLECTING, QUARANTINE]))
        elif roll < 0.85:
            sb = self.pick(lambda info: info.state == COLLECTING)
            if sb is not None:
                if random.random() < 0.2:
                    await self.state(sb, QUARANTINE)
                else:
                    await self.count(sb, 0)
        elif roll < 0.93:
            sb = self.pick(lambda info: info.state in (GATED, QUARANTINE))
            if sb is not None:
                await self.state(sb, FREE)
        elif roll < 0.95:
            sb = random.randrange(ROOT_SBS)
            await self.send(sb, OP_COUNT, Info(random.randint(1, cap), ROOT, False, 0))
        else:
            sb = await self.request(settle=random.random() < 0.5)
            if sb is not None and random.random() < 0.8:
                await self.state(sb, COLLECTING)
        await self.idle(random.choice([0, 0, 1, 2, 5]))

    async def prefill(self, share):
        for sb in range(ROOT_SBS, self.num_sbs):
            if random.random() < share:
                await self.enrol(sb, random.randint(1, self.cap))


async def start(dut, seed, epoch_closes, clock=True):
    random.seed(seed)
    dut.rst_n.value = 0
    if clock:
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
    bench = Bench(dut, epoch_closes)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=2, timeout_unit="us")
async def empty_lists(dut):
    """A request with every list empty answers none, also in the first cycle after reset."""
    bench = await start(dut, 11, 4)
    assert int(dut.no_victim.value) == 1
    assert await bench.request() is None
    await bench.idle(3)
    sb = ROOT_SBS + 1
    await bench.enrol(sb, bench.cap // 2)
    await bench.idle(8)
    assert int(dut.no_victim.value) == 0
    assert await bench.request() == sb
    assert await bench.request() is None
    await bench.collect(sb)
    await bench.idle(8)
    assert int(dut.no_victim.value) == 1


@cocotb.test(timeout_time=160, timeout_unit="us")
async def thresholds(dut):
    """Counts one below, at and one above each bucket threshold land in the right buckets."""
    bench = await start(dut, 12, 1000)
    cap = bench.cap
    buckets = [b for b in range(1, 64) if threshold(b, cap) > threshold(b - 1, cap)]
    random.shuffle(buckets)
    sb = ROOT_SBS
    groups = []
    for bucket in buckets:
        if sb + 3 > bench.num_sbs:
            break
        # the count at the threshold is enrolled first, so a wrong bucket shows in the order
        values = [threshold(bucket, cap), threshold(bucket, cap) - 1, threshold(bucket, cap) + 1]
        groups.append(list(range(sb, sb + 3)))
        for value in values:
            await bench.enrol(sb, max(1, min(cap, value)))
            sb += 1
    # move some across a threshold by exactly one count
    for group in groups[: len(groups) // 2]:
        first = group[0]
        if bench.tracker[first].count > 1:
            await bench.count(first, bench.tracker[first].count - 1)
    taken = await bench.drain()
    assert sorted(taken) == list(range(ROOT_SBS, sb))


@cocotb.test(timeout_time=920, timeout_unit="us")
async def one_generation(dut):
    """With no epoch end every superblock is in one generation: lowest bucket first, then age."""
    bench = await start(dut, 13, 1000)
    sbs = list(range(ROOT_SBS, bench.num_sbs))
    random.shuffle(sbs)
    for sb in sbs:
        await bench.enrol(sb, random.randint(1, bench.cap))
    for _ in range(len(sbs) // 2):
        sb = bench.pick(lambda info: info.state == CLOSED and info.count > 1)
        await bench.count(sb, random.randint(1, bench.tracker[sb].count - 1))
    assert bench.model.epoch == 0
    taken = await bench.drain()
    assert len(taken) == len(sbs)


@cocotb.test(timeout_time=2750, timeout_unit="us")
async def splice_many(dut):
    """A generation holding most superblocks is spliced on through every generation slot."""
    bench = await start(dut, 14, 1000)
    sbs = list(range(ROOT_SBS, bench.num_sbs))
    crowd = sbs[: len(sbs) * 3 // 4]
    rest = sbs[len(crowd) :]

    # the crowd closes in epoch 0, and half of it is enrolled at once
    for sb in crowd:
        await bench.open(sb)
        await bench.count(sb, random.randint(1, bench.cap))
        await bench.close(sb)
    early = crowd[: len(crowd) // 2]
    for sb in early:
        await bench.protect(sb, False)

    # every later close ends an epoch
    await bench.set_epoch_closes(1)
    for round_index in range(3):
        for sb in rest:
            if bench.tracker[sb].state != FREE:
                await bench.count(sb, 0)
                await bench.state(sb, FREE)
            await bench.open(sb)
            await bench.count(sb, random.randint(1, bench.cap))
            await bench.close(sb)
            await bench.protect(sb, False)
        if round_index == 0:
            # enrolled long after its generation was spliced away, so it joins the oldest
            for sb in crowd[len(early) :]:
                await bench.protect(sb, False)
        for _ in range(4):
            sb = bench.pick(lambda info: info.state == CLOSED and info.count > 1)
            await bench.count(sb, random.randint(1, bench.tracker[sb].count - 1))
            await bench.request()
    assert bench.model.epoch > 8
    await bench.drain()


@cocotb.test(timeout_time=20, timeout_unit="us")
async def score_tie(dut):
    """Bucket 62 at age 6 scores the same as bucket 55 at age 1, and the older list wins."""
    bench = await start(dut, 16, 1)
    older, younger = ROOT_SBS, ROOT_SBS + 1
    await bench.enrol(older, threshold(62, bench.cap))
    for sb in range(ROOT_SBS + 2, ROOT_SBS + 6):
        await bench.open(sb)
        await bench.count(sb, 1)
        await bench.close(sb)
    await bench.set_epoch_closes(1000)
    await bench.enrol(younger, threshold(55, bench.cap))
    assert await bench.request() == older
    assert await bench.request() == younger


@cocotb.test(timeout_time=80, timeout_unit="us")
async def enrol_burst(dut):
    """Protection of many superblocks ends in one burst of back-to-back events."""
    bench = await start(dut, 15, 3)
    sbs = list(range(ROOT_SBS, min(bench.num_sbs, ROOT_SBS + 48)))
    for sb in sbs:
        await bench.open(sb)
        await bench.count(sb, random.randint(1, bench.cap))
        await bench.close(sb)
    await bench.idle(400)
    random.shuffle(sbs)
    for sb in sbs:
        await bench.protect(sb, False)
    await bench.drain()


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def event_burst(dut):
    """A checkpoint ends protection on half the superblocks, with count changes, closes and opens
    in the same cycles, faster than the lists take them. Every list and every choice is checked."""
    bench = await start(dut, 17, 2)
    cap = bench.cap
    sbs = list(range(ROOT_SBS, bench.num_sbs))
    random.shuffle(sbs)
    quarter = len(sbs) // 4
    listed = sbs[:quarter]
    held = sbs[quarter : 3 * quarter]
    filling = sbs[3 * quarter : 3 * quarter + quarter // 2]
    free = sbs[3 * quarter + quarter // 2 :]

    # lists across several generations, then closed superblocks waiting for the checkpoint
    for sb in listed:
        await bench.enrol(sb, random.randint(1, cap))
    for sb in held:
        await bench.open(sb)
        await bench.count(sb, random.randint(1, cap))
        await bench.close(sb)
    for sb in filling:
        await bench.open(sb)
        await bench.count(sb, random.randint(1, cap))
    await bench.check_lists()
    bench.room_low_cycles = 0

    def other_bucket(sb):
        count = bench.tracker[sb].count
        while True:
            value = random.randint(0, cap)
            if bench.model.bucket(value) != bench.model.bucket(count) or value == 0:
                return value

    # the burst, one operation per cycle whenever there is room
    actions = [("unprotect", sb) for sb in held]
    actions += [("close", sb) for sb in filling]
    actions += [("open", sb) for sb in free]
    actions += [("count", None)] * (4 * len(sbs))
    random.shuffle(actions)
    # unprotects keep their relative order, as the checkpoint enrols by confirmation order
    order = iter(held)
    actions = [("unprotect", next(order)) if kind == "unprotect" else (kind, sb) for kind, sb in actions]
    issued = 0
    for kind, sb in actions:
        if kind == "unprotect":
            await bench.protect(sb, False)
        elif kind == "close":
            await bench.close(sb)
        elif kind == "open":
            await bench.open(sb)
        else:
            sb = bench.pick(lambda info: info.state == CLOSED and info.count > 0)
            if sb is None:
                continue
            await bench.count(sb, other_bucket(sb))
        issued += 1
    dut._log.info("burst of %d events, %d cycles without room", issued, bench.room_low_cycles)
    assert bench.room_low_cycles > 0, "the burst never filled the event queue"

    await bench.check_lists()
    taken = await bench.drain()
    assert len(taken) > 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def request_in_stream(dut):
    """A request made while list-changing count events arrive as fast as the selector gives room
    is answered once the events queued before it have been applied, within REQUEST_WAIT cycles
    and the time to empty a full event queue."""
    bench = await start(dut, 19, 4)
    cap = bench.cap
    sbs = list(range(ROOT_SBS, ROOT_SBS + 12))
    best = sbs[0]
    await bench.enrol(best, 1)
    for sb in sbs[1:]:
        await bench.enrol(sb, cap)
    await bench.check_lists()
    lower = cap - 1
    while bench.model.bucket(lower) == bench.model.bucket(cap):
        lower -= 1

    # count changes that move the full superblocks between the two top buckets, which no choice
    # would take ahead of the nearly empty one, until the queue is full
    changes = 0

    async def change():
        nonlocal changes
        sb = sbs[1 + changes % (len(sbs) - 1)]
        await bench.count(sb, lower if bench.tracker[sb].count == cap else cap)
        changes += 1

    filled = bench.room_low_cycles
    while bench.room_low_cycles == filled:
        await change()
    bench.request_on = True
    bench.requested += 1
    asked = bench.step_index
    low = bench.room_low_cycles
    while len(bench.answers) < bench.requested:
        await change()
        assert bench.step_index - asked <= REQUEST_BOUND, (
            f"request waited {bench.step_index - asked} cycles under {changes} list events"
        )
    dut._log.info(f"request answered after {bench.step_index - asked} cycles, {changes} events sent")
    assert bench.answers[-1] == best
    assert bench.room_low_cycles > low, "the event stream never filled the queue"
    await bench.check_lists()


@cocotb.test(timeout_time=4700, timeout_unit="us")
async def random_streams(dut):
    """Random enrolments, count changes, removals, epoch ends and requests against the model."""
    for index, (seed, epoch_closes) in enumerate(((21, 1), (22, 3), (23, 7))):
        bench = await start(dut, seed, epoch_closes, clock=index == 0)
        await bench.prefill(0.6)
        for _ in range(2500):
            await bench.random_action()
        taken = await bench.drain()
        found = [sb for sb in bench.answers if sb is not None]
        dut._log.info(
            "seed %d: %d answers (%d none), mean %.1f listed, %d epochs, %d drained",
            seed,
            len(bench.answers),
            len(bench.answers) - len(found),
            sum(bench.listed_at_choice) / len(bench.listed_at_choice),
            bench.model.epoch,
            len(taken),
        )
        assert bench.model.epoch > 8


@cocotb.test(timeout_time=920, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset in mid-traffic empties the lists; a request in the first cycle after it answers none."""
    bench = await start(dut, 31, 2)
    await bench.prefill(0.5)
    for _ in range(600):
        await bench.random_action()
    bench.request_on = True
    await bench.step()
    bench = Bench(dut, 2)
    await bench.reset(cycles=2)
    assert await bench.request() is None
    assert bench.step_index == LATENCY + 1
    for _ in range(600):
        await bench.random_action()
    await bench.drain()


def run(name, parameters):
    shell = Path(__file__).with_name("tb_victim_select.sv")
    run_unit("tb_victim_select", "test_victim_select", f"unit_gc/{name}", ["gc.f"], [shell], parameters, seed=5,
             extra_env={"VICTIM_GEOMETRY": json.dumps(parameters)}, expected=10)


def test_victim_select_reduced():
    run("reduced", REDUCED)


def test_victim_select_full():
    run("full", FULL)


def test_victim_select_tiny():
    run("tiny", TINY)
