import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from tb.runner import run_unit

NUM_DIES = 4
NUM_PLANES = 4
NUM_SBS = 32
WORDS = 8
CHECKPOINT_ALLOWANCE = 2
ROOT_SBS = 2
BITMAP_PAGE = 0x140
WORD_BITS = 128

SB_FREE, SB_OPEN, SB_CLOSED, SB_COLLECTING, SB_GATED = 0, 1, 2, 3, 4
SB_CHECKPOINT = 5
SB_ROOT = 6
SB_QUARANTINE = 7
STREAM_HOT, STREAM_COLD, STREAM_GC = 0, 1, 2
UPDATE_STATE, UPDATE_PROTECT, UPDATE_UNPROTECT = 0, 1, 2
OP_COUNT, OP_STATE, OP_CLOSE, OP_PROTECT, OP_UNPROTECT, OP_OPEN, OP_FORMAT = 1, 2, 3, 4, 5, 6, 7
EPOCH_CLOSES = 16
# an event reaches the victim selector at most this many cycles after a cycle with room
EVENT_LATENCY = 3
# erase gate figures of the specification (Erase gate)
GATE_LEAVE_LATENCY = 8
GATE_BARRIER_LATENCY = 8
FLIP_LATENCY = 2
# the next queued superblock is examined at most this many cycles after the one before left
GATE_NEXT_LATENCY = 4
# the gate takes the drained level from this many cycles after its flip
FLIP_SETTLE = 2
# from an open gate to a queued superblock in the pool: its flip, the settle and the leave, and
# one cycle of sampling in the testbench
GATE_OPEN_LIMIT = FLIP_LATENCY + FLIP_SETTLE + GATE_LEAVE_LATENCY + 1
# sequence numbers around the tests, far from zero so that the modular compare is exercised
SEQ_BASE = 0xFFFF_FF00
# no barrier in tests that do not set a timeout
NO_TIMEOUT = 0xFFFF_FFFF


def seq_reached(durable, bound):
    """Durable sequence at or past a bound, modulo 2^32."""
    return ((durable - bound) & 0xFFFF_FFFF) < 0x8000_0000


def ppa(die, plane, block, page, slot):
    return (die << 25) | (plane << 23) | (block << 13) | (page << 2) | slot


def bit_address(value):
    die = (value >> 25) & 0x3F
    plane = (value >> 23) & 0x3
    block = (value >> 13) & 0x3FF
    page = (value >> 2) & 0x7FF
    slot = value & 0x3
    return (block << 21) | (page << 10) | (die << 4) | (plane << 2) | slot


class BitmapModel:
    """Bitmap and counts as the specification defines them: a count moves only on a flip."""

    def __init__(self):
        self.words = {}
        self.counts = [0] * NUM_SBS

    def apply(self, value, set_bit):
        index = bit_address(value)
        word, offset = index >> 7, index & 127
        old = self.words.get(word, 0)
        was_set = (old >> offset) & 1
        if set_bit and not was_set:
            self.words[word] = old | (1 << offset)
            self.counts[index >> 21] += 1
        elif not set_bit and was_set:
            self.words[word] = old & ~(1 << offset)
            self.counts[index >> 21] -= 1


