import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly

from gc_env import BBT_PAGE, BITMAP_PAGE, PAD_CYCLES, POISON, Bench
from gc_model import (
    CLOSED,
    COLLECTING,
    ERASED,
    GATED,
    OK,
    OPEN,
    QUARANTINE,
    UNCORRECTABLE,
    Geometry,
    Pacing,
    RefreshQueue,
    bit_index,
    grant,
    member_planes,
    ppa,
    ppa_fields,
)

from tb.runner import run_unit

REDUCED = {"NUM_DIES": 12, "NUM_PLANES": 2, "NUM_SBS": 32, "NUM_WLS": 3, "NUM_LBAS": 6000}
FULL = {"NUM_DIES": 64, "NUM_PLANES": 4, "NUM_SBS": 1024, "NUM_WLS": 682, "NUM_LBAS": 1_875_000_000}
REDUCED_TESTS = ["walk_quiet", "relocation_races", "orphans_and_lost", "failed_poison_clears",
                 "buffered_sets", "gate_entry_window", "pacing_thresholds", "refresh_requests",
                 "dram_errors", "reset_in_walk", "gc_stream_pad", "stalled_walk_pad", "stop_after_walk"]
FULL_TESTS = ["full_size_walk"]


def geometry():
    params = json.loads(os.environ["GC_GEOMETRY"])
    return Geometry(params["NUM_DIES"], params["NUM_PLANES"], params["NUM_SBS"], params["NUM_WLS"],
                    params["NUM_LBAS"])


async def start(dut, seed):
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start(start_high=False))
    bench = Bench(dut, geometry(), seed)
    await bench.reset()
    return bench


def lba_pool(bench, count=None):
    lbas = list(range(min(bench.geo.lbas, count or bench.geo.lbas)))
    bench.rng.shuffle(lbas)
    return lbas


def bad_plane(die, plane):
    return 1 << (die * 4 + plane)


def refresh_order(requests, states):
    """Superblocks the model walks for `requests` while the tracker shows `states`."""
    queue = RefreshQueue()
    for sb, generation in requests:
        queue.request(sb, generation)
    walked = []
    for _ in range(4 * len(requests)):
        if not queue.entries:
            break
        sb = queue.entries[0][0]
        state, generation = states[sb]
        if queue.decide(state, generation) == "start":
            walked.append(sb)
            states[sb] = (COLLECTING, generation)
    return walked, [entry[0] for entry in queue.entries]


def check_pacing(bench, model):
    model.step(bench.enable, bench.free, bench.gc_start, bench.gc_stop, walking=False, low=bench.pool_low)
    expected = model.active and not bench.victim_drought
    assert int(bench.dut.o_pacing.value) == int(expected), f"pacing at free pool {bench.free}"


