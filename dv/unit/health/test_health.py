import json
import os
import cocotb
from cocotb.clock import Clock

from health_env import BBT_BASE, COUNT_BASE, POISON_CREDITS, SUMMARY_ADDRESS, UNIT_FRONTEND, Bench, summary_slot
from health_model import (
    ERASE_FAIL,
    NO_RECORD,
    OK,
    POISON,
    POISONED,
    PROGRAM_FAIL,
    STALE,
    UNCORRECTABLE,
    UNIT_ALLOC,
    UNIT_CKPT,
    UNIT_GC,
    UNIT_MOUNT,
    UNREADABLE,
    bad_bit_address,
    count_address,
    lost_outcome,
    ppa,
    ppa_fields,
    retire,
    summary_positions,
)

from tb.runner import run_unit

REDUCED = {"NUM_DIES": 8, "NUM_PLANES": 2}
FULL = {"NUM_DIES": 64, "NUM_PLANES": 4}
REDUCED_TESTS = ["host_poisons", "throttled_poisons", "retirement", "read_counts", "read_count_rate", "read_count_errors",
                 "corrected_bits", "lost_slots", "random_mix", "reset_in_traffic"]
FULL_TESTS = ["retirement", "lost_slots", "read_counts"]


def geometry():
    params = json.loads(os.environ["HEALTH_GEOMETRY"])
    return params["NUM_DIES"], params["NUM_PLANES"]


async def start(dut, seed, **options):
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start(start_high=False))
    dies, planes = geometry()
    bench = Bench(dut, dies, planes, seed, **options)
    await bench.reset()
    return bench


def random_ppa(bench, block=None):
    return ppa(bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes),
               bench.rng.randrange(2, 64) if block is None else block, bench.rng.randrange(30),
               bench.rng.randrange(4))


# poisons from the front end

