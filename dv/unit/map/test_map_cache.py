from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiResp

from map_env import (CAS, CLIENTS, LINE_ENTRIES, LOOKUP, POISON, PPA_MASK, TRIM, UPDATE, WAYS, Harness,
                     lba_of, line_in_set)
from tb.runner import run_unit

SEED = 11


async def setup(dut, seed=SEED, read_latency=20):
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    harness = Harness(dut, seed=seed, read_latency=read_latency)
    await harness.reset()
    harness.start()
    await harness.load_seq(1)
    return harness


def hot_lines():
    # twelve lines share each of two sets, so joins, evictions and refills of one line all happen
    return [line_in_set(tag, 3) for tag in range(12)] + [line_in_set(tag, 200) for tag in range(12)] + [
        line_in_set(5, 77)]


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_random_traffic(dut):
    """Random operations from every client on a few hot lines, with backpressure on the journal and
    valid-tracker channels; DRAM equals the reference map after a clean."""
    harness = await setup(dut)
    lines = hot_lines()
    harness.preload(lines)
    harness.record_ready = 0.7
    harness.valid_op_ready = 0.8
    for burst in range(6):
        harness.dram.read_latency = harness.rng.choice((3, 20, 60))
        harness.dram.backpressure(0.3 if burst % 2 else 0.0, harness.rng)
        for _ in range(250):
            harness.random_op(harness.rng.randrange(CLIENTS), lines)
        await harness.wait_idle()

    # poisons by compare-and-swap, as the health manager sends them
    poisoned = harness.stats["poisoned"]
    targets = harness.rng.sample([lba_of(line, offset) for line in lines for offset in range(16)], 12)
    for lba in targets:
        old = harness.ref.get(lba, 0)
        harness.issue(2, CAS, lba, expected=old, desired=(old & PPA_MASK) | POISON)
    await harness.wait_idle()
    assert harness.stats["poisoned"] == poisoned + len(targets), "poison changes miscounted"
    await harness.clean()
    harness.check_dram()
    dut._log.info("random traffic statistics: %s", harness.stats)
    for name in ("hits", "misses", "relocations", "cas_failed"):
        assert harness.stats[name] > 0, f"no {name} in random traffic"
    assert harness.stats["hits"] + harness.stats["misses"] == len(harness.accepts)
    dut._log.info("random traffic: %d results, %d records, %d fills, %d write-backs",
                  harness.counts["responses"], harness.counts["records"], harness.dram.reads,
                  harness.dram.writes)
    assert harness.dram.writes > 20, "traffic forced too few write-backs"
    assert int(dut.seq_next.value) == harness.next_seq


async def warm(harness, lines, client=0):
    for line in lines:
        harness.issue(client, LOOKUP, lba_of(line))
    await harness.wait_idle()