async def walks(bench, count, limit=60000):
    target = len(bench.walks) + count
    await bench.run_until(lambda: len(bench.walks) >= target, limit, f"{count} walks")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def walk_quiet(dut):
    """Victims of several densities with nothing racing: the reads follow the model's walk
    exactly, every slot moves, each victim reaches the gate and earns the model's grant. The
    tracker never reports idle, as under steady host traffic, so each walk ends on its count."""
    bench = await start(dut, 11)
    bench.tracker_busy = True
    lbas = lba_pool(bench)
    for sb, density in ((8, 0.3), (9, 0.05), (10, 0.8), (11, 1.0)):
        bench.fill(sb, density, lbas)
    bench.bad[9] = bad_plane(1, 0) | bad_plane(7, 1)
    bench.free = 6
    await bench.run(2)
    bench.pacing.active = True
    bench.victims = [8, 9, 10, 11]
    await walks(bench, 4)
    for walk in bench.walks:
        bench.check_plan(walk)
        assert walk["state"] == GATED
    assert [walk["sb"] for walk in bench.walks] == [8, 9, 10, 11]
    await bench.settle()
    bench.check_map()
    assert int(dut.o_host_grant.value) == bench.pacing.counter == sum(bench.grants)
    assert bench.grants[1] == grant(bench.geo, member_planes(bench.geo, bench.bad[9]),
                                    bench.walks[1]["count"], 6, 8)
    assert bench.grants[3] == 0, "a full victim earns no grant"
    await bench.run(200)
    assert bench.no_victim_answers >= 1 and bench.checkpoints == bench.no_victim_answers
    for sb in (8, 9, 10, 11):
        assert bench.counts[sb] == 0 and bench.sbs[sb].state == GATED


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def relocation_races(dut):
    """Host overwrites and trims race relocations of the same LBAs: each compare-and-swap is
    decided at the map, a failed one clears the victim bit once, and counts follow the bits."""
    bench = await start(dut, 23)
    lbas = lba_pool(bench)
    victims = list(range(8, 14))
    for sb in victims:
        bench.fill(sb, bench.rng.uniform(0.2, 0.7), lbas)
    bench.host_lbas = [lba for lba, entry in bench.map.items() if ppa_fields(entry)[2] in victims]
    bench.host_rate = 0.05
    bench.race_rate = 0.3
    bench.take_rate_host = 0.2
    bench.free = 7
    await bench.run(2)
    bench.pacing.active = True
    bench.victims = list(victims)
    await walks(bench, len(victims), 200000)
    bench.host_rate = 0.0
    await bench.settle()
    bench.check_map()
    assert bench.races > 20, f"only {bench.races} races ran"
    assert bench.clears, "no relocation failed"
    for walk in bench.walks:
        assert walk["state"] == GATED, "every slot was moved or overwritten"
    assert int(dut.o_host_grant.value) == bench.pacing.counter
    assert bench.take_slots > 0
    dut._log.info("%d relocations, %d races, %d clears, %d host slots taken", len(bench.relocations),
                  bench.races, len(bench.clears), bench.take_slots)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def orphans_and_lost(dut):
    """Orphan slots are cleared (and released when their out-of-band LBA is out of range), and a
    lost slot is reported and leaves its victim quarantined."""
    bench = await start(dut, 37)
    lbas = lba_pool(bench)
    bench.fill(8, 0.4, lbas)
    bench.fill(9, 0.4, lbas)
    slots = list(bench.geo.slots())
    bench.rng.shuffle(slots)
    free = [(die, plane, page, slot) for die, plane, page, slot in slots
            if ppa(die, plane, 8, page, slot) not in bench.valid]
    out_of_range, stale, poisoned = free[0:3], free[3:6], free[6:8]
    for (die, plane, page, slot), lba in zip(out_of_range, (bench.geo.lbas, 0xFFFFFFFF, 9999)):
        value = ppa(die, plane, 8, page, slot)
        bench.nand[value] = (OK, lba, 5)
        bench.set_bit(value, True)
        bench.orphans.add(value)
    for die, plane, page, slot in stale:
        value = ppa(die, plane, 8, page, slot)
        lba = next(lba for lba, entry in bench.map.items() if ppa_fields(entry)[2] == 9)
        bench.nand[value] = (OK, lba, 1)
        bench.set_bit(value, True)
        bench.orphans.add(value)
    for die, plane, page, slot in poisoned:
        value = ppa(die, plane, 8, page, slot)
        lba = lbas.pop()
        bench.map[lba] = POISON | value
        bench.nand[value] = (OK, lba, 2)
        bench.set_bit(value, True)
        bench.orphans.add(value)
    broken = [entry for entry in bench.map.values() if ppa_fields(entry)[2] == 9][:3]
    bench.nand[broken[0]] = (UNCORRECTABLE, 0, 0)
    bench.nand[broken[1]] = (ERASED, 0, 0)
    bench.nand[broken[2]] = (UNCORRECTABLE, 0, 0)
    bench.broken.update(broken)
    bench.free = 8
    bench.victims = [8, 9]
    await walks(bench, 2)
    await bench.settle()
    assert bench.walks[0]["state"] == GATED and bench.walks[1]["state"] == QUARANTINE
    assert bench.quarantined == [9]
    assert sorted(bench.lost) == sorted(broken)
    assert len(bench.releases) == len(out_of_range)
    for value in bench.orphans:
        assert value not in bench.valid, f"orphan {value:#x} still set"
    assert bench.counts[9] == len(broken)
    bench.orphans -= bench.orphans
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def failed_poison_clears(dut):
    """A lost slot whose poison fails has its bit cleared by the engine, one whose poison succeeds
    loses its bit through the map change, and the walk ends only after every poison is answered,
    so a victim with no unreadable summary reaches the gate."""
    bench = await start(dut, 43)
    bench.lost_delay = (300, 700)
    lbas = lba_pool(bench)
    bench.fill(8, 0.3, lbas)
    bench.fill(9, 0.3, lbas)
    entries = [entry for entry in bench.map.values() if ppa_fields(entry)[2] == 8]
    poisoned, moved = entries[0], entries[1]
    lba_poisoned = next(lba for lba, entry in bench.map.items() if entry == poisoned)
    lba_moved = next(lba for lba, entry in bench.map.items() if entry == moved)
    bench.nand[poisoned] = (UNCORRECTABLE, 0, 0)
    bench.summary_lba[poisoned] = lba_poisoned
    bench.broken.add(poisoned)
    # the moved LBA's newest copy lies elsewhere, and its old slot stays set as an orphan
    bench.map[lba_moved] = bench.host_ppa()
    bench.nand[bench.map[lba_moved]] = (OK, lba_moved, bench.tags[lba_moved])
    bench.set_bit(bench.map[lba_moved], True)
    bench.nand[moved] = (ERASED, 0, 0)
    bench.summary_lba[moved] = lba_moved
    bench.orphans.add(moved)
    unreadable = next(entry for entry in bench.map.values() if ppa_fields(entry)[2] == 9)
    bench.nand[unreadable] = (UNCORRECTABLE, 0, 0)
    bench.broken.add(unreadable)
    bench.free = 8
    bench.victims = [8, 9]
    await walks(bench, 2)
    await bench.settle()
    assert sorted(bench.lost) == sorted([poisoned, moved, unreadable])
    assert bench.walks[0]["state"] == GATED, "victim with answered poisons did not reach the gate"
    assert bench.walks[1]["state"] == QUARANTINE and bench.quarantined == [9]
    assert moved in bench.clears and moved not in bench.valid, "failed poison left its bit set"
    assert bench.map[lba_poisoned] == POISON | poisoned and poisoned not in bench.valid
    assert bench.counts[8] == 0 and bench.counts[9] == 1
    bench.orphans.discard(moved)
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def buffered_sets(dut):
    """Sets of a victim still in the tracker's coalescing buffer when it is chosen reach DRAM
    before its bitmap is read, so every valid slot moves and the victim reaches the gate."""
    bench = await start(dut, 47)
    lbas = lba_pool(bench)
    bench.fill(8, 0.2, lbas)
    late = [ppa(die, 0, 8, 5, 1) for die in range(0, bench.geo.dies, 3)]
    for value in late:
        if value in bench.valid:
            continue
        lba = lbas.pop()
        tag = bench.new_tag()
        bench.map[lba] = value
        bench.tags[lba] = tag
        bench.nand[value] = (OK, lba, tag)
        bench.bit_ops.append((600, value, True, "map"))
    bench.free = 8
    bench.victims = [8]
    await walks(bench, 1)
    await bench.settle()
    walk = bench.walks[0]
    assert walk["state"] == GATED, f"victim ended in state {walk['state']} with its late sets"
    moved = {move["victim"] for move in bench.relocations}
    assert set(late) <= moved, "a slot set late was not relocated"
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def gate_entry_window(dut):
    """A candidate that reaches the erase gate in any cycle from its candidate read to the
    tracker's COLLECTING update is refused there, and the engine drops it without a read. One
    that reaches zero after the update is walked and gated."""
    bench = await start(dut, 53)
    lbas = lba_pool(bench)
    bench.free = 8
    outcomes = {}
    for offset, sb in enumerate(range(8, 20)):
        bench.fill(sb, 0.05, lbas)
        bench.gate_after_report[sb] = offset
        walked = len(bench.walks)
        bench.victims = [sb]
        await bench.run_until(lambda: sb in bench.refused or len(bench.walks) > walked, 20000,
                              f"an outcome for superblock {sb}")
        await bench.run_until(lambda: int(dut.o_collecting.value) == 0 and not bench.results, 20000,
                              "the engine idle")
        if sb in bench.refused:
            outcomes[offset] = "refused"
            assert not [move for move in bench.relocations if ppa_fields(move["victim"])[2] == sb]
            assert bench.sbs[sb].state == GATED
        else:
            outcomes[offset] = "walked"
            assert bench.walks[-1]["sb"] == sb and bench.walks[-1]["state"] == GATED
        assert bench.counts[sb] == 0
    dut._log.info(f"gate entry by offset: {outcomes}")
    assert outcomes[0] == "refused" and outcomes[1] == "refused", "gate entry inside the window was walked"
    assert "walked" in outcomes.values(), "no gate entry fell after the update"
    first_walked = min(offset for offset, outcome in outcomes.items() if outcome == "walked")
    assert all(outcome == "walked" for offset, outcome in outcomes.items() if offset >= first_walked)
    await bench.settle()
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pacing_thresholds(dut):
    """GC starts at or below GC_START and stops at GC_STOP once idle; grants follow the model
    with the margin below GC_START and are discarded at the stop; an empty choice asks for a
    checkpoint once and waits for an eligible victim."""
    bench = await start(dut, 41)
    lbas = lba_pool(bench)
    for sb, density in ((8, 0.2), (9, 0.6), (10, 0.95)):
        bench.fill(sb, density, lbas)
    bench.bad[8] = bad_plane(0, 1) | bad_plane(11, 0) | bad_plane(5, 1)
    model = Pacing()
    bench.free = 9
    await bench.run(50)
    check_pacing(bench, model)
    assert bench.selector_requests == 0
    bench.free = 8
    await bench.run(3)
    check_pacing(bench, model)
    bench.pacing.active = True
    await bench.run(300)
    assert bench.selector_requests == 1 and bench.checkpoints == 1, "one empty choice, one request"
    assert int(dut.o_host_grant.value) == 0

    bench.victims = [8]
    await walks(bench, 1)
    await bench.settle()
    assert bench.grants[0] == grant(bench.geo, member_planes(bench.geo, bench.bad[8]),
                                    bench.walks[0]["count"], 8, 8)
    assert int(dut.o_host_grant.value) == bench.grants[0]

    bench.free = 5
    bench.victims = [9, 10]
    bench.take_rate_host = 0.5
    await walks(bench, 2)
    await bench.settle()
    margin_grants = [grant(bench.geo, 24, walk["count"], 5, 8) for walk in bench.walks[1:]]
    assert bench.grants[1:] == margin_grants and margin_grants[0] > 0 and margin_grants[1] == 0
    assert int(dut.o_host_grant.value) == bench.pacing.counter
    bench.take_rate_host = 0.0

    bench.free = 11
    await bench.run(100)
    check_pacing(bench, model)
    bench.free = 12
    await bench.run(20)
    check_pacing(bench, model)
    assert int(dut.o_host_grant.value) == 0, "grants are discarded at the stop"
    bench.pacing.active = False
    bench.pacing.counter = 0

    bench.free = 3
    bench.enable = 0
    await bench.run(50)
    check_pacing(bench, model)
    bench.enable = 1
    await bench.run(3)
    check_pacing(bench, model)
    assert model.active

    # the low-water mark starts GC above GC_START
    bench.free = 12
    await bench.run(20)
    check_pacing(bench, model)
    assert not model.active
    bench.free = 10
    await bench.run(20)
    check_pacing(bench, model)
    assert not model.active
    bench.pool_low = 1
    await bench.run(3)
    check_pacing(bench, model)
    assert model.active
    bench.pool_low = 0


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def refresh_requests(dut):
    """Refresh goes ahead of GC victims and runs while GC is stopped; a request of an older
    generation is dropped, one for an open superblock waits for its close, and requests for one
    superblock are merged, also with a collection of that superblock in progress."""
    bench = await start(dut, 53)
    lbas = lba_pool(bench)
    for sb in range(8, 15):
        bench.fill(sb, 0.3, lbas)
    bench.sbs[8].generation = 3
    bench.sbs[9].generation = 2
    bench.sbs[10].state = OPEN
    bench.free = 20
    bench.refresh_out = [(8, 3), (9, 1), (10, 0), (11, 0), (11, 0)]
    walked, waiting = refresh_order(bench.refresh_out, {
        sb: (bench.sbs[sb].state, bench.sbs[sb].generation) for sb in range(8, 12)})
    assert walked == [8, 11] and waiting == [10]
    await walks(bench, 2)
    assert [walk["sb"] for walk in bench.walks] == walked
    assert int(dut.o_pacing.value) == 0 and int(dut.o_host_grant.value) == 0
    await bench.run(500)
    assert len(bench.walks) == 2, "the open superblock is not walked"
    bench.sbs[10].state = CLOSED
    await walks(bench, 1)
    assert bench.walks[2]["sb"] == 10
    assert all(sb != 9 for sb in (walk["sb"] for walk in bench.walks)), "stale request dropped"

    bench.free = 6
    bench.victims = [12]
    bench.refresh_out = [(13, 0)]
    await walks(bench, 2)
    assert [walk["sb"] for walk in bench.walks[3:]] == [13, 12], "refresh goes first"

    bench.victims = [14]
    await bench.run_until(lambda: bench.walk is not None, 2000, "walk of 14")
    bench.refresh_out = [(14, 0)]
    await walks(bench, 1)
    await bench.run(400)
    assert len(bench.walks) == 6 and bench.walks[5]["sb"] == 14, "merged with its collection"
    await bench.settle()
    bench.check_map()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def dram_errors(dut):
    """An error response on a bitmap word leaves its slots unread, so the victim is quarantined;
    an error on the member mask earns no grant."""
    bench = await start(dut, 67)
    lbas = lba_pool(bench)
    bench.fill(8, 0.5, lbas)
    bench.fill(9, 0.5, lbas)
    target = sorted(value for value in bench.valid if ppa_fields(value)[2] == 8)[5]
    bench.errors.add((BITMAP_PAGE << 12) + 16 * (bit_index(target) >> 7))
    bench.errors.add((BBT_PAGE << 12) + 32 * 9 + 16)
    bench.free = 8
    await bench.run(2)
    bench.pacing.active = True
    bench.victims = [8, 9]
    await walks(bench, 2)
    await bench.settle()
    assert bench.dram_errors == 2
    assert int(dut.o_host_grant.value) == bench.pacing.counter == bench.grants[0] > 0
    assert bench.walks[0]["state"] == QUARANTINE and bench.quarantined == [8]
    assert target in bench.valid
    assert bench.walks[1]["state"] == GATED and bench.grants[1] == 0
    bench.check_map()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def reset_in_walk(dut):
    """A reset in the middle of a walk closes every handshake; a refresh request in the first
    cycle after reset is taken at once and walked to the gate."""
    bench = await start(dut, 79)
    lbas = lba_pool(bench)
    bench.fill(8, 0.9, lbas)
    bench.fill(9, 0.4, lbas)
    bench.free = 8
    bench.victims = [8]
    await bench.run_until(lambda: len(bench.relocations) > 30, 20000, "relocations")
    assert bench.walk is not None
    bench.walk = None
    await bench.reset(cycles=3)
    bench.sbs[8].state = CLOSED
    bench.victims = []
    bench.free = 20
    bench.refresh_out = [(9, 0)]
    bench.drive()
    await ReadOnly()
    assert int(dut.o_refresh_ready.value) == 1, "refresh refused in the first cycle after reset"
    bench.observe()
    await walks(bench, 1)
    await bench.settle()
    assert bench.walks[-1]["sb"] == 9 and bench.walks[-1]["state"] == GATED
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def gc_stream_pad(dut):
    """The GC stream is padded once each time the engine goes idle after relocating: not between
    victims taken back to back, and not after a walk that relocated nothing. A refresh walked
    while GC is stopped is padded as well."""
    bench = await start(dut, 89)
    lbas = lba_pool(bench)
    for sb, density in ((8, 0.4), (9, 0.15), (10, 0.5), (11, 0.3)):
        bench.fill(sb, density, lbas)
    bench.free = 6
    await bench.run(2)
    bench.pacing.active = True
    bench.victims = [8, 9, 10]
    await walks(bench, 3)
    assert not bench.pads, f"GC stream padded between victims, at cycles {bench.pads}"
    await bench.run_until(lambda: bench.pads, 2000, "GC stream pad after the last walk")
    assert bench.pads[0] > bench.walks[-1]["ended"]
    await bench.run(300)
    assert len(bench.pads) == 1, f"pads at cycles {bench.pads} for one idle period"

    # refresh while GC is stopped
    bench.free = 20
    await bench.run(20)
    assert int(dut.o_pacing.value) == 0
    bench.refresh_out = [(11, 0)]
    await walks(bench, 1)
    await bench.run_until(lambda: len(bench.pads) == 2, 2000, "GC stream pad after the refresh")
    assert bench.pads[1] > bench.walks[-1]["ended"]

    # a victim whose slots are all orphans relocates nothing
    bench.sbs[12].state = CLOSED
    slots = list(bench.geo.slots())
    bench.rng.shuffle(slots)
    for index, (die, plane, page, slot) in enumerate(slots[:6]):
        value = ppa(die, plane, 12, page, slot)
        bench.nand[value] = (OK, bench.geo.lbas + index, 1)
        bench.set_bit(value, True)
        bench.orphans.add(value)
    relocated = len(bench.relocations)
    bench.refresh_out = [(12, 0)]
    await walks(bench, 1)
    await bench.settle()
    await bench.run(300)
    assert len(bench.relocations) == relocated and len(bench.releases) == 6
    assert bench.walks[-1]["state"] == GATED
    assert len(bench.pads) == 2, f"GC stream padded after a walk that relocated nothing, at {bench.pads[2:]}"
    bench.check_map()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def stalled_walk_pad(dut):
    """A walk that follows straight on a walk that relocated, and then relocates nothing, pads the
    GC stream PAD_CYCLES cycles after the first relocation since the last pad, so the first
    victim's relocations do not wait for it."""
    bench = await start(dut, 91)
    lbas = lba_pool(bench)
    bench.fill(8, 0.3, lbas)
    bench.fill(9, 0.3, lbas)
    bench.free = 6
    await bench.run(2)
    bench.pacing.active = True
    bench.victims = [8, 9]
    await walks(bench, 1)
    assert not bench.pads
    bench.die_ready_rate = 0.0
    await bench.run_until(lambda: bench.walk is not None, 2000, "the second walk")
    await bench.run_until(lambda: bench.pads, 3 * PAD_CYCLES, "GC stream pad in the stalled walk")
    assert bench.walk is not None and bench.walk["sb"] == 9
    assert PAD_CYCLES <= bench.pads[0] - bench.first_unpadded <= PAD_CYCLES + 2
    bench.die_ready_rate = 0.7
    await walks(bench, 1)
    await bench.run_until(lambda: len(bench.pads) == 2, 2000, "GC stream pad after the last walk")
    await bench.settle()
    assert [walk["state"] for walk in bench.walks] == [GATED, GATED]
    bench.check_map()


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def full_size_walk(dut):
    """At full size a sparse victim with bad blocks is walked over every page, with the reads,
    the gate and the grant as the model gives them."""
    bench = await start(dut, 97)
    rng = random.Random(5)
    sb = 700
    bench.sbs[sb].state = CLOSED
    for lba in range(300):
        die, plane, page = rng.randrange(64), rng.randrange(4), rng.randrange(2046)
        value = ppa(die, plane, sb, page, rng.randrange(4))
        if value not in bench.valid:
            bench.place(lba, value)
    bench.bad[sb] = bad_plane(63, 3) | bad_plane(0, 0) | bad_plane(40, 2)
    bench.free = 100
    bench.gc_start = 120
    bench.gc_stop = 200
    bench.victims = [sb]
    await walks(bench, 1, 200000)
    await bench.settle()
    walk = bench.walks[0]
    bench.check_plan(walk)
    assert walk["state"] == GATED
    assert bench.grants[0] == grant(bench.geo, 253, walk["count"], 100, 120)
    assert int(dut.o_host_grant.value) == bench.grants[0]
    bench.check_map()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def stop_after_walk(dut):
    """A walk that ends with the free pool at GC_STOP is the last: GC stops in the idle cycle after
    it and chooses no further victim there."""
    bench = await start(dut, 53)
    lbas = lba_pool(bench)
    for sb in (8, 9):
        bench.fill(sb, 0.5, lbas)
    bench.victims = [8, 9]
    bench.free = bench.gc_start
    await bench.run_until(lambda: bench.walk is not None, 2000, "the first walk")
    bench.free = bench.gc_stop
    await walks(bench, 1)
    await bench.settle()
    await bench.run(500)
    assert bench.selector_requests == 1, f"{bench.selector_requests} victim choices with GC stopped after one walk"
    assert len(bench.walks) == 1 and bench.walk is None, "a second victim was walked after the stop"
    bench.check_map()


def run(name, parameters, tests):
    shell = Path(__file__).with_name("tb_gc_engine.sv")
    run_unit("tb_gc_engine", "test_gc_engine", f"unit_gc_engine/{name}", ["gc.f"], [shell], parameters, seed=7,
             extra_env={"GC_GEOMETRY": json.dumps(parameters)}, testcase=tests, expected=len(tests))


def test_gc_engine_reduced():
    run("reduced", REDUCED, REDUCED_TESTS)


def test_gc_engine_full():
    run("full", FULL, FULL_TESTS)