class GateModel:
    """The erase gate rules of the specification, checked on every superblock that leaves.

    Cycle k pairs the registered outputs of the cycle with the inputs that the unit takes at its
    end, so both are sampled after the falling edge."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.queued = {}
        self.flips = []
        self.drained = []
        self.freed = []
        self.entered = []
        self.gated = set()
        self.barriers = []
        self.requests = []
        self.dones = []
        self.queue_log = []
        self.entries = {}

    def flip_drained(self, flip, until):
        """True when the drained level was seen from the settle point of this flip to until."""
        later = [other for other in self.flips if other > flip]
        end = min([until] + later)
        return any(self.drained[cycle] for cycle in range(flip + FLIP_SETTLE, end) if cycle < len(self.drained))

    def step(self, event, seq_next, durable, drained, flip):
        cycle = self.cycle
        self.drained.append(drained)
        if flip:
            # the die port only takes a flip while the previous one has drained
            assert drained, f"flip in cycle {cycle} while the read epoch is not drained"
            previous = self.flips[-1] if self.flips else None
            if previous is not None:
                assert self.flip_drained(previous, cycle), f"flip in cycle {cycle} before the flip of {previous} drained"
            # a superblock queued in the cycle of a flip is not served by that flip
            waiting = [sb for queued, sb, _ in self.queue_log if previous is None or queued >= previous]
            assert waiting, (
                f"flip in cycle {cycle} with no superblock queued since the last flip "
                f"(flips {self.flips}, queued {self.queue_log}, freed {self.freed})"
            )
            self.flips.append(cycle)
        if event is None:
            self.cycle += 1
            return
        sb, previous_state, previous_protected, state, protected, kind = event
        if state == SB_GATED and previous_state != SB_GATED:
            self.entered.append((cycle, sb))
            self.entries[sb] = (cycle, seq_next)
        if state == SB_GATED:
            self.gated.add(sb)
        else:
            self.gated.discard(sb)
        was_queued = previous_state == SB_GATED and not previous_protected
        now_queued = state == SB_GATED and not protected
        if now_queued and not was_queued:
            self.queued[sb] = (cycle, seq_next)
            self.queue_log.append((cycle, sb, seq_next))
        if kind == OP_STATE and previous_state == SB_GATED and state == SB_FREE:
            assert not previous_protected, f"protected superblock {sb} left the gate"
            assert sb in self.queued, f"superblock {sb} left the gate without being queued"
            self.queued.pop(sb)
            # the rule is kept against the entry, and any later bound or flip is as good
            entered, bound = self.entries.pop(sb)
            assert seq_reached(durable, bound), (
                f"superblock {sb} left in cycle {cycle} with durable {durable:#x} short of its bound {bound:#x}"
            )
            flips = [flip_cycle for flip_cycle in self.flips if flip_cycle > entered]
            assert any(self.flip_drained(flip_cycle, cycle) for flip_cycle in flips), (
                f"superblock {sb} left in cycle {cycle} with no drained flip since it entered in cycle {entered}"
            )
            self.freed.append((cycle, sb))
        elif not now_queued:
            self.queued.pop(sb, None)
        self.cycle += 1


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.ram = AxiRam(
            AxiBus.from_prefix(dut, "axi"),
            dut.clk,
            dut.rst_n,
            reset_active_level=False,
            mem=SparseMemory(2**34),
        )
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.grants = []
        self.checkpoint_grants = []
        self.reports = {reader: [] for reader in range(3)}
        self.pool_low = None
        self.reserve = 2
        self.errors = 0
        self.events = []
        self.room_history = []
        self.gate = GateModel()

    def latency(self, busy):
        for channel in (
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
        ):
            channel.set_pause_generator(self.pauses(busy) if busy else None)

    @staticmethod
    def pauses(busy):
        while True:
            yield random.random() < busy

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        for name in (
            "op_valid",
            "victim_valid",
            "pool_req_valid",
            "pool_req_redrive",
            "checkpoint_pool_valid",
            "gate_held",
            "closed_valid",
            "update_valid",
            "read_valid",
            "format_clear",
            "format_valid",
            "mounted",
        ):
            getattr(dut, name).value = 0
        dut.bitmap_page.value = BITMAP_PAGE
        dut.reserve.value = self.reserve
        dut.epoch_closes.value = EPOCH_CLOSES
        dut.event_room.value = 1
        # the gate stays shut unless a test opens it: nothing durable and the read epoch not drained
        dut.seq_next.value = SEQ_BASE
        dut.durable_seq.value = (SEQ_BASE - 1) & 0xFFFF_FFFF
        dut.gate_timeout.value = NO_TIMEOUT
        dut.gate_barrier_ready.value = 0
        dut.gate_barrier_done.value = 0
        dut.epoch_drained.value = 0
        self.gate.reset()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            # nothing is taken or sent while the unit is in reset
            for name in (
                "op_ready",
                "victim_ready",
                "pool_req_ready",
                "closed_ready",
                "update_ready",
                "format_ready",
                "pool_grant_valid",
                "event_valid",
                "axi_arvalid",
                "axi_awvalid",
                "axi_wvalid",
                "gate_barrier_valid",
                "epoch_flip",
            ):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
            assert int(dut.read_ready.value) == 0, "read_ready high in reset"
            assert int(dut.report_valid.value) == 0, "report_valid high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.pool_grant_valid.value):
                self.grants.append(int(dut.pool_grant_sb.value))
            if int(dut.checkpoint_grant_valid.value):
                self.checkpoint_grants.append(int(dut.pool_grant_sb.value))
            valid = int(dut.report_valid.value)
            assert valid & (valid - 1) == 0, "report sent to two readers"
            for reader in range(3):
                if (valid >> reader) & 1:
                    self.reports[reader].append(
                        {
                            "sb": int(dut.report_sb.value),
                            "count": int(dut.report_count.value),
                            "state": int(dut.report_state.value),
                            "protected": int(dut.report_protected.value),
                            "generation": int(dut.report_generation.value),
                            "epoch": int(dut.report_epoch.value),
                        }
                    )
            if int(dut.event_valid.value):
                # the selector keeps room for events up to EVENT_LATENCY cycles after a cycle with room
                assert any(self.room_history[-EVENT_LATENCY:]), "event sent without room"
                if int(dut.event_kind.value) == OP_COUNT:
                    assert int(dut.event_count.value) != int(dut.event_previous_count.value), (
                        "count update with no net flip"
                    )
                self.events.append(
                    {
                        "kind": int(dut.event_kind.value),
                        "sb": int(dut.event_sb.value),
                        "previous": (
                            int(dut.event_previous_count.value),
                            int(dut.event_previous_state.value),
                            int(dut.event_previous_protected.value),
                            int(dut.event_previous_epoch.value),
                        ),
                        "info": (
                            int(dut.event_count.value),
                            int(dut.event_state.value),
                            int(dut.event_protected.value),
                            int(dut.event_epoch.value),
                        ),
                        "epoch_end": int(dut.event_epoch_end.value),
                        "time": get_sim_time("ns"),
                    }
                )
            if int(dut.dram_error.value):
                self.errors += 1
            if self.pool_low is not None or int(dut.pool_count.value):
                count = int(dut.pool_count.value)
                self.pool_low = count if self.pool_low is None else min(self.pool_low, count)

    async def room_monitor(self):
        """Room as the unit sees it in each cycle, sampled where inputs are taken."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value):
                self.room_history.append(int(dut.event_room.value))

    async def gate_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                continue
            event = None
            if int(dut.event_valid.value):
                event = (
                    int(dut.event_sb.value),
                    int(dut.event_previous_state.value),
                    int(dut.event_previous_protected.value),
                    int(dut.event_state.value),
                    int(dut.event_protected.value),
                    int(dut.event_kind.value),
                )
            if int(dut.gate_barrier_valid.value):
                target = int(dut.gate_barrier_target.value)
                if not self.gate.requests or self.gate.requests[-1][1] is not None:
                    self.gate.requests.append([self.gate.cycle, None, target])
                request = self.gate.requests[-1]
                assert request[2] == target, f"barrier target moved from {request[2]:#x} to {target:#x}"
                if int(dut.gate_barrier_ready.value):
                    request[1] = self.gate.cycle
                    self.gate.barriers.append((self.gate.cycle, target))
            if int(dut.gate_barrier_done.value):
                self.gate.dones.append(self.gate.cycle)
            self.gate.step(
                event,
                int(dut.seq_next.value),
                int(dut.durable_seq.value),
                int(dut.epoch_drained.value),
                int(dut.epoch_flip.value),
            )

    async def close(self, sb):
        dut = self.dut

        def drive():
            dut.closed_sb.value = sb

        await self.handshake(dut.closed_valid, dut.closed_ready, drive)

    async def update(self, kind, sb, state=0):
        dut = self.dut

        def drive():
            dut.update_kind.value = kind
            dut.update_sb.value = sb
            dut.update_state.value = state

        await self.handshake(dut.update_valid, dut.update_ready, drive)

    async def open_sbs(self, count):
        dut = self.dut
        before = len(self.grants)
        for _ in range(count):

            # a re-drive request may empty the pool, past the checkpoint allowance
            def drive():
                dut.pool_req_stream.value = STREAM_GC
                dut.pool_req_redrive.value = 1

            await self.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)
            dut.pool_req_redrive.value = 0
        await ClockCycles(dut.clk, 4)
        return self.grants[before : before + count]

    async def open_gate(self):
        """Everything so far durable and the read epoch drained, as an idle block would have it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.durable_seq.value = int(dut.seq_next.value)
        dut.epoch_drained.value = 1

    async def wait_freed(self, sbs, limit, since):
        """Wait until every superblock in sbs has left the gate after the first since leaves, at
        most limit cycles."""
        dut = self.dut
        for _ in range(limit):
            if set(sbs) <= set(self.freed_order(since)):
                return
            await RisingEdge(dut.clk)
        missing = set(sbs) - set(self.freed_order(since))
        raise AssertionError(f"superblocks {sorted(missing)} never left the gate")

    def freed_order(self, since=0):
        return [sb for _, sb in self.gate.freed[since:]]

    async def handshake(self, valid, ready, drive, mask=None):
        """Hold one transfer until it is taken."""
        dut = self.dut
        await FallingEdge(dut.clk)
        drive()
        valid.value = mask if mask is not None else 1
        while True:
            await ReadOnly()
            taken = int(ready.value) & (mask if mask is not None else 1)
            await RisingEdge(dut.clk)
            if taken:
                break
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        valid.value = 0

    async def send_op(self, clear_ppa, set_ppa):
        dut = self.dut

        def drive():
            dut.op_clear.value = int(clear_ppa is not None)
            dut.op_clear_ppa.value = clear_ppa or 0
            dut.op_set.value = int(set_ppa is not None)
            dut.op_set_ppa.value = set_ppa or 0

        await self.handshake(dut.op_valid, dut.op_ready, drive)

    async def send_victim(self, value):
        dut = self.dut

        def drive():
            dut.victim_ppa.value = value

        await self.handshake(dut.victim_valid, dut.victim_ready, drive)

    async def format(self, dead=()):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.format_clear.value = 1
        await FallingEdge(dut.clk)
        dut.format_clear.value = 0
        order = random.sample(range(NUM_SBS), NUM_SBS)
        self.format_order = [sb for sb in order if sb >= ROOT_SBS and sb not in dead]
        for sb in order:

            def drive(sb=sb):
                dut.format_sb.value = sb
                dut.format_usable.value = int(sb not in dead)

            await self.handshake(dut.format_valid, dut.format_ready, drive)
        await ClockCycles(dut.clk, 4)
        usable = [sb for sb in range(ROOT_SBS, NUM_SBS) if sb not in dead]
        assert int(dut.pool_count.value) == len(usable), "pool after format"
        self.grants.clear()
        self.pool_low = None
        await FallingEdge(dut.clk)

    async def read_sb(self, sb, reader=0):
        dut = self.dut
        before = len(self.reports[reader])
        width = 10

        def drive():
            current = int(dut.read_sb.value) if dut.read_sb.value.is_resolvable else 0
            current &= ~(((1 << width) - 1) << (reader * width))
            dut.read_sb.value = current | (sb << (reader * width))

        await self.handshake(dut.read_valid, dut.read_ready, drive, mask=1 << reader)
        for _ in range(20):
            if len(self.reports[reader]) > before:
                break
            await RisingEdge(dut.clk)
        assert len(self.reports[reader]) == before + 1, f"no report for superblock {sb}"
        report = self.reports[reader][-1]
        assert report["sb"] == sb, f"report for {report['sb']}, asked for {sb}"
        return report

    async def wait_idle(self, limit=20000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.idle.value) and not int(dut.op_valid.value) and not int(dut.victim_valid.value):
                break
        else:
            raise AssertionError("valid tracker never became idle")
        await ClockCycles(dut.clk, 8)

    async def check_bitmap(self, model, blocks):
        for word, expected in model.words.items():
            data = int.from_bytes(self.ram.read(BITMAP_PAGE * 4096 + word * 16, 16), "little")
            assert data == expected, f"bitmap word {word:#x} holds {data:#034x}, expected {expected:#034x}"
        for sb in blocks:
            report = await self.read_sb(sb)
            assert report["count"] == model.counts[sb], (
                f"superblock {sb} count {report['count']}, expected {model.counts[sb]}"
            )


async def start(dut, seed, dead=()):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    harness = Harness(dut)
    await harness.reset()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.room_monitor())
    cocotb.start_soon(harness.gate_monitor())
    await harness.format(dead)
    dut.mounted.value = 1
    return harness


def hot_targets(blocks, pages_per_block):
    words = [(block, page) for block in blocks for page in random.sample(range(0, 2046), pages_per_block)]

    def pick(slots=(0, 1, 2, 3)):
        if random.random() < 0.05:
            block = random.choice(blocks)
            page = random.randrange(2046)
        else:
            block, page = random.choice(words)
        return ppa(
            random.randrange(NUM_DIES),
            random.randrange(NUM_PLANES),
            block,
            page,
            random.choice(slots),
        )

    return pick


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def format_clears_state(dut):
    dead = (5, 13)
    harness = await start(dut, 11, dead=dead)
    assert int(dut.pool_count.value) == NUM_SBS - ROOT_SBS - len(dead)
    for sb in range(NUM_SBS):
        report = await harness.read_sb(sb, reader=sb % 3)
        expected_state = SB_ROOT if sb < ROOT_SBS else SB_QUARANTINE if sb in dead else SB_FREE
        assert report["count"] == 0 and report["state"] == expected_state, f"superblock {sb}: {report}"
        assert report["protected"] == 0 and report["generation"] == 0

    # the pool hands out every usable superblock in format order, and no dead one
    harness.reserve = 0
    dut.reserve.value = 0
    for _ in range(NUM_SBS - ROOT_SBS - len(dead)):

        def drive():
            dut.pool_req_stream.value = STREAM_GC
            dut.pool_req_redrive.value = 1

        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)
    dut.pool_req_redrive.value = 0
    await ClockCycles(dut.clk, 3)
    assert harness.grants == harness.format_order
    assert int(dut.pool_count.value) == 0


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_sets_and_clears(dut):
    harness = await start(dut, 21)
    harness.latency(0.3)
    model = BitmapModel()
    blocks = [2, 3, 9, 31]
    pick = hot_targets(blocks, 3)

    # map operations alone, with repeats on one word and one bit
    recent = []
    for _ in range(2500):
        roll = random.random()
        clear_ppa = None
        set_ppa = None
        if roll < 0.4 and recent:
            clear_ppa = random.choice(recent)
            set_ppa = pick()
        elif roll < 0.6:
            clear_ppa = pick()
        elif roll < 0.8:
            set_ppa = random.choice(recent) if recent and random.random() < 0.5 else pick()
        else:
            clear_ppa = pick()
            set_ppa = pick()
        if clear_ppa is not None:
            model.apply(clear_ppa, False)
        if set_ppa is not None:
            model.apply(set_ppa, True)
            recent = (recent + [set_ppa])[-32:]
        await harness.send_op(clear_ppa, set_ppa)
    await harness.wait_idle()
    await harness.check_bitmap(model, blocks)

    # GC clears alongside map operations. Map operations set only slots 0 to 2 here and GC
    # clears only slot 3, so the outcome does not depend on how the two streams interleave.
    harness.latency(0.5)
    victims = [pick(slots=(3,)) for _ in range(600)]
    for value in victims:
        model.apply(value, False)

    async def gc_stream():
        for value in victims:
            await harness.send_victim(value)
            for _ in range(random.randrange(3)):
                await RisingEdge(dut.clk)

    gc_task = cocotb.start_soon(gc_stream())
    for _ in range(2000):
        clear_ppa = pick() if random.random() < 0.7 else None
        set_ppa = pick(slots=(0, 1, 2)) if clear_ppa is None or random.random() < 0.7 else None
        if clear_ppa is not None:
            model.apply(clear_ppa, False)
        if set_ppa is not None:
            model.apply(set_ppa, True)
        await harness.send_op(clear_ppa, set_ppa)
    await gc_task
    await harness.wait_idle()
    await harness.check_bitmap(model, blocks)
    assert harness.errors == 0


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def double_clear_race(dut):
    """The host moves an LBA away from P while GC's compare-and-swap for P fails and clears P."""
    harness = await start(dut, 31)
    harness.latency(0.2)
    model = BitmapModel()
    sources = [ppa(die, plane, 5, 30, slot) for die in range(2) for plane in range(4) for slot in range(4)]
    targets = [ppa(die, plane, 6, 3, slot) for die in range(2) for plane in range(4) for slot in range(4)]
    for value in sources:
        model.apply(value, True)
        await harness.send_op(None, value)
    await harness.wait_idle()
    await harness.check_bitmap(model, [5, 6])

    # both clears in flight together, each pair on one word
    async def host():
        for source, target in zip(sources, targets):
            await harness.send_op(source, target)

    async def gc():
        for source in sources:
            await harness.send_victim(source)

    for source, target in zip(sources, targets):
        model.apply(source, False)
        model.apply(source, False)
        model.apply(target, True)
    host_task = cocotb.start_soon(host())
    gc_task = cocotb.start_soon(gc())
    await host_task
    await gc_task
    await harness.wait_idle()
    await harness.check_bitmap(model, [5, 6])
    assert model.counts[5] == 0 and model.counts[6] == len(targets)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pool_grants_and_reserve(dut):
    harness = await start(dut, 41)
    reserve = 2
    pool = list(harness.format_order)

    async def request(stream):
        def drive():
            dut.pool_req_stream.value = stream

        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)

    async def blocked(stream, cycles=10):
        # ready shows whether a request of this stream would be taken now
        await FallingEdge(dut.clk)
        dut.pool_req_stream.value = stream
        refused = True
        for _ in range(cycles):
            await ReadOnly()
            refused &= int(dut.pool_req_ready.value) == 0
            await FallingEdge(dut.clk)
        return refused

    async def update(kind, sb, state=0):
        def drive():
            dut.update_kind.value = kind
            dut.update_sb.value = sb
            dut.update_state.value = state

        await harness.handshake(dut.update_valid, dut.update_ready, drive)

    async def checkpoint_refused(cycles=10):
        await FallingEdge(dut.clk)
        dut.checkpoint_pool_valid.value = 1
        refused = True
        for _ in range(cycles):
            await ReadOnly()
            refused &= int(dut.checkpoint_pool_ready.value) == 0
            await FallingEdge(dut.clk)
        return refused

    # host streams stop at the low-water mark, the reserve plus the allowance plus one
    granted = []
    while len(pool) > reserve + CHECKPOINT_ALLOWANCE + 1:
        assert int(dut.pool_low.value) == 0, f"low-water mark shown with {len(pool)} free"
        await request(random.choice((STREAM_HOT, STREAM_COLD)))
        granted.append(pool.pop(0))
    assert await blocked(STREAM_HOT), "host stream granted at the low-water mark"
    assert await blocked(STREAM_COLD), "host stream granted at the low-water mark"
    assert int(dut.pool_low.value) == 1, "low-water mark not shown"

    # the GC stream goes down to the allowance
    await request(STREAM_GC)
    granted.append(pool.pop(0))
    assert await blocked(STREAM_GC), "GC stream granted at the checkpoint allowance"

    # the checkpoint takes the allowance, down to the reserve
    taken = []
    for _ in range(CHECKPOINT_ALLOWANCE):
        await harness.handshake(dut.checkpoint_pool_valid, dut.checkpoint_pool_ready, lambda: None)
        taken.append(pool.pop(0))
    await ClockCycles(dut.clk, 3)
    assert harness.grants == granted, f"grants {harness.grants}, expected {granted}"
    assert harness.checkpoint_grants == taken, f"checkpoint grants {harness.checkpoint_grants}, expected {taken}"
    assert int(dut.pool_count.value) == reserve

    for sb in granted[:3]:
        report = await harness.read_sb(sb, reader=1)
        assert report["state"] == SB_OPEN and report["generation"] == 1, report
        assert report["protected"] == 1, "a stream's open left its superblock unprotected"
    for sb in taken:
        report = await harness.read_sb(sb, reader=1)
        assert report["state"] == SB_CHECKPOINT and report["protected"] == 0, report

    # Close, protect, collect and free one superblock. Closed with a count of zero, it goes to
    # the gate at once, and only the gate's own leave takes it out of GATED.
    sb = granted[0]
    await harness.close(sb)
    report = await harness.read_sb(sb, reader=2)
    # the first close after reset is in epoch 0
    assert report["state"] == SB_GATED and report["epoch"] == 0, report
    await update(UPDATE_UNPROTECT, sb)
    assert (await harness.read_sb(sb))["protected"] == 0
    await update(UPDATE_PROTECT, sb)
    assert (await harness.read_sb(sb))["protected"] == 1
    await update(UPDATE_STATE, sb, SB_COLLECTING)
    await update(UPDATE_UNPROTECT, sb)
    report = await harness.read_sb(sb)
    assert report["state"] == SB_GATED and report["protected"] == 0, report
    assert int(dut.pool_count.value) == reserve, "a superblock passed a shut gate"
    await harness.open_gate()
    await harness.wait_freed([sb], GATE_OPEN_LIMIT, since=0)
    pool.append(sb)
    await ClockCycles(dut.clk, 2)
    assert int(dut.pool_count.value) == reserve + 1

    # freed superblocks queue behind the ones already there, in the order they reached the gate
    mark = len(harness.gate.freed)
    for sb in granted[1:4]:
        await harness.close(sb)
        await update(UPDATE_UNPROTECT, sb)
    await harness.wait_freed(granted[1:4], 3 * GATE_OPEN_LIMIT, since=mark)
    assert harness.freed_order(mark) == granted[1:4], f"gate order {harness.freed_order(mark)}"
    pool += granted[1:4]
    harness.grants.clear()
    expected = []
    while len(pool) > reserve + CHECKPOINT_ALLOWANCE + 1:
        await request(STREAM_HOT)
        expected.append(pool.pop(0))
    await request(STREAM_GC)
    expected.append(pool.pop(0))
    await ClockCycles(dut.clk, 3)
    assert harness.grants == expected, f"grants {harness.grants}, expected {expected}"
    for sb in expected:
        report = await harness.read_sb(sb)
        assert report["state"] == SB_OPEN and report["protected"] == 1, report
        assert report["generation"] == (2 if sb in granted else 1), report

    # the rule follows the reserve register
    mark = len(harness.gate.freed)
    for sb in expected:
        await harness.close(sb)
        await update(UPDATE_UNPROTECT, sb)
    await harness.wait_freed(expected, len(expected) * GATE_OPEN_LIMIT, since=mark)
    await ClockCycles(dut.clk, 2)
    count = int(dut.pool_count.value)
    assert count == len(expected) + reserve + CHECKPOINT_ALLOWANCE
    dut.reserve.value = count - CHECKPOINT_ALLOWANCE - 1
    assert await blocked(STREAM_HOT), "host stream granted at the low-water mark"
    assert not await blocked(STREAM_GC, cycles=2), "GC stream refused above the allowance"
    dut.reserve.value = count - CHECKPOINT_ALLOWANCE
    assert await blocked(STREAM_GC), "GC stream granted at the allowance"
    dut.reserve.value = count
    assert await checkpoint_refused(), "checkpoint granted at the reserve"
    assert harness.pool_low == reserve, f"pool fell to {harness.pool_low}"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def redrive_takes_reserve(dut):
    # Only a GC request for a re-drive destination goes below the reserve, down to an empty pool.
    harness = await start(dut, 43)
    reserve = 2
    pool = list(harness.format_order)

    async def request(stream, redrive=0):
        def drive():
            dut.pool_req_stream.value = stream
            dut.pool_req_redrive.value = redrive

        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)
        dut.pool_req_redrive.value = 0

    async def refused(stream, redrive, cycles=10):
        await FallingEdge(dut.clk)
        dut.pool_req_stream.value = stream
        dut.pool_req_redrive.value = redrive
        result = True
        for _ in range(cycles):
            await ReadOnly()
            result &= int(dut.pool_req_ready.value) == 0
            await FallingEdge(dut.clk)
        dut.pool_req_redrive.value = 0
        return result

    granted = []
    while len(pool) > reserve + CHECKPOINT_ALLOWANCE:
        await request(STREAM_GC)
        granted.append(pool.pop(0))
    assert await refused(STREAM_GC, 0), "GC stream granted at the allowance without a re-drive"
    assert await refused(STREAM_HOT, 1), "host stream granted at the allowance"
    await request(STREAM_GC, redrive=1)
    granted.append(pool.pop(0))

    # a checkpoint waiting at the reserve lets a re-drive through
    for _ in range(CHECKPOINT_ALLOWANCE - 1):
        await harness.handshake(dut.checkpoint_pool_valid, dut.checkpoint_pool_ready, lambda: None)
        pool.pop(0)
    await FallingEdge(dut.clk)
    dut.checkpoint_pool_valid.value = 1
    while pool:
        await request(STREAM_GC, redrive=1)
        granted.append(pool.pop(0))
    assert await refused(STREAM_GC, 1), "re-drive granted from an empty pool"
    await ClockCycles(dut.clk, 3)
    assert harness.grants == granted, f"grants {harness.grants}, expected {granted}"
    assert int(dut.pool_count.value) == 0


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def format_takes_below_reserve(dut):
    # Before mounted, the three streams and the checkpoint take their first superblocks at the
    # highest legal reserve, NUM_SBS - 5, with the GC stream asking first as the allocator does.
    harness = await start(dut, 45)
    reserve = NUM_SBS - 5
    dut.mounted.value = 0
    dut.reserve.value = reserve
    pool = list(harness.format_order)

    async def taken(valid, ready, drive, cycles=20):
        await FallingEdge(dut.clk)
        drive()
        valid.value = 1
        result = False
        for _ in range(cycles):
            await ReadOnly()
            result = int(ready.value) == 1
            await RisingEdge(dut.clk)
            if result:
                break
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        valid.value = 0
        dut.pool_req_redrive.value = 0
        return result

    def stream_request(stream, redrive=0):
        def drive():
            dut.pool_req_stream.value = stream
            dut.pool_req_redrive.value = redrive

        return drive

    expected = []
    for stream, name in ((STREAM_GC, "GC"), (STREAM_HOT, "hot"), (STREAM_COLD, "cold")):
        ok = await taken(dut.pool_req_valid, dut.pool_req_ready, stream_request(stream))
        assert ok, f"{name} stream refused with {len(pool)} free before mounted"
        expected.append(pool.pop(0))
    ok = await taken(dut.checkpoint_pool_valid, dut.checkpoint_pool_ready, lambda: None)
    assert ok, f"checkpoint refused with {len(pool)} free before mounted"
    checkpoint = [pool.pop(0)]
    await ClockCycles(dut.clk, 3)
    assert harness.grants == expected, f"grants {harness.grants}, expected {expected}"
    assert harness.checkpoint_grants == checkpoint, f"checkpoint grants {harness.checkpoint_grants}"
    assert int(dut.pool_count.value) == len(pool) == reserve - 1
    assert int(dut.pool_low.value) == 1, "low-water mark not shown below the reserve"

    # once mounted the reserve rules hold again, and a checkpoint waiting below the reserve lets a
    # re-drive through
    async def refused(ready, cycles=10):
        result = True
        for _ in range(cycles):
            await ReadOnly()
            result &= int(ready.value) == 0
            await FallingEdge(dut.clk)
        return result

    await FallingEdge(dut.clk)
    dut.mounted.value = 1
    for stream, name in ((STREAM_HOT, "hot"), (STREAM_COLD, "cold"), (STREAM_GC, "GC")):
        dut.pool_req_stream.value = stream
        assert await refused(dut.pool_req_ready), f"{name} stream granted below the reserve once mounted"
    dut.checkpoint_pool_valid.value = 1
    assert await refused(dut.checkpoint_pool_ready), "checkpoint granted below the reserve once mounted"
    ok = await taken(dut.pool_req_valid, dut.pool_req_ready, stream_request(STREAM_GC, redrive=1))
    assert ok, "re-drive refused once mounted"
    expected.append(pool.pop(0))
    await ClockCycles(dut.clk, 3)
    assert harness.grants == expected, f"grants {harness.grants}, expected {expected}"
    assert harness.checkpoint_grants == checkpoint


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pool_empty_before_mounted(dut):
    """Before mounted, a request that finds the pool empty and no superblock queued in the erase
    gate raises o_no_superblock for as long as it waits, a superblock still queued in the gate
    keeps it low until it leaves and is granted, and a protected one in the gate does not. Once
    mounted, the same requests wait without it. A request is never withdrawn while it waits."""
    dead = range(ROOT_SBS, NUM_SBS - 5)
    harness = await start(dut, 46, dead=dead)
    pool = list(harness.format_order)
    samples = []

    async def sample():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            samples.append((int(dut.no_superblock.value), int(dut.checkpoint_pool_ready.value)))

    cocotb.start_soon(sample())

    # one superblock queued in the gate and one held there by protection, both shut
    queued, protected = await harness.open_sbs(2)
    pool = pool[2:]
    await harness.close(queued)
    await harness.close(protected)
    await harness.update(UPDATE_UNPROTECT, queued)
    await ClockCycles(dut.clk, 4)
    assert int(dut.gated_count.value) == 2
    assert not any(flag for flag, _ in samples), "o_no_superblock raised while mounted"

    # unmounted, the streams take the rest of the pool
    await FallingEdge(dut.clk)
    dut.mounted.value = 0
    for stream in (STREAM_GC, STREAM_HOT, STREAM_COLD):

        def drive(stream=stream):
            dut.pool_req_stream.value = stream

        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)
    await ClockCycles(dut.clk, 4)
    assert harness.grants[-3:] == pool, f"grants {harness.grants}, expected {pool} last"
    assert int(dut.pool_count.value) == 0
    assert not any(flag for flag, _ in samples), "o_no_superblock raised while the pool held superblocks"

    # a checkpoint request waits for the queued superblock, and is granted it once the gate opens
    shut = []

    async def open_later():
        await ClockCycles(dut.clk, 50, rising=False)
        shut.extend(samples)
        await harness.open_gate()

    cocotb.start_soon(open_later())
    await harness.handshake(dut.checkpoint_pool_valid, dut.checkpoint_pool_ready, lambda: None)
    assert len(shut) >= 50 and not any(flag or ready for flag, ready in shut), "checkpoint request not waiting for the gate"
    assert harness.freed_order() == [queued], f"superblocks freed {harness.freed_order()}"
    await ClockCycles(dut.clk, 4)
    assert harness.checkpoint_grants == [queued], f"checkpoint grants {harness.checkpoint_grants}, expected [{queued}]"
    assert not any(flag for flag, _ in samples), "o_no_superblock raised while the gate held a queued superblock"

    # pool and gate queue empty, with a protected superblock still gated: nothing can come
    await ClockCycles(dut.clk, 20)
    assert int(dut.gated_count.value) == 1
    await FallingEdge(dut.clk)
    dut.checkpoint_pool_valid.value = 1
    mark = len(samples)
    await ClockCycles(dut.clk, 20, rising=False)
    held = samples[mark:]
    assert held and all(flag and not ready for flag, ready in held), f"checkpoint request with nothing to come: {held}"
    dut.pool_req_stream.value = STREAM_HOT
    dut.pool_req_valid.value = 1
    mark = len(samples)
    await ClockCycles(dut.clk, 20, rising=False)
    held = samples[mark:]
    assert held and all(flag and not ready for flag, ready in held), f"stream and checkpoint requests with nothing to come: {held}"

    # once mounted, both wait without it
    dut.mounted.value = 1
    mark = len(samples)
    await ClockCycles(dut.clk, 20, rising=False)
    held = samples[mark:]
    assert held and not any(flag or ready for flag, ready in held), f"requests once mounted: {held}"
    await ReadOnly()
    assert int(dut.pool_req_ready.value) == 0, "stream request granted from an empty pool"
    assert harness.grants[-3:] == pool and harness.checkpoint_grants == [queued]

    # the requests end with a reset, because a waiting request is never withdrawn
    await FallingEdge(dut.clk)
    await harness.reset()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def gate_waits_for_holding_table(dut):
    # A gated superblock that a holding-table entry names stays in the gate, and the ones queued
    # behind it wait too. The table's answer is registered, as in the allocator.
    harness = await start(dut, 44)
    held = set()

    async def holding_table():
        while True:
            await RisingEdge(dut.clk)
            dut.gate_held.value = int(int(dut.gate_sb.value) in held)

    cocotb.start_soon(holding_table())
    def drive():
        dut.pool_req_stream.value = STREAM_GC

    granted = []
    for _ in range(3):
        granted.append(harness.format_order[len(granted)])
        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive)
    first, second, third = granted
    # an open protects, and only a committed checkpoint's unprotect lets a superblock leave the gate
    for sb in granted:
        await harness.update(UPDATE_UNPROTECT, sb)
    held.add(first)
    mark = len(harness.gate.freed)
    for sb in (first, second):
        await harness.close(sb)
    await harness.open_gate()
    await ClockCycles(dut.clk, 8 * GATE_OPEN_LIMIT)
    assert harness.freed_order(mark) == [], f"left the gate while held: {harness.freed_order(mark)}"
    held.discard(first)
    held.add(third)
    await harness.wait_freed([first, second], 2 * GATE_OPEN_LIMIT, since=mark)
    assert harness.freed_order(mark) == [first, second], harness.freed_order(mark)

    # a superblock named before it reaches the head waits there
    mark = len(harness.gate.freed)
    await harness.close(third)
    await ClockCycles(dut.clk, 8 * GATE_OPEN_LIMIT)
    assert harness.freed_order(mark) == [], "left the gate while held"
    held.clear()
    await harness.wait_freed([third], 2 * GATE_OPEN_LIMIT, since=mark)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_in_traffic(dut):
    harness = await start(dut, 51)
    harness.latency(0.3)
    pick = hot_targets([4, 7], 2)

    async def traffic():
        while True:
            await harness.send_op(pick(), pick())

    task = cocotb.start_soon(traffic())
    await ClockCycles(dut.clk, 300)
    task.cancel()
    await harness.reset(cycles=3)

    # format clears DRAM before the unit's own sweep
    harness.ram.mem.clear()

    # first cycle after reset: the pool is empty, so a GC request would be refused
    dut.pool_req_stream.value = STREAM_GC
    await ReadOnly()
    assert int(dut.pool_req_ready.value) == 0, "grant from an empty pool after reset"
    assert int(dut.pool_count.value) == 0
    await FallingEdge(dut.clk)

    # every record reads as a free superblock with no count until format writes it
    for sb in (4, 7, 0, NUM_SBS - 1):
        report = await harness.read_sb(sb)
        assert report == {"sb": sb, "count": 0, "state": SB_FREE, "protected": 0, "generation": 0, "epoch": 0}, (
            f"superblock {sb} after reset: {report}"
        )
    model = BitmapModel()
    await harness.format()
    for _ in range(400):
        clear_ppa, set_ppa = pick(), pick()
        model.apply(clear_ppa, False)
        model.apply(set_ppa, True)
        await harness.send_op(clear_ppa, set_ppa)
    await harness.wait_idle()
    await harness.check_bitmap(model, [4, 7])