def queue_poisons(bench, count, stale_rate=0.3):
    """Poison requests for mapped LBAs, some of them stale; returns the expected map."""
    lbas = bench.rng.sample(range(1, 5000), count)
    expected = {}
    for lba in lbas:
        bench.map[lba] = random_ppa(bench)
    expected.update(bench.map)
    for lba in lbas + bench.rng.sample(lbas, count // 4):
        looked_up = bench.map[lba] & ~POISON
        if bench.chance(stale_rate):
            looked_up = random_ppa(bench)
        bench.poison_in.append((lba, looked_up))
        if expected[lba] == looked_up:
            expected[lba] = POISON | looked_up
    return expected


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def host_poisons(dut):
    """Uncorrectable host reads become compare-and-swaps under the journal's poison credits: a match is
    poisoned, a stale or repeated one changes nothing and gives its credit back."""
    bench = await start(dut, 3, ready=0.5)
    bench.record_delay = (200, 600)
    expected = queue_poisons(bench, 40)
    poisons = list(bench.poison_in)
    await bench.settle()
    assert bench.map == expected
    assert [(request["lba"], request["expected"]) for request in bench.map_requests] == poisons
    assert sum(request["changed"] for request in bench.map_requests) == sum(
        1 for value in expected.values() if value & POISON)
    assert bench.fewest_credits == 0, "the credits never ran out"
    assert bench.credits == POISON_CREDITS
    assert [(error["unit"], error["result"], error["ppa"]) for error in bench.media_errors] == [
        (UNIT_FRONTEND, UNCORRECTABLE, value) for _, value in poisons]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def throttled_poisons(dut):
    """While the span throttle is set no poison reaches the map client, and once it clears every poison
    is served as without it."""
    bench = await start(dut, 4, ready=0.7)
    bench.throttle = True
    expected = queue_poisons(bench, 12)
    poisons = list(bench.poison_in)
    await bench.run(3000)
    assert not bench.map_requests, f"{len(bench.map_requests)} poisons passed the throttle"
    bench.throttle = False
    await bench.settle()
    assert bench.map == expected
    assert [(request["lba"], request["expected"]) for request in bench.map_requests] == poisons
    assert bench.credits == POISON_CREDITS


# bad-block retirement

def queue_failures(bench, count, start_cycle=5, spacing=(0, 30)):
    jobs = []
    cycle = bench.cycle_index + start_cycle
    for _ in range(count):
        erase = bench.chance(0.4)
        checkpoint = bench.chance(0.25)
        if not erase and not checkpoint and bench.chance(0.2):
            checkpoint = "mount"
        fail = {"stream": 0 if checkpoint else bench.rng.randrange(3), "die": bench.rng.randrange(bench.dies),
                "sb": bench.rng.randrange(2, 40), "wl": 0 if erase else bench.rng.randrange(20),
                "planes": bench.rng.randrange(1, 16)}
        jobs.append((cycle, erase, fail, checkpoint))
        cycle += bench.rng.randrange(*spacing) + 1
    bench.fails.extend(jobs)
    return jobs


def expected_retirement(bench, jobs, skip_write=()):
    words = dict(bench.bad_words())
    records = []
    for index, (_, _, fail, _) in enumerate(jobs):
        records += retire(words, BBT_BASE, fail, bench.planes, write=index not in skip_write)
    return words, records


def media_error_of(fail, erase, checkpoint):
    plane = next(plane for plane in range(4) if fail["planes"] >> plane & 1)
    page = 0 if erase else 3 * fail["wl"]
    unit = UNIT_MOUNT if checkpoint == "mount" else UNIT_CKPT if checkpoint else UNIT_ALLOC
    return (unit, ERASE_FAIL if erase else PROGRAM_FAIL, ppa(fail["die"], plane, fail["sb"], page, 0))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def retirement(dut):
    """Program and erase failures of the allocator, the checkpoint unit and mount set the failing planes' bad
    bits by read-modify-write and journal one RETIRE each; failures back to back on one word keep every
    bit, and DRAM errors skip only the write."""
    bench = await start(dut, 5, ready=0.6)
    for _ in range(20):
        address, bit = bad_bit_address(BBT_BASE, bench.rng.randrange(2, 40), bench.rng.randrange(bench.dies),
                                       bench.rng.randrange(bench.planes))
        bench.mem[address] = bench.mem.get(address, 0) | (1 << bit)
    jobs = queue_failures(bench, 30)

    # two failures on one word in consecutive cycles
    cycle = bench.fails[-1][0] + 1
    same = [(cycle, False, {"stream": 0, "die": 0, "sb": 41, "wl": 3, "planes": 1}, False),
            (cycle + 1, True, {"stream": 1, "die": 1, "sb": 41, "wl": 0, "planes": 2}, False),
            (cycle + 2, False, {"stream": 0, "die": 0, "sb": 41, "wl": 5, "planes": 4}, True)]
    bench.fails.extend(same)
    jobs += same

    # a read error on one job's word and a write error on another's, on words no other job uses
    cycle = bench.fails[-1][0] + 3
    read_fail = {"stream": 0, "die": 0, "sb": 50, "wl": 1, "planes": 1}
    write_fail = {"stream": 0, "die": 0, "sb": 51, "wl": 2, "planes": 1}
    bench.fails.extend([(cycle, False, read_fail, False), (cycle + 40, False, write_fail, True)])
    jobs += [(cycle, False, read_fail, False), (cycle + 40, False, write_fail, True)]
    bench.read_errors[bad_bit_address(BBT_BASE, 50, 0, 0)[0]] = 1
    bench.write_errors[bad_bit_address(BBT_BASE, 51, 0, 0)[0]] = 1

    words, records = expected_retirement(bench, jobs, skip_write={len(jobs) - 2, len(jobs) - 1})
    await bench.run(cycle + 60 - bench.cycle_index)
    await bench.settle()
    assert {address: word for address, word in bench.bad_words().items() if word} == \
        {address: word for address, word in words.items() if word}
    assert bench.retires == records
    assert bench.dram_errors == 2
    assert [(error["unit"], error["result"], error["ppa"]) for error in bench.media_errors] == [
        media_error_of(fail, erase, checkpoint) for _, erase, fail, checkpoint in jobs]


# read counts and refresh requests

def hot_block(bench):
    return (5, min(1, bench.dies - 1), 0)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def read_counts(dut):
    """Host and GC reads count per block through the coalescing buffer, other reads and program beats do
    not, counts saturate, one hot block makes exactly one refresh with the tracker's generation until its
    erase restarts the count, and a second hot block of a requested superblock adds none."""
    bench = await start(dut, 7, threshold=40)
    bench.command_rate = 0.3
    bench.generation = {5: 7, 6: 3}
    hot = hot_block(bench)
    bench.load_count(*hot, bench.threshold - 10)
    saturating = (9, bench.dies - 1, bench.planes - 1)
    bench.load_count(*saturating, 0xFFFA)
    sibling = (5, bench.dies - 1, bench.planes - 1)
    bench.load_count(*sibling, bench.threshold - 2)
    cold = [(bench.rng.randrange(10, 20), bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes))
            for _ in range(60)]
    for index in range(600):
        pick = bench.rng.random()
        if pick < 0.05:
            bench.host_read(index % 256, hot[1], hot[2], hot[0])
        elif pick < 0.08:
            bench.host_read(index % 256, saturating[1], saturating[2], saturating[0])
        elif pick < 0.1:
            bench.other_read(hot[1], hot[2], hot[0])
        elif pick < 0.12:
            bench.program(hot[1], 1, hot[0], 3)
        elif pick < 0.5:
            block, die, plane = bench.rng.choice(cold)
            bench.gc_read(die, plane, block, page=bench.rng.randrange(30))
        else:
            block, die, plane = bench.rng.choice(cold)
            bench.host_read(index % 256, die, plane, block, page=bench.rng.randrange(30))
    for _ in range(40):
        bench.host_read(1, hot[1], hot[2], hot[0])
    bench.host_read(2, sibling[1], sibling[2], sibling[0])
    bench.host_read(2, sibling[1], sibling[2], sibling[0])
    await bench.settle()
    bench.check_counts()
    assert bench.dram_count(*saturating) == 0xFFFF
    assert bench.counts.crossed.count(5) == 2, "the hot and sibling blocks both crossed"
    assert set(bench.counts.crossed) == {5}, "a cold block crossed, so the case is mis-set"
    assert [(item["sb"], item["generation"]) for item in bench.refreshes] == [(5, 7)]

    # erase restarts the counts and the superblock may be requested again
    bench.erase(hot[1], 0b11 & ((1 << bench.planes) - 1), hot[0])
    await bench.settle()
    bench.check_counts()
    assert bench.dram_count(*hot) == 0
    bench.generation[5] = 8
    for _ in range(bench.threshold + 5):
        bench.host_read(3, hot[1], hot[2], hot[0])
    await bench.settle()
    bench.check_counts()
    assert [(item["sb"], item["generation"]) for item in bench.refreshes] == [(5, 7), (5, 8)]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def read_count_errors(dut):
    """A read count word whose read or write gets an error response keeps no guess: the increments of that
    read-modify-write are lost and the error is flagged, while every other word stays exact."""
    bench = await start(dut, 9, threshold=60000)
    blocks = [(bench.rng.randrange(10, 14), bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes))
              for _ in range(12)]
    for index in range(300):
        block, die, plane = bench.rng.choice(blocks)
        bench.host_read(index % 256, die, plane, block)
    failing = blocks[:3]
    failing_words = set()
    for number, key in enumerate(failing):
        address = count_address(COUNT_BASE, *key)[0]
        failing_words.add(address)
        if number % 2:
            bench.write_errors[address] = 1
        else:
            bench.read_errors[address] = 1
    injected = sum(bench.read_errors.values()) + sum(bench.write_errors.values())
    await bench.settle()
    assert not any(bench.read_errors.values()) and not any(bench.write_errors.values()), "an error went unused"
    assert bench.dram_errors == injected
    skip = {key for key in bench.counts.values if count_address(COUNT_BASE, *key)[0] in failing_words}
    bench.check_counts(skip=skip)
    for key in skip:
        assert bench.dram_count(*key) < bench.counts.values[key], f"block {key} kept a guessed count"
    assert not bench.refreshes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def corrected_bits(dut):
    """A host or GC read status with corrected bits above CORRECTED_LIMIT queues its superblock once; the
    block comes from the host read's own command or from the GC victim."""
    bench = await start(dut, 13, threshold=60000, ready=0.8)
    bench.generation = {sb: sb % 5 for sb in range(64)}
    host = {}
    sbs = bench.rng.sample(range(2, 30), 6)
    for index in range(24):
        sb = bench.rng.choice(sbs)
        host[index] = sb
        bench.host_read(index, bench.rng.randrange(bench.dies), 0, sb)
    await bench.settle()
    for index, sb in host.items():
        bench.read_status(UNIT_FRONTEND, index, 0, bench.rng.choice([0, 50, 96, 97, 200]))
        await bench.settle()
    for victim in (30, 31):
        for _ in range(5):
            bench.gc_read(bench.rng.randrange(bench.dies), 0, victim)
        await bench.settle()
        bench.read_status(UNIT_GC, 0, 0, 120)
        bench.read_status(UNIT_GC, 0, 0, 120)
        bench.read_status(UNIT_GC, 0, 0, 10)
        await bench.settle()
    bench.read_status(UNIT_FRONTEND, 0, 0, 255, result=UNCORRECTABLE)
    bench.read_status(4, 0, 0, 255)
    await bench.settle()
    expected = []
    for sb in bench.high_blocks:
        if sb not in expected:
            expected.append(sb)
    assert 30 in expected and 31 in expected
    assert [item["sb"] for item in bench.refreshes] == expected
    assert all(item["generation"] == bench.generation[item["sb"]] for item in bench.refreshes)