def cycles_per_accept(harness, start):
    accepts = harness.accepts[start:]
    return (accepts[-1] - accepts[0]) / (len(accepts) - 1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_lookup_rate_hit(dut):
    """Lookups that all hit: one accepted every 2 cycles."""
    harness = await setup(dut)
    lines = [line_in_set(1, set_index) for set_index in range(0, 256, 8)]
    harness.preload(lines)
    await warm(harness, lines)
    fills = harness.dram.reads
    misses = harness.stats["misses"]

    start = len(harness.accepts)
    for _ in range(80):
        for client in range(CLIENTS):
            harness.issue(client, LOOKUP, lba_of(harness.rng.choice(lines), harness.rng.randrange(16)))
    await harness.wait_idle()
    many = cycles_per_accept(harness, start)

    start = len(harness.accepts)
    for _ in range(200):
        harness.issue(0, LOOKUP, lba_of(harness.rng.choice(lines), harness.rng.randrange(16)))
    await harness.wait_idle()
    single = cycles_per_accept(harness, start)

    dut._log.info("hit rate: %.2f cycles per lookup from three clients, %.2f from one client", many, single)
    assert harness.dram.reads == fills, "a warmed lookup missed"
    assert harness.stats["misses"] == misses, "a lookup on a present line counted as a miss"
    assert harness.stats["hits"] >= 80 * CLIENTS + 200
    assert many <= 2.0, f"{many:.2f} cycles per lookup on hits"


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_lookup_rate_miss(dut):
    """Lookups that all miss with 200 cycles of DRAM latency: one every 8 cycles or better."""
    harness = await setup(dut, read_latency=200)
    lines = [line_in_set(tag, set_index) for tag in range(2, 4) for set_index in range(256)]
    harness.rng.shuffle(lines)
    start = len(harness.accepts)
    for index, line in enumerate(lines[:400]):
        harness.issue(index % CLIENTS, LOOKUP, lba_of(line, harness.rng.randrange(16)))
    await harness.wait_idle()
    rate = cycles_per_accept(harness, start)
    dut._log.info("miss rate: %.2f cycles per lookup at %d cycles DRAM latency, %d fills", rate,
                  harness.dram.read_latency, harness.dram.reads)
    assert harness.dram.reads == 400, "lookups to fresh lines did not all miss"
    assert harness.stats["misses"] == 400 and harness.stats["hits"] == 0, harness.stats
    assert rate <= 8.0, f"{rate:.2f} cycles per lookup on misses"


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_lookup_rate_hit_one_client(dut):
    """Lookups that all hit, from the front end alone: one accepted every 2 cycles."""
    harness = await setup(dut)
    lines = [line_in_set(1, set_index) for set_index in range(0, 256, 4)]
    harness.preload(lines)
    await warm(harness, lines)
    fills = harness.dram.reads

    start = len(harness.accepts)
    for _ in range(1000):
        harness.issue(0, LOOKUP, lba_of(harness.rng.choice(lines), harness.rng.randrange(16)))
    await harness.wait_idle()
    rate = cycles_per_accept(harness, start)

    dut._log.info("hit rate: %.3f cycles per lookup from the front end alone", rate)
    assert harness.dram.reads == fills, "a warmed lookup missed"
    assert len(harness.accepts) - start == 1000
    assert rate <= 2.0, f"{rate:.3f} cycles per lookup on hits from one client"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_lookup_rate_miss_one_client(dut):
    """Lookups that all miss, from the front end alone, with 200 cycles of DRAM latency: one every
    8 cycles or better."""
    harness = await setup(dut, read_latency=200)
    lines = [line_in_set(tag, set_index) for tag in range(2, 4) for set_index in range(256)]
    harness.rng.shuffle(lines)
    start = len(harness.accepts)
    for line in lines[:400]:
        harness.issue(0, LOOKUP, lba_of(line, harness.rng.randrange(16)))
    await harness.wait_idle()
    rate = cycles_per_accept(harness, start)
    dut._log.info("miss rate: %.2f cycles per lookup from the front end alone, %d rejects", rate,
                  harness.counts["rejects"])
    assert harness.dram.reads == 400, "lookups to fresh lines did not all miss"
    assert rate <= 8.0, f"{rate:.2f} cycles per lookup on misses from one client"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reject_keeps_client_order(dut):
    """The ninth miss on one set is rejected while the same client's next operation, on the same
    entry, is granted beside it. The younger one is squashed and both are accepted later in
    client order."""
    harness = await setup(dut, read_latency=150)
    lines = [line_in_set(tag, 140) for tag in range(9)]
    harness.preload(lines)
    for tag in range(8):
        harness.issue(0, LOOKUP, lba_of(lines[tag], tag))
    lba = lba_of(lines[8], 5)
    harness.issue(0, UPDATE, lba, desired=0x4321)
    swap = harness.issue(0, CAS, lba, expected=0x4321, desired=0x8765)
    lookup = harness.issue(0, LOOKUP, lba)
    await harness.wait_idle()

    assert harness.counts["rejects"] > 0, "the ninth miss was never rejected"
    assert harness.counts["squashes"] > 0, "no younger operation was granted beside a reject"
    results = {key: (previous, changed) for key, _, previous, changed in harness.results}
    assert results[(0, swap.ident)] == (0x4321, 1), "compare-and-swap did not see the update"
    assert results[(0, lookup.ident)] == (0x8765, 0), "lookup did not see the compare-and-swap"
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_map_dram_error(dut):
    """SLVERR and DECERR on fill beats poison the four entries of each failing beat, and the
    poison reaches DRAM through the dirty line."""
    harness = await setup(dut)
    line = line_in_set(7, 40)
    harness.preload([line])
    harness.dram.fail_read(line, [AxiResp.OKAY, AxiResp.SLVERR, AxiResp.OKAY, AxiResp.DECERR])
    for offset in list(range(4, 8)) + list(range(12, 16)):
        harness.ref[lba_of(line, offset)] = POISON
    for offset in range(LINE_ENTRIES):
        harness.issue(offset % CLIENTS, LOOKUP, lba_of(line, offset))
    harness.issue(1, UPDATE, lba_of(line, 5), desired=0x1234)
    await harness.wait_idle()
    assert harness.stats["poisoned"] == 8, f"{harness.stats['poisoned']} entries counted poisoned"

    # a trim over poisoned entries changes them with no bit to clear, so they take records only
    records = harness.counts["records"]
    harness.issue(2, TRIM, lba_of(line, 12), last=14)
    await harness.wait_idle()
    assert harness.counts["records"] == records + 3, "a trim of poisoned entries made no records"
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_map_writeback_error(dut):
    """One write-back error is retried; two leave the slot failed, report a write-back failure,
    and the next miss on the line takes its fill from the slot."""
    harness = await setup(dut)
    first = line_in_set(3, 50)
    second = line_in_set(4, 51)
    harness.preload([first, second])
    harness.issue(0, UPDATE, lba_of(first, 2), desired=0x111)
    harness.issue(1, UPDATE, lba_of(second, 9), desired=0x222)
    await harness.wait_idle()
    harness.dram.fail_write(first, 1)
    harness.dram.fail_write(second, 2)
    await harness.clean()
    assert harness.counts["writeback_fail"] == 1, "second write-back error not reported"
    harness.check_dram([lba_of(first, offset) for offset in range(LINE_ENTRIES)])
    assert harness.dram.entry(lba_of(second, 9)) != 0x222, "failed write-back reached DRAM"

    reads = harness.dram.reads
    for offset in range(LINE_ENTRIES):
        harness.issue(offset % CLIENTS, LOOKUP, lba_of(second, offset))
    await harness.wait_idle()
    assert harness.dram.reads == reads, "line with a failed slot was fetched from DRAM"
    await harness.clean()
    harness.check_dram()


# interface specification, DRAM port
RETRY_CYCLES = 1024


async def watch_line_writes(harness, address, log):
    """Cycle of every write address and write response of one line, with the response's error."""
    dut = harness.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.axi_awvalid.value) and int(dut.axi_awready.value) and int(dut.axi_awaddr.value) == address:
            log.append(("aw", harness.dram.cycle, None))
        if int(dut.axi_bvalid.value) and int(dut.axi_bready.value) and log and log[-1][0] == "aw":
            log.append(("b", harness.dram.cycle, int(dut.axi_bresp.value) != 0))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_map_writeback_retry(dut):
    """A line refused twice is written again with no clean and no miss on it, at most once per
    retry interval while DRAM keeps refusing, until DRAM takes it."""
    harness = await setup(dut)
    line = line_in_set(6, 52)
    harness.preload([line])
    harness.issue(0, UPDATE, lba_of(line, 4), desired=0x333)
    await harness.wait_idle()

    refusals = 5
    address = harness.dram.line_address(line)
    log = []
    watcher = cocotb.start_soon(watch_line_writes(harness, address, log))
    harness.dram.fail_write(line, refusals)
    await harness.clean()
    assert harness.counts["writeback_fail"] == 1, "second write-back error not reported"
    reads = harness.dram.reads

    for _ in range((refusals + 1) * (RETRY_CYCLES + 100)):
        await RisingEdge(dut.clk)
        if harness.dram.entry(lba_of(line, 4)) == 0x333:
            break
    await harness.wait_idle()
    watcher.cancel()

    responses = [entry for entry in log if entry[0] == "b"]
    writes = [entry[1] for entry in log if entry[0] == "aw"]
    assert [entry[2] for entry in responses] == [True] * refusals + [False], f"write-backs of the line: {log}"
    assert harness.counts["writeback_fail"] == refusals - 1, "a refused retry was not reported"
    for refused, retry in zip(responses[1:refusals], writes[2:]):
        assert retry - refused[1] <= RETRY_CYCLES, f"line written again {retry - refused[1]} cycles after its refusal"
    for first, second in zip(writes[2:], writes[3:]):
        assert second - first >= RETRY_CYCLES, f"line written again after {second - first} cycles"
    assert harness.dram.reads == reads, "retry read the map"
    harness.check_dram()

    # the slot no longer keeps the line, so a miss on it reads DRAM
    harness.issue(1, LOOKUP, lba_of(line, 4))
    await harness.wait_idle()
    assert harness.dram.reads == reads + 1, "line still kept after DRAM took it"


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_map_single_bit(dut):
    """A single-bit error is corrected, counted and written back."""
    harness = await setup(dut)
    line = line_in_set(9, 60)
    harness.preload([line])
    await warm(harness, [line])
    lba = lba_of(line, 6)
    harness.flip_data(lba, [13])
    harness.issue(2, LOOKUP, lba)
    await harness.wait_idle()
    assert harness.counts["ecc_corrected"] == 1, "correction not counted"
    writes = harness.dram.writes
    await harness.clean()
    assert harness.dram.writes == writes + 1, "corrected line not written back"
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_map_double_bit(dut):
    """A double-bit error in a clean line refetches it, with an operation on the same line right
    behind; in a dirty line it poisons the entry; in a dirty victim the entry is written back
    poisoned."""
    harness = await setup(dut)
    clean_line = line_in_set(1, 90)
    dirty_line = line_in_set(2, 91)
    victim_line = line_in_set(3, 92)
    harness.preload([clean_line, dirty_line, victim_line])
    await warm(harness, [clean_line, dirty_line, victim_line])

    # clean line
    reads = harness.dram.reads
    harness.flip_data(lba_of(clean_line, 3), [1, 20])
    harness.issue(0, LOOKUP, lba_of(clean_line, 3))
    harness.issue(1, UPDATE, lba_of(clean_line, 3), desired=0x5555)
    harness.issue(2, LOOKUP, lba_of(clean_line, 8))
    await harness.wait_idle()
    assert harness.dram.reads == reads + 1, "clean line with a double-bit error not refetched"
    assert harness.counts["ecc_double"] == 1

    # dirty line
    harness.issue(0, UPDATE, lba_of(dirty_line, 0), desired=0x777)
    await harness.wait_idle()
    harness.flip_data(lba_of(dirty_line, 11), [0, 31])
    harness.ref[lba_of(dirty_line, 11)] = POISON
    harness.issue(2, LOOKUP, lba_of(dirty_line, 11))
    harness.issue(1, UPDATE, lba_of(dirty_line, 11), desired=0x999)
    await harness.wait_idle()
    assert harness.counts["ecc_double"] == 2

    # dirty victim
    harness.issue(0, UPDATE, lba_of(victim_line, 1), desired=0xABC)
    await harness.wait_idle()
    harness.flip_data(lba_of(victim_line, 14), [4, 5])
    harness.ref[lba_of(victim_line, 14)] = POISON
    await harness.clean()
    assert harness.counts["ecc_double"] == 3

    # only the dirty line's entry is poisoned in the cache; the victim's goes out with its line
    assert harness.stats["ecc_poisoned"] == 1 and harness.stats["poisoned"] == 1, harness.stats
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_fill_waits_for_write_back(dut):
    """A dirty victim is evicted and its line is asked for at once: the fill waits for the write
    response (the DRAM model fails a read that overtakes a pending write)."""
    harness = await setup(dut)
    harness.dram.write_latency = 150
    lines = [line_in_set(tag, 33) for tag in range(9)]
    harness.preload(lines)
    for tag in range(8):
        harness.issue(tag % CLIENTS, UPDATE, lba_of(lines[tag], tag), desired=0x100 + tag)
    await harness.wait_idle()
    harness.issue(0, LOOKUP, lba_of(lines[8], 0))
    await ClockCycles(dut.clk, 12)
    for tag in range(8):
        harness.issue(1 + tag % 2, LOOKUP, lba_of(lines[tag], tag))
    await harness.wait_idle()
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_all_ways_reserved(dut):
    """Nine misses on one set with a long DRAM latency: the ninth waits until an MSHR of the set
    frees, and hits to other sets pass it."""
    harness = await setup(dut, read_latency=150)
    lines = [line_in_set(tag, 120) for tag in range(9)]
    other = line_in_set(1, 121)
    harness.preload(lines + [other])
    await warm(harness, [other])
    for tag in range(9):
        harness.issue(tag % 2, UPDATE, lba_of(lines[tag], 1), desired=0x300 + tag)
    for _ in range(20):
        harness.issue(2, LOOKUP, lba_of(other, harness.rng.randrange(16)))
    await harness.wait_idle()
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=25, timeout_unit="us")
async def test_victim_round_robin(dut):
    """With all 8 ways of a set valid and dirty, misses on the set one at a time evict the ways in
    round-robin order from the set's pointer, never a line just filled."""
    harness = await setup(dut)
    set_index = 170
    lines = [line_in_set(tag, set_index) for tag in range(12)]
    harness.preload(lines)

    # fill the invalid ways, lowest first
    for tag in range(WAYS):
        harness.issue(tag % CLIENTS, UPDATE, lba_of(lines[tag], tag), desired=0x600 + tag)
        await harness.wait_idle()
    assert harness.dram.reads == WAYS, f"{harness.dram.reads} fills for {WAYS} fresh lines"
    assert harness.dram.writes == 0, "write-back while the set still had invalid ways"
    for tag in range(WAYS):
        assert harness.way_of(lines[tag]) == (tag, True), f"line {tag} not dirty in way {tag}"

    # four more misses, one at a time so no way is reserved
    evicted = []
    for tag in range(WAYS, WAYS + 4):
        writes = len(harness.dram.write_log)
        harness.issue(tag % CLIENTS, UPDATE, lba_of(lines[tag], 15 - tag), desired=0x700 + tag)
        await harness.wait_idle()
        log = harness.dram.write_log[writes:]
        assert len(log) == 1, f"miss on line {tag} wrote back {len(log)} lines"
        address, error = log[0]
        assert not error
        victim = [line for line in lines if harness.dram.line_address(line) == address]
        assert victim, f"write-back at {address:#x} is not a line of set {set_index}"
        evicted.append(lines.index(victim[0]))
        harness.check_dram([lba_of(victim[0], offset) for offset in range(LINE_ENTRIES)])

    # the pointer starts anywhere but then steps one way per eviction
    first = evicted[0]
    expected = [(first + step) % WAYS for step in range(4)]
    assert evicted == expected, f"lines evicted in order {evicted}, expected {expected}"

    # every line not evicted still hits
    resident = [tag for tag in range(WAYS + 4) if tag not in evicted]
    reads = harness.dram.reads
    for tag in resident:
        harness.issue(tag % CLIENTS, LOOKUP, lba_of(lines[tag], tag % LINE_ENTRIES))
    await harness.wait_idle()
    assert harness.dram.reads == reads, "a line that round robin kept was fetched again"

    for tag in evicted:
        harness.issue(tag % CLIENTS, LOOKUP, lba_of(lines[tag], 3))
        await harness.wait_idle()
    assert harness.dram.reads == reads + 4, "evicted lines did not miss"
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_same_entry_back_to_back(dut):
    """Changes to one entry from every client in consecutive slots read each other's writes
    through the W-to-E bypass, and the trim of a whole line gives one result per entry."""
    harness = await setup(dut)
    line = line_in_set(6, 10)
    harness.preload([line])
    await warm(harness, [line])
    lba = lba_of(line, 4)
    for round_index in range(20):
        for client in range(CLIENTS):
            if client == 2:
                harness.issue(client, CAS, lba, expected=harness.rng.randrange(2), desired=0x40 + round_index)
            else:
                harness.issue(client, UPDATE, lba, desired=(round_index << 4) | client | 0x1000)
    harness.issue(1, TRIM, lba_of(line, 0), last=15)
    harness.issue(0, LOOKUP, lba)
    await harness.wait_idle()
    await harness.clean()
    harness.check_dram()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_drain_epoch(dut):
    """After a flip, drain done waits for every operation accepted before it."""
    harness = await setup(dut, read_latency=120)
    lines = [line_in_set(tag, 5 + tag) for tag in range(10)]
    harness.preload(lines)
    await ClockCycles(dut.clk, 2)
    assert int(dut.drain_done.value) == 1, "drain not done with nothing in flight"
    for index, line in enumerate(lines):
        harness.issue(index % CLIENTS, UPDATE, lba_of(line, 2), desired=0x50 + index)
    while len(harness.accepts) < 6:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.drain_flip.value = 1
    flip_cycle = harness.cycle
    await FallingEdge(dut.clk)
    dut.drain_flip.value = 0
    old = {(client, ident) for cycle, client, ident in harness.accept_ops if cycle <= flip_cycle}
    done_seen = False
    for _ in range(2000):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.drain_done.value):
            done_seen = True
            break
        if all(not harness.expected.get(key) for key in old):
            assert False, "every older operation returned but drain is not done"
    assert done_seen, "drain never done"
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    waiting = [key for key in old if harness.expected.get(key)]
    assert not waiting, f"drain done with older operations {waiting} in flight"
    assert harness.pending(), "no newer operation was left in flight to tell the epochs apart"
    await harness.wait_idle()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, with a request in the first cycle after reset; the map is
    what DRAM held, and later traffic checks against it."""
    harness = await setup(dut)
    lines = hot_lines()
    harness.preload(lines)
    for _ in range(300):
        harness.random_op(harness.rng.randrange(CLIENTS), lines)
    await ClockCycles(dut.clk, 700)
    assert harness.pending(), "traffic ended before the reset"

    harness.queues = [type(queue)() for queue in harness.queues]
    harness.expected = {}
    harness.records = {}
    harness.responses = {}
    harness.unmatched_ops.clear()
    harness.unmatched_valid_ops.clear()
    harness.last_seq_of = {}
    await harness.reset()
    harness.dram.reset()
    for line in lines:
        for offset in range(LINE_ENTRIES):
            harness.ref[lba_of(line, offset)] = harness.dram.entry(lba_of(line, offset))
    harness.next_seq = 0
    harness.issue(0, LOOKUP, lba_of(lines[0], 3))
    await harness.wait_idle()
    await harness.load_seq(1)
    for _ in range(300):
        harness.random_op(harness.rng.randrange(CLIENTS), lines)
    await harness.wait_idle()
    await harness.clean()
    harness.check_dram()


async def watch_read_ready(harness, log):
    """Counts every cycle out of reset in which RREADY is low, and the cycles in which a fill beat
    waits on the macros of D or W."""
    dut = harness.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if harness.in_reset or int(dut.rst_n.value) == 0:
            continue
        log["cycles"] += 1
        if not int(dut.axi_rready.value):
            log["low"] += 1
        if int(dut.u_cache.fill_valid.value) and int(dut.u_cache.fill_blocked.value):
            log["blocked"] += 1
        if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
            log["beats"] += 1
            if not int(dut.valid_op_ready.value):
                log["stalled_beats"] += 1


def new_ready_log():
    return {"cycles": 0, "low": 0, "blocked": 0, "beats": 0, "stalled_beats": 0}


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_fill_during_commit_stall(dut):
    """Sixteen misses are in flight when a long valid-tracker stall holds updates in D and W, so
    every fill beat meets their lanes. RREADY stays high, the beats wait in the fill buffer, and
    every result is right once the stall ends."""
    harness = await setup(dut, read_latency=120)
    log = new_ready_log()
    cocotb.start_soon(watch_read_ready(harness, log))
    hot = [line_in_set(1, 10 + index) for index in range(4)]
    misses = [line_in_set(2 + index % 4, 40 + index) for index in range(16)]
    harness.preload(hot + misses)
    await warm(harness, hot)

    for index, line in enumerate(misses):
        harness.issue(1 + index % 2, LOOKUP, lba_of(line, (5 * index) % LINE_ENTRIES))
    reads = harness.dram.reads
    for _ in range(400):
        await RisingEdge(dut.clk)
        if harness.dram.reads - reads == len(misses):
            break
    assert harness.dram.reads - reads == len(misses), "misses did not all reach DRAM"

    # mapped values, so every update sends a valid-tracker operation
    harness.valid_op_ready = 0.0
    for index in range(12):
        harness.issue(0, UPDATE, lba_of(hot[index % 4], (5 * index + 3) % LINE_ENTRIES),
                      desired=0x4000 + index)
    await ClockCycles(dut.clk, 600)
    harness.valid_op_ready = 1.0
    await harness.wait_idle()
    await harness.clean()
    harness.check_dram()

    dut._log.info("commit stall: %d beats taken while stalled, %d blocked fill cycles, RREADY low "
                  "in %d of %d cycles", log["stalled_beats"], log["blocked"], log["low"], log["cycles"])
    assert log["low"] == 0, f"RREADY low in {log['low']} cycles out of reset"
    assert log["blocked"] > 400, "the stall did not hold a fill beat on the lanes of D or W"
    assert log["stalled_beats"] == 4 * len(misses), "fill beats did not all arrive during the stall"


async def stall_valid_ops(harness, rounds):
    """Holds the valid-tracker channel low for up to 400 cycles at a time."""
    rng = harness.rng
    for _ in range(rounds):
        harness.valid_op_ready = 0.0
        await ClockCycles(harness.dut.clk, rng.randrange(50, 400))
        harness.valid_op_ready = 0.8
        await ClockCycles(harness.dut.clk, rng.randrange(20, 200))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_random_traffic_long_stalls(dut):
    """Random traffic on many lines under long valid-tracker stalls; RREADY never drops and DRAM
    equals the reference map after a clean."""
    harness = await setup(dut, seed=SEED + 7)
    log = new_ready_log()
    cocotb.start_soon(watch_read_ready(harness, log))
    lines = hot_lines() + [line_in_set(tag, 90 + tag) for tag in range(24)]
    harness.preload(lines)
    harness.record_ready = 0.8
    for burst in range(4):
        harness.dram.read_latency = harness.rng.choice((20, 60, 150))
        harness.dram.backpressure(0.2 if burst % 2 else 0.0, harness.rng)
        stalls = cocotb.start_soon(stall_valid_ops(harness, 4))
        for _ in range(250):
            harness.random_op(harness.rng.randrange(CLIENTS), lines)
        await harness.wait_idle()
        await stalls
        harness.valid_op_ready = 0.8
    await harness.clean()
    harness.check_dram()
    dut._log.info("long stalls: %d results, %d fills, %d beats taken while stalled, %d blocked "
                  "fill cycles", harness.counts["responses"], harness.dram.reads, log["stalled_beats"],
                  log["blocked"])
    assert log["low"] == 0, f"RREADY low in {log['low']} cycles out of reset"
    assert log["stalled_beats"] > 0, "no fill beat arrived during a stall"
    assert int(dut.seq_next.value) == harness.next_seq


def test_map_cache():
    shell = Path(__file__).with_name("tb_map_cache.sv")
    run_unit("tb_map_cache", "test_map_cache", "unit_map", ["map.f"], [shell], seed=SEED, expected=EXPECTED_TESTS)


EXPECTED_TESTS = 19