class RecordModel:
    """Each superblock's record as the events should show it, from the operations accepted."""

    def __init__(self, harness, epoch_closes):
        self.harness = harness
        self.epoch_closes = epoch_closes
        self.records = {}
        self.closes = 0
        self.checked = 0
        self.accepted = []
        self.leaves = []

    def after_format(self, dead=()):
        for sb in range(NUM_SBS):
            state = SB_ROOT if sb < ROOT_SBS else SB_QUARANTINE if sb in dead else SB_FREE
            self.records[sb] = (0, state, 0, 0)
        self.checked = len(self.harness.events)

    def check(self):
        """Walk the new events in order: each must start from the record the last one left."""
        events = self.harness.events
        for event in events[self.checked :]:
            sb = event["sb"]
            assert event["previous"] == self.records[sb], (
                f"event {event} does not follow the record {self.records[sb]} of superblock {sb}"
            )
            count, state, protected, epoch = event["previous"]
            kind = event["kind"]
            epoch_end = 0
            if kind != OP_COUNT:
                accepted = self.accepted[0] if self.accepted else None
                # An operation's event leaves two cycles after its issue. Times are floats in ns, so
                # they are compared to within a fraction of a cycle.
                if accepted is not None and accepted[:2] == (kind, sb) and abs(accepted[3] + 15 - event["time"]) < 1:
                    self.accepted.pop(0)
                else:
                    # the only operation the unit issues itself is a leave from the gate
                    assert kind == OP_STATE, f"event {event} differs from the operations accepted {self.accepted}"
                    accepted = (OP_STATE, sb, None)
                    self.leaves.append(sb)
            if kind == OP_CLOSE:
                # a superblock closed with no valid slot goes to the gate at once
                state = SB_GATED if count == 0 else SB_CLOSED
                epoch = (self.closes // self.epoch_closes) % 256
                self.closes += 1
                epoch_end = int(self.closes % self.epoch_closes == 0)
            elif kind == OP_UNPROTECT:
                protected = 0
            elif kind == OP_PROTECT:
                protected = 1
            elif kind == OP_OPEN:
                state = SB_OPEN
                protected = 1
            elif kind == OP_STATE:
                requested = accepted[2]
                if requested is None:
                    if state == SB_GATED and not protected:
                        state = SB_FREE
                elif state == SB_GATED or requested == SB_FREE:
                    pass
                elif requested != SB_GATED or state in (SB_CLOSED, SB_COLLECTING, SB_CHECKPOINT):
                    state = requested
            elif kind == OP_COUNT:
                count = event["info"][0]
                if count == 0 and state == SB_CLOSED:
                    state = SB_GATED
            else:
                raise AssertionError(f"unexpected event {event}")
            info = event["info"]
            assert info == (count, state, protected, epoch), f"event {event}, expected {(count, state, protected, epoch)}"
            assert event["epoch_end"] == epoch_end, f"epoch end {event['epoch_end']} on {event}"
            self.records[sb] = event["info"]
        self.checked = len(events)
        assert not self.accepted, f"operations accepted with no event {self.accepted}"


async def accept_monitor(harness, model):
    """Record closes, state updates and pool grants in the order the tracker takes them."""
    dut = harness.dut
    kinds = {UPDATE_STATE: OP_STATE, UPDATE_PROTECT: OP_PROTECT, UPDATE_UNPROTECT: OP_UNPROTECT}
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst_n.value) == 0:
            continue
        if int(dut.closed_valid.value) and int(dut.closed_ready.value):
            model.accepted.append((OP_CLOSE, int(dut.closed_sb.value), None, get_sim_time("ns")))
        if int(dut.update_valid.value) and int(dut.update_ready.value):
            model.accepted.append(
                (
                    kinds[int(dut.update_kind.value)],
                    int(dut.update_sb.value),
                    int(dut.update_state.value),
                    get_sim_time("ns"),
                )
            )
        if int(dut.pool_grant_valid.value):
            model.accepted.append((OP_OPEN, int(dut.pool_grant_sb.value), None, get_sim_time("ns")))