# lost GC slots

def place_summaries(bench, victim, good, layout):
    """Writes summary slots of the victim's die word line into the NAND; layout lists, per summary index,
    (result, header overrides, records)."""
    die, _, block, page, _ = ppa_fields(victim)
    wl = page // 3
    positions = summary_positions(good)
    summaries = {}
    for index, (result, overrides, records) in enumerate(layout):
        plane, level, slot = positions[index]
        header = {"sb": block, "wl": wl, "die": die, "records": len(records), "summary_index": index,
                  "summaries": len(layout), "first_seq": 1}
        header.update(overrides)
        words = summary_slot(header, records) if result == OK else None
        bench.nand[(die, plane, block, 3 * wl + level, slot)] = (result, words)
        model_header = dict(header, magic=overrides.get("magic", 0xD5F1))
        summaries[(plane, level, slot)] = (result, model_header, records)
    return summaries


def record_for(lba, desired, control=0):
    return {"seq": 5, "control": control, "lba": lba, "previous": 0, "desired": desired}


def decoys(bench, count, victim):
    return [record_for(bench.rng.randrange(1, 5000), (victim + 4 * (number + 1)) & 0x7FFFFFFF)
            for number in range(count)]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def read_count_rate(dut):
    """Host and GC reads at one command a cycle, each to a block of a word not yet buffered, for
    longer than the event queue and the coalescing buffer can hold: the manager holds the die
    clients back instead of dropping events, and every block's count matches the model."""
    bench = await start(dut, 9, threshold=0xFFFF)
    bench.command_rate = 1.0
    words = [(block, die, plane) for block in range(40, 72) for die in range(0, bench.dies, 2)
             for plane in range(bench.planes)]
    for index in range(1500):
        block, die, plane = words[index % len(words)]
        if index % 3:
            bench.host_read(index % 256, die, plane, block, page=index % 30)
        else:
            bench.gc_read(die, plane, block, page=index % 30)
    await bench.settle()
    dut._log.info(f"1500 reads, count clients held in {bench.hold_cycles} cycles")
    assert bench.hold_cycles > 0, "the read stream never filled the event queue"
    bench.check_counts()
    assert sum(bench.counts.values.values()) == 1500


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def lost_slots(dut):
    """An uncorrectable GC slot is found in the summaries of its die word line and poisoned by
    compare-and-swap; a stale entry, a missing record and every kind of unreadable summary are reported."""
    bench = await start(dut, 17, ready=0.6)
    planes_all = list(range(bench.planes))
    cases = []

    def victim_at(block):
        return ppa(bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes), block,
                   3 * bench.rng.randrange(1, 20) + bench.rng.randrange(3), bench.rng.randrange(4))

    def bad_planes(victim, planes):
        die, _, block, _, _ = ppa_fields(victim)
        for plane in planes:
            address, bit = bad_bit_address(BBT_BASE, block, die, plane)
            bench.mem[address] = bench.mem.get(address, 0) | (1 << bit)

    # found in summary 0, with a control record and a poisoned entry naming the slot before it
    victim = victim_at(20)
    layout = [(OK, {}, decoys(bench, 6, victim) + [record_for(1, victim, control=1), record_for(2, POISON | victim),
                                                    record_for(100, victim)] + decoys(bench, 3, victim))]
    cases.append((victim, planes_all, layout, {100: victim}, {}))

    # found in the second summary slot
    victim = victim_at(21)
    layout = [(OK, {}, decoys(bench, 255, victim)), (OK, {}, decoys(bench, 10, victim) + [record_for(101, victim)])]
    cases.append((victim, planes_all, layout, {101: victim}, {}))

    # the LBA moved on, so the poison fails
    victim = victim_at(22)
    layout = [(OK, {}, [record_for(102, victim)])]
    cases.append((victim, planes_all, layout, {102: victim ^ 4}, {}))

    # a record past the summary's count, and none in range
    victim = victim_at(23)
    layout = [(OK, {"records": 3}, decoys(bench, 3, victim) + [record_for(103, victim)]),
              (OK, {}, decoys(bench, 4, victim))]
    cases.append((victim, planes_all, layout, {103: victim}, {}))

    # unreadable summary slot, wrong word line in the header, and a header of another die word line
    victim = victim_at(24)
    cases.append((victim, planes_all, [(UNCORRECTABLE, {}, [])], {}, {}))
    victim = victim_at(25)
    page = ppa_fields(victim)[3]
    cases.append((victim, planes_all, [(OK, {"wl": page // 3 + 1}, [record_for(105, victim)])], {105: victim}, {}))
    victim = victim_at(26)
    cases.append((victim, planes_all, [(OK, {"magic": 0x1234}, [record_for(106, victim)])], {106: victim}, {}))

    # DRAM errors on the member mask and on a summary beat
    victim = victim_at(27)
    cases.append((victim, planes_all, [(OK, {}, [record_for(107, victim)])], {107: victim}, {"bbt_error": True}))
    victim = victim_at(28)
    cases.append((victim, planes_all, [(OK, {}, [record_for(108, victim)])], {108: victim}, {"summary_error": 0}))

    # the highest plane is bad, so the summaries sit one plane lower; and a die with no good plane
    if bench.planes > 1:
        victim = ppa(1, 0, 29, 7, 2)
        bad_planes(victim, [bench.planes - 1])
        cases.append((victim, planes_all[:-1], [(OK, {}, [record_for(109, victim)])], {109: victim}, {}))
    victim = ppa(0, 0, 30, 7, 2)
    bad_planes(victim, planes_all)
    cases.append((victim, [], [], {}, {}))

    for victim, good, layout, entries, errors in cases:
        summaries = place_summaries(bench, victim, good, layout)
        bench.map.update(entries)
        expected_map = dict(bench.map)
        bbt_readable = not errors.get("bbt_error")
        if not bbt_readable:
            die, _, block, _, _ = ppa_fields(victim)
            bench.read_errors[bad_bit_address(BBT_BASE, block, die, 0)[0]] = 1
        summary_readable = None
        if "summary_error" in errors:
            bench.read_errors[SUMMARY_ADDRESS + 16 * 5] = 1
            summary_readable = {errors["summary_error"]}
        outcome, _ = lost_outcome(victim, good, summaries, expected_map, bbt_readable, summary_readable)
        reports = len(bench.lost_reports)
        bench.lost_in.append(victim)
        await bench.settle()
        assert len(bench.lost_reports) == reports + 1
        assert bench.lost_reports[-1] == {"ppa": victim, "outcome": outcome}, f"victim {victim:#x}"
        assert bench.lost_clears[-1] == int(outcome == STALE), "the engine's clear follows a failed poison only"
        assert bench.map == expected_map
        assert bench.media_errors[-1] == {"unit": UNIT_GC, "result": UNCORRECTABLE, "ppa": victim}
    outcomes = [report["outcome"] for report in bench.lost_reports]
    assert {POISONED, STALE, NO_RECORD, UNREADABLE} <= set(outcomes)
    assert bench.credits == POISON_CREDITS


# everything at once

@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def random_mix(dut):
    """Reads, erases, corrected-bit statuses, poisons, failures and lost slots together with backpressure
    everywhere: counts, bad bits, RETIREs and the map end as the model's, every crossing is requested once,
    and no request names a superblock that neither crossed nor read high."""
    bench = await start(dut, 19, ready=0.6, threshold=30)
    bench.command_rate = 0.3
    bench.generation = {sb: (sb * 7) % 256 for sb in range(64)}
    hot = [(bench.rng.randrange(2, 10), bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes))
           for _ in range(6)]
    cold_sbs = list(range(40, 48))
    for key in hot:
        bench.load_count(*key, bench.rng.randrange(0, bench.threshold))
    expected_map = queue_poisons(bench, 30)
    jobs = queue_failures(bench, 20, spacing=(50, 400))
    words, records = expected_retirement(bench, jobs)
    victims = []
    for number in range(6):
        victim = ppa(bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes), 50 + number,
                     3 * (number + 1), bench.rng.randrange(4))
        found = number % 2 == 0
        records_in = [record_for(3000 + number, victim)] if found else []
        summaries = place_summaries(bench, victim, list(range(bench.planes)),
                                    [(OK, {}, decoys(bench, 20, victim) + records_in)])
        if found:
            bench.map[3000 + number] = victim
            expected_map[3000 + number] = victim
        victims.append((victim, summaries))
    host_index = 0
    for step in range(6000):
        pick = bench.rng.random()
        if pick < 0.1:
            block, die, plane = bench.rng.choice(hot)
            if host_index < 256:
                bench.host_read(host_index, die, plane, block)
                host_index += 1
            else:
                bench.gc_read(die, plane, block)
        elif pick < 0.2:
            bench.gc_read(bench.rng.randrange(bench.dies), bench.rng.randrange(bench.planes),
                          bench.rng.choice(cold_sbs))
        elif pick < 0.21:
            bench.erase(bench.rng.randrange(bench.dies), bench.rng.randrange(1, 1 << bench.planes),
                        bench.rng.choice(cold_sbs))
        elif pick < 0.215:
            bench.other_read(0, 0, hot[0][0])
        elif pick < 0.23 and bench.host_blocks:
            bench.read_status(UNIT_FRONTEND, bench.rng.choice(sorted(bench.host_blocks)), 0,
                              bench.rng.choice([10, 200]))
        if step % 800 == 0 and victims:
            victim, summaries = victims.pop(0)
            lost_outcome(victim, list(range(bench.planes)), summaries, expected_map)
            bench.lost_in.append(victim)
        await bench.cycle()
    await bench.settle(100000)
    assert bench.map == expected_map
    bench.check_counts()
    assert bench.retires == records
    assert {address: word for address, word in bench.bad_words().items() if word} == \
        {address: word for address, word in words.items() if word}
    requested = [item["sb"] for item in bench.refreshes]
    crossed = set(bench.counts.crossed)
    assert len(requested) == len(set(requested)), "a superblock was requested twice"
    assert crossed <= set(requested), f"crossings {crossed} not all requested in {requested}"
    assert set(requested) <= crossed | set(bench.high_blocks)
    assert [report["outcome"] for report in bench.lost_reports] == [POISONED, NO_RECORD] * 3
    assert bench.credits == POISON_CREDITS
    assert bench.dram_errors == 0
    assert len(crossed) >= 4 and len(bench.retires) >= 10 and bench.fewest_credits < POISON_CREDITS
    dut._log.info("%d refreshes %s, %d crossings, %d high statuses, %d RETIREs, %d DRAM reads, %d writes",
                  len(requested), requested, len(crossed), len(bench.high_blocks), len(bench.retires),
                  bench.dram_reads, bench.dram_writes)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def reset_in_traffic(dut):
    """A reset in mid-traffic closes every handshake while it lasts, and the manager then serves a poison
    offered in the first cycle after reset and a failure as if from new."""
    bench = await start(dut, 23, ready=0.5)
    queue_poisons(bench, 10)
    queue_failures(bench, 5)
    for index in range(200):
        bench.host_read(index % 256, bench.rng.randrange(bench.dies), 0, bench.rng.randrange(2, 9))
    await bench.run(150)
    bench.commands, bench.poison_in, bench.fails = [], [], []
    lba = 4242
    bench.map[lba] = ppa(1, 0, 9, 4, 1)
    bench.poison_in.append((lba, bench.map[lba]))
    await bench.reset(cycles=3)
    assert not bench.poison_in, "the poison offered in the first cycle after reset was not taken"

    # fresh models after the reset; DRAM keeps what reached it
    bench.map_requests = []
    bench.retires = []
    bench.media_errors = []
    fail = {"stream": 0, "die": 0, "sb": 60, "wl": 2, "planes": 1}
    bench.fails.append((bench.cycle_index + 1, False, fail, False))
    words = dict(bench.bad_words())
    expected_records = retire(words, BBT_BASE, fail, bench.planes)
    await bench.settle()
    assert bench.map[lba] == POISON | ppa(1, 0, 9, 4, 1)
    assert bench.retires == expected_records
    assert bench.bad_words()[bad_bit_address(BBT_BASE, 60, 0, 0)[0]] == words[bad_bit_address(BBT_BASE, 60, 0, 0)[0]]
    assert bench.credits == POISON_CREDITS


def run(name, parameters, tests):
    run_unit("dcf_health", "test_health", f"unit_health/{name}", ["health.f"], parameters=parameters, seed=5,
             extra_env={"HEALTH_GEOMETRY": json.dumps(parameters)}, testcase=tests, expected=len(tests))


def test_health_reduced():
    run("reduced", REDUCED, REDUCED_TESTS)


def test_health_full():
    run("full", FULL, FULL_TESTS)