async def stream(harness, valid, ready, items, drive, gap=0.0):
    """Back-to-back transfers, each held until taken, with an optional random gap."""
    dut = harness.dut
    await FallingEdge(dut.clk)
    for item in items:
        drive(item)
        valid.value = 1
        while True:
            await ReadOnly()
            taken = int(ready.value)
            await FallingEdge(dut.clk)
            if taken:
                break
        valid.value = 0
        while random.random() < gap:
            await FallingEdge(dut.clk)


async def room_pattern(harness, cycles, low_share):
    """Hold room low in long stretches, as a selector whose queue has backed up."""
    dut = harness.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if random.random() < 0.1:
            dut.event_room.value = int(random.random() > low_share)
    await FallingEdge(dut.clk)
    dut.event_room.value = 1


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def close_epochs(dut):
    """Closes back to back across epoch ends take the epoch of their own issue."""
    harness = await start(dut, 61)
    model = RecordModel(harness, 2)
    model.after_format()
    cocotb.start_soon(accept_monitor(harness, model))
    dut.epoch_closes.value = 2
    await FallingEdge(dut.clk)
    harness.reserve = 0
    dut.reserve.value = 0
    for _ in range(NUM_SBS - ROOT_SBS):

        def drive_stream():
            dut.pool_req_stream.value = STREAM_GC
            dut.pool_req_redrive.value = 1

        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive_stream)
    await ClockCycles(dut.clk, 4)
    opened = list(harness.grants)
    assert len(opened) == NUM_SBS - ROOT_SBS

    def drive_close(sb):
        dut.closed_sb.value = sb

    # every cycle a close, so each epoch end has another close one and two cycles after it
    await FallingEdge(dut.clk)
    begin = get_sim_time("ns")
    await stream(harness, dut.closed_valid, dut.closed_ready, opened, drive_close)
    assert get_sim_time("ns") - begin == 10 * (len(opened) + 1), "closes were not back to back"
    await ClockCycles(dut.clk, 8)
    model.check()
    assert model.closes == len(opened)
    # the record, as a later enrolment reads it, holds the epoch of the close's own issue
    # each was closed with a count of zero, so it waits at the gate, protected since its open
    for index, sb in enumerate(opened):
        report = await harness.read_sb(sb, reader=index % 3)
        assert report["state"] == SB_GATED and report["epoch"] == index // 2, (
            f"close {index} of superblock {sb}: {report}"
        )


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def event_room_burst(dut):
    """A checkpoint's unprotects, closes, pool grants and count changes meet a selector that has
    no room for long stretches. No event is lost, reordered or sent without room, and nothing
    stalls for good."""
    harness = await start(dut, 71)
    harness.latency(0.2)
    model = RecordModel(harness, 3)
    model.after_format()
    cocotb.start_soon(accept_monitor(harness, model))
    dut.epoch_closes.value = 3
    bitmap = BitmapModel()
    harness.reserve = 0
    dut.reserve.value = 0
    pool = NUM_SBS - ROOT_SBS
    opened = harness.grants

    # re-drive requests, which may empty the pool
    def drive_stream():
        dut.pool_req_stream.value = STREAM_GC
        dut.pool_req_redrive.value = 1

    # open and close half the superblocks, so the checkpoint has work
    for _ in range(pool // 2):
        await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive_stream)
    await ClockCycles(dut.clk, 4)
    first = list(opened)
    await stream(harness, dut.closed_valid, dut.closed_ready, first, lambda sb: setattr(dut.closed_sb, "value", sb))
    await ClockCycles(dut.clk, 8)
    model.check()

    room_task = cocotb.start_soon(room_pattern(harness, 6000, 0.7))

    def drive_update(item):
        kind, sb, state = item
        dut.update_kind.value = kind
        dut.update_sb.value = sb
        dut.update_state.value = state

    # the checkpoint ends protection on every closed superblock, one a cycle
    unprotects = [(UPDATE_UNPROTECT, sb, 0) for sb in first]
    updates = cocotb.start_soon(stream(harness, dut.update_valid, dut.update_ready, unprotects, drive_update))

    # the streams keep taking and closing superblocks meanwhile
    async def streams():
        for _ in range(pool - pool // 2):
            await harness.handshake(dut.pool_req_valid, dut.pool_req_ready, drive_stream)
        await ClockCycles(dut.clk, 4)
        later = opened[len(first) :]
        await stream(harness, dut.closed_valid, dut.closed_ready, later, lambda sb: setattr(dut.closed_sb, "value", sb), gap=0.3)

    stream_task = cocotb.start_soon(streams())

    # and host writes change counts
    pick = hot_targets(first, 3)

    async def writes():
        for _ in range(600):
            clear_ppa, set_ppa = pick(), pick()
            bitmap.apply(clear_ppa, False)
            bitmap.apply(set_ppa, True)
            await harness.send_op(clear_ppa, set_ppa)

    write_task = cocotb.start_soon(writes())

    # with no room at all, a read is still served and no event is sent
    await ClockCycles(dut.clk, 300)
    room_task.cancel()
    await FallingEdge(dut.clk)
    dut.event_room.value = 0
    await ClockCycles(dut.clk, EVENT_LATENCY + 1)
    sent = len(harness.events)
    report = await harness.read_sb(first[0], reader=2)
    assert report["sb"] == first[0]
    await ClockCycles(dut.clk, 200)
    assert len(harness.events) == sent, "event sent while there was no room"
    room_task = cocotb.start_soon(room_pattern(harness, 6000, 0.7))

    await updates
    await stream_task
    await write_task
    room_task.cancel()
    await FallingEdge(dut.clk)
    dut.event_room.value = 1
    await harness.wait_idle()
    low = harness.room_history.count(0)
    dut._log.info("%d events, %d cycles without room", len(harness.events), low)
    assert low > 200, "room was hardly ever low"
    model.check()
    assert model.closes == NUM_SBS - ROOT_SBS
    for sb in range(ROOT_SBS, NUM_SBS):
        report = await harness.read_sb(sb)
        count, state, protected, epoch = model.records[sb]
        assert (report["count"], report["state"], report["protected"], report["epoch"]) == (
            count,
            state,
            protected,
            epoch,
        ), f"superblock {sb}: {report}, events left {model.records[sb]}"
        assert report["count"] == bitmap.counts[sb], f"superblock {sb} count {report['count']}"



async def queued_at(harness, sb, since=0):
    """Cycle and bound of the one queueing of sb after the first since, waiting for its event."""
    for _ in range(EVENT_LATENCY + 2):
        entries = [(cycle, bound) for cycle, queued, bound in harness.gate.queue_log[since:] if queued == sb]
        if entries:
            break
        await RisingEdge(harness.dut.clk)
    assert len(entries) == 1, f"superblock {sb} queued {len(entries)} times"
    return entries[0]


async def gate_harness(dut, seed):
    harness = await start(dut, seed)
    model = RecordModel(harness, EPOCH_CLOSES)
    model.after_format()
    cocotb.start_soon(accept_monitor(harness, model))
    return harness, model


async def die_epochs(harness, hold):
    """The die port's drained level: low for hold cycles after each flip, as reads of the old
    epoch finish. The level follows a flip one cycle late, as through a register stage."""
    dut = harness.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.epoch_flip.value):
            await FallingEdge(dut.clk)
            dut.epoch_drained.value = 0
            await ClockCycles(dut.clk, hold)
            await FallingEdge(dut.clk)
            dut.epoch_drained.value = 1


async def journal_barrier(harness, delay):
    """Take the next gate barrier after holding ready low for delay cycles."""
    dut = harness.dut
    count = len(harness.gate.barriers)
    while not harness.gate.requests or harness.gate.requests[-1][1] is not None:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, delay)
    await FallingEdge(dut.clk)
    dut.gate_barrier_ready.value = 1
    while len(harness.gate.barriers) == count:
        await FallingEdge(dut.clk)
    dut.gate_barrier_ready.value = 0
    return harness.gate.barriers[-1]


async def journal_durable(harness, target):
    """Durability reaches target, and the barrier done pulse follows a cycle later."""
    dut = harness.dut
    await FallingEdge(dut.clk)
    dut.durable_seq.value = target
    await FallingEdge(dut.clk)
    dut.gate_barrier_done.value = 1
    await FallingEdge(dut.clk)
    dut.gate_barrier_done.value = 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gate_count_to_zero(dut):
    """A closed superblock whose last valid slot is cleared enters the gate and reaches the pool only
    once its clearing records are durable and a flip made after it entered has drained."""
    harness, model = await gate_harness(dut, 81)
    [sb] = await harness.open_sbs(1)
    slots = [ppa(die, 1, sb, 7, slot) for die in range(2) for slot in range(2)]
    for value in slots:
        await harness.send_op(None, value)
    await harness.wait_idle()
    await harness.close(sb)
    await harness.update(UPDATE_UNPROTECT, sb)
    report = await harness.read_sb(sb)
    assert report["state"] == SB_CLOSED and report["count"] == len(slots), report

    # the bound crosses zero, so only a modular compare takes it as newer than the durable sequence
    bound = (SEQ_BASE + 0x140) & 0xFFFF_FFFF
    await FallingEdge(dut.clk)
    dut.seq_next.value = bound
    for value in slots:
        await harness.send_op(value, None)
    await harness.wait_idle()
    report = await harness.read_sb(sb)
    assert report["state"] == SB_GATED and report["count"] == 0, report
    assert [entered for _, entered in harness.gate.entered] == [sb]
    assert (await queued_at(harness, sb))[1] == bound
    assert int(dut.gated_count.value) == 1
    pool = int(dut.pool_count.value)

    # no drained epoch and nothing durable: no flip and no leave
    await ClockCycles(dut.clk, 200)
    assert harness.gate.flips == [] and harness.gate.freed == []

    # the epoch drains: one flip, and the superblock still waits for durability
    await FallingEdge(dut.clk)
    dut.epoch_drained.value = 1
    await ClockCycles(dut.clk, 200)
    assert len(harness.gate.flips) == 1, f"flips in cycles {harness.gate.flips}"
    assert harness.gate.freed == []

    # one short of the bound is not durable, whatever the distance from zero
    await FallingEdge(dut.clk)
    dut.durable_seq.value = (bound - 1) & 0xFFFF_FFFF
    await ClockCycles(dut.clk, 100)
    assert harness.gate.freed == [] and int(dut.pool_count.value) == pool
    await FallingEdge(dut.clk)
    dut.durable_seq.value = bound
    await harness.wait_freed([sb], GATE_LEAVE_LATENCY + 1, since=0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.pool_count.value) == pool + 1
    assert int(dut.gated_count.value) == 0
    report = await harness.read_sb(sb)
    assert report["state"] == SB_FREE and report["protected"] == 0, report
    assert len(harness.gate.flips) == 1, "a flip with nothing waiting for it"
    model.check()
    assert model.leaves == [sb]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gate_entries_and_protection(dut):
    """Close with a count of zero, a victim emptied by GC clears, the GC engine's GATED and a
    superseded checkpoint superblock all enter the gate. A protected superblock waits there without
    holding up the others, and one protected again while queued is skipped."""
    harness, model = await gate_harness(dut, 82)
    closed_zero, victim, checkpoint, skipped, behind = await harness.open_sbs(5)
    await harness.open_gate()
    pool = int(dut.pool_count.value)

    # closed with no valid slot while still protected from its open: it enters and waits
    await harness.close(closed_zero)
    report = await harness.read_sb(closed_zero)
    assert report["state"] == SB_GATED and report["protected"] == 1, report

    # a victim whose last valid slot GC clears stays COLLECTING, because the walk may still have
    # reads and clears in flight, and reaches the gate by the engine's GATED at the walk end
    slot = ppa(1, 2, victim, 11, 3)
    await harness.send_op(None, slot)
    await harness.wait_idle()
    await harness.close(victim)
    await harness.update(UPDATE_UNPROTECT, victim)
    await harness.update(UPDATE_STATE, victim, SB_COLLECTING)
    await harness.send_victim(slot)
    await harness.wait_idle()
    await ClockCycles(dut.clk, 20)
    report = await harness.read_sb(victim)
    assert report["state"] == SB_COLLECTING and report["count"] == 0, report
    assert int(dut.pool_count.value) == pool, "an emptied victim left before its walk ended"
    await harness.update(UPDATE_STATE, victim, SB_GATED)
    await harness.wait_freed([victim], GATE_OPEN_LIMIT, since=0)
    await ClockCycles(dut.clk, 20)
    report = await harness.read_sb(victim)
    assert report["state"] == SB_FREE, report
    assert int(dut.pool_count.value) == pool + 1, "superblock pushed to the pool twice"

    # a superseded checkpoint superblock
    mark = len(harness.gate.freed)
    await harness.update(UPDATE_STATE, checkpoint, SB_CHECKPOINT)
    await harness.update(UPDATE_UNPROTECT, checkpoint)
    await harness.update(UPDATE_STATE, checkpoint, SB_GATED)
    await harness.wait_freed([checkpoint], GATE_OPEN_LIMIT, since=mark)
    report = await harness.read_sb(closed_zero)
    assert report["state"] == SB_GATED and report["protected"] == 1, "a protected superblock left the gate"

    # one superblock is queued and protected again while records are not yet durable, and another
    # is queued behind it. Once durable, the first is skipped and the second leaves.
    durable = int(dut.durable_seq.value)
    await FallingEdge(dut.clk)
    dut.seq_next.value = (durable + 0x10) & 0xFFFF_FFFF
    mark = len(harness.gate.freed)
    await harness.close(skipped)
    await harness.update(UPDATE_UNPROTECT, skipped)
    await harness.update(UPDATE_PROTECT, skipped)
    await harness.close(behind)
    await harness.update(UPDATE_UNPROTECT, behind)
    await ClockCycles(dut.clk, 100)
    assert harness.freed_order(mark) == []
    await FallingEdge(dut.clk)
    dut.durable_seq.value = int(dut.seq_next.value)
    await harness.wait_freed([behind], 2 * GATE_OPEN_LIMIT, since=mark)
    await ClockCycles(dut.clk, 50)
    assert harness.freed_order(mark) == [behind]
    report = await harness.read_sb(skipped)
    assert report["state"] == SB_GATED and report["protected"] == 1, report
    assert int(dut.gated_count.value) == 2

    # both protected ones leave once unprotected, in that order
    mark = len(harness.gate.freed)
    await harness.update(UPDATE_UNPROTECT, closed_zero)
    await harness.update(UPDATE_UNPROTECT, skipped)
    await harness.wait_freed([closed_zero, skipped], 2 * GATE_OPEN_LIMIT, since=mark)
    assert harness.freed_order(mark) == [closed_zero, skipped]
    await ClockCycles(dut.clk, 4)
    assert int(dut.gated_count.value) == 0
    assert int(dut.pool_count.value) == pool + 5
    model.check()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gate_timeout_barrier(dut):
    """A superblock that waits for durability longer than the timeout asks the journal for one
    barrier with its bound as the target, and the next waits for that barrier's done."""
    harness, model = await gate_harness(dut, 83)
    first, second, third = await harness.open_sbs(3)
    timeout = 40
    await FallingEdge(dut.clk)
    dut.gate_timeout.value = timeout
    dut.epoch_drained.value = 1
    bounds = [(SEQ_BASE + offset) & 0xFFFF_FFFF for offset in (0x80, 0x120, 0x200)]

    dut.seq_next.value = bounds[0]
    await harness.close(first)
    await harness.update(UPDATE_UNPROTECT, first)
    queued, _ = await queued_at(harness, first)
    dut.seq_next.value = bounds[1]
    await harness.close(second)
    await harness.update(UPDATE_UNPROTECT, second)
    cycle, target = await journal_barrier(harness, 10)
    requested = harness.gate.requests[-1][0]
    assert timeout < requested - queued <= timeout + GATE_BARRIER_LATENCY, (
        f"barrier asked {requested - queued} cycles after the superblock was queued"
    )
    assert target == bounds[0]
    assert cycle - requested >= 10, "barrier taken before ready"

    # one barrier at a time: the second superblock has timed out too, but waits behind the first
    await ClockCycles(dut.clk, 3 * timeout)
    assert len(harness.gate.requests) == 1 and harness.gate.freed == []
    await journal_durable(harness, bounds[0])
    await harness.wait_freed([first], GATE_LEAVE_LATENCY + 2, since=0)
    left = harness.gate.freed[-1][0]
    cycle, target = await journal_barrier(harness, 0)
    requested = harness.gate.requests[-1][0]
    assert target == bounds[1]
    assert requested > harness.gate.dones[-1], "second barrier before the first one's done"
    assert requested - left <= GATE_NEXT_LATENCY + GATE_BARRIER_LATENCY, (
        f"second barrier {requested - left} cycles after the first superblock left"
    )
    await journal_durable(harness, bounds[1])
    await harness.wait_freed([second], GATE_LEAVE_LATENCY + 2, since=0)

    # a timeout of zero acts as one
    await FallingEdge(dut.clk)
    dut.gate_timeout.value = 0
    dut.seq_next.value = bounds[2]
    mark = len(harness.gate.queue_log)
    await harness.close(third)
    await harness.update(UPDATE_UNPROTECT, third)
    queued, _ = await queued_at(harness, third, since=mark)
    cycle, target = await journal_barrier(harness, 0)
    requested = harness.gate.requests[-1][0]
    assert 1 < requested - queued <= 1 + GATE_BARRIER_LATENCY, f"barrier {requested - queued} cycles after queueing"
    assert target == bounds[2]
    await journal_durable(harness, bounds[2])
    await harness.wait_freed([third], GATE_LEAVE_LATENCY + 2, since=0)
    assert len(harness.gate.barriers) == 3
    model.check()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gate_read_epochs(dut):
    """One flip serves every superblock queued before it, and a flip that has not drained holds
    the gate, while a superblock queued after it waits for the next flip."""
    harness, model = await gate_harness(dut, 84)
    sbs = await harness.open_sbs(5)
    early, late = sbs[:3], sbs[3]
    hold = 300
    cocotb.start_soon(die_epochs(harness, hold))
    await FallingEdge(dut.clk)
    dut.durable_seq.value = int(dut.seq_next.value)

    # reads of the epoch before are still out, so nothing flips
    for sb in early:
        await harness.close(sb)
        await harness.update(UPDATE_UNPROTECT, sb)
    await ClockCycles(dut.clk, 100)
    assert harness.gate.flips == [] and harness.gate.freed == []

    await FallingEdge(dut.clk)
    dut.epoch_drained.value = 1
    await ClockCycles(dut.clk, FLIP_LATENCY + 2)
    assert len(harness.gate.flips) == 1
    flip = harness.gate.flips[0]

    # queued after the flip: it needs a flip of its own
    await harness.close(late)
    await harness.update(UPDATE_UNPROTECT, late)
    await ClockCycles(dut.clk, hold - 100)
    assert harness.gate.freed == [], "superblock left before its flip drained"
    assert len(harness.gate.flips) == 1, "second flip before the first drained"

    await harness.wait_freed(early, 3 * GATE_OPEN_LIMIT + hold, since=0)
    assert harness.freed_order()[:3] == early
    assert all(cycle > flip + hold for cycle, _ in harness.gate.freed)
    await harness.wait_freed([late], 2 * GATE_OPEN_LIMIT + hold, since=0)
    assert len(harness.gate.flips) == 2, f"flips in cycles {harness.gate.flips}"
    assert harness.gate.freed[-1][0] > harness.gate.flips[1] + hold
    model.check()
    assert model.leaves == early + [late]



@cocotb.test(timeout_time=400, timeout_unit="us")
async def gate_random(dut):
    """Superblocks cycle through the pool, writes, close, clears and the gate while protection,
    durability, read epochs, barriers and selector room change at random. Every leave obeys the
    gate rules, and every queued superblock leaves once records are durable and reads drain."""
    harness, model = await gate_harness(dut, 85)
    harness.latency(0.2)
    harness.reserve = 0
    dut.reserve.value = 0
    await FallingEdge(dut.clk)
    dut.gate_timeout.value = 60
    dut.epoch_drained.value = 1
    cocotb.start_soon(die_epochs(harness, 40))
    pool = int(dut.pool_count.value)
    mask = 0xFFFF_FFFF

    async def sequence():
        while True:
            await FallingEdge(dut.clk)
            seq_next = int(dut.seq_next.value)
            durable = int(dut.durable_seq.value)
            dut.seq_next.value = (seq_next + random.randrange(3)) & mask
            if random.random() < 0.02:
                lag = (seq_next - durable) & mask
                dut.durable_seq.value = (durable + random.randrange(lag + 1)) & mask

    async def journal():
        while True:
            _, target = await journal_barrier(harness, random.randrange(20))
            await ClockCycles(dut.clk, random.randrange(100))
            durable = int(dut.durable_seq.value)
            if not seq_reached(durable, target):
                await journal_durable(harness, target)
            else:
                await FallingEdge(dut.clk)
                dut.gate_barrier_done.value = 1
                await FallingEdge(dut.clk)
                dut.gate_barrier_done.value = 0

    background = [cocotb.start_soon(sequence()), cocotb.start_soon(journal())]
    room = cocotb.start_soon(room_pattern(harness, 30000, 0.3))
    opened = 0
    freed = 0
    for _ in range(8):
        mark = len(harness.gate.freed)
        sbs = await harness.open_sbs(min(6, int(dut.pool_count.value)))
        opened += len(sbs)
        slots = {}
        for sb in sbs:
            places = random.sample([(die, plane, page) for die in range(NUM_DIES) for plane in range(2) for page in range(3)], 3)
            slots[sb] = [ppa(die, plane, sb, page, random.randrange(4)) for die, plane, page in places][: random.randrange(4)]
            for value in slots[sb]:
                await harness.send_op(None, value)
        await harness.wait_idle()
        for sb in sbs:
            await harness.close(sb)

        # each superblock is unprotected, emptied and maybe protected again, in a random order
        steps = []
        for sb in sbs:
            mine = [("unprotect", sb), ("empty", sb)]
            random.shuffle(mine)
            if random.random() < 0.3:
                mine.insert(random.randrange(1, 3), ("protect", sb))
                mine.append(("unprotect", sb))
            steps.append(mine)
        while any(steps):
            mine = random.choice([item for item in steps if item])
            action, sb = mine.pop(0)
            if action == "unprotect":
                await harness.update(UPDATE_UNPROTECT, sb)
            elif action == "protect":
                await harness.update(UPDATE_PROTECT, sb)
            else:
                for value in slots[sb]:
                    if random.random() < 0.5:
                        await harness.send_victim(value)
                    else:
                        await harness.send_op(value, None)
            await ClockCycles(dut.clk, random.randrange(30))
        await harness.wait_idle()
        await harness.wait_freed(sbs, 4000, since=mark)
        freed += len(sbs)

    room.cancel()
    for task in background:
        task.cancel()
    await FallingEdge(dut.clk)
    dut.event_room.value = 1
    await ClockCycles(dut.clk, 20)
    assert harness.gate.queued == {}, f"superblocks left at the gate {harness.gate.queued}"
    assert int(dut.gated_count.value) == len(harness.gate.gated) == 0
    assert int(dut.pool_count.value) == pool - opened + freed
    assert len(harness.gate.barriers) > 0 and len(harness.gate.flips) > 1
    dut._log.info(
        "%d leaves, %d flips, %d barriers", len(harness.gate.freed), len(harness.gate.flips), len(harness.gate.barriers)
    )
    model.check()


def test_valid_tracker():
    parameters = {"NUM_DIES": NUM_DIES, "NUM_PLANES": NUM_PLANES, "NUM_SBS": NUM_SBS, "WORDS": WORDS,
                  "CHECKPOINT_ALLOWANCE": CHECKPOINT_ALLOWANCE}
    shell = Path(__file__).with_name("tb_valid_tracker.sv")
    run_unit("tb_valid_tracker", "test_valid_tracker", "unit_valid", ["valid.f"], [shell], parameters, seed=7, expected=16)
