from pathlib import Path

import cocotb

from journal_env import (COLD, DONE_DEPTH, GC, HOT, LINE, NUM_DIES, NUM_PLANES, NUM_WLS, TRIM_CREDITS, Config,
                         is_control, older, record_seq, start)

from tb.runner import run_unit


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await env.step()
    raise AssertionError(f"timed out waiting for {what}: {env.stats}")


async def add_slots(env, stream_index, count):
    """Give data slots of one stream's filling die word line, one per cycle."""
    stream = env.streams[stream_index]
    for _ in range(count):
        await wait_for(env, lambda: stream.current is not None, 500, "a filling die word line")
        env.assign_slot(stream)
        await env.step()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def records_reach_their_summaries(dut):
    """Random slot records on three streams, trims, failed CAS slots, OPEN records and backpressure."""
    env = await start(dut, Config(slot_rate=0.5, trim_rate=0.05), seed=11)
    await env.run(9000)
    await env.drain()
    stats = env.stats
    assert stats["staged"] > 100 and stats["extras"] > 100 and stats["open_records"] >= 12, stats
    assert stats["open_durable"] >= 3, stats
    assert stats["poisons"] > 20 and stats["credit_returns"] > 100, stats


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def many_records_in_one_die_word_line(dut):
    """Trims fill die word lines past one summary slot, across the sequence wrap."""
    env = await start(dut, Config(slot_rate=0.005, trim_rate=0.9, early_seal=0.0, streams=(HOT, GC)), seed=21,
                      seq_start=(1 << 32) - 1500)
    await env.run(4000)
    await env.drain()
    assert env.stats["multi_summary"] >= 1 and env.stats["most_summaries"] >= 8, env.stats
    assert env.stats["fewest_trim_credits"] == 0 and env.stats["credit_waits"] > 100, env.stats
    assert env.seq_next < 1 << 20, "the sequence did not wrap"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def flush_waits_for_durable_records(dut):
    """Flushes and gate barriers in traffic, then a flush that pads exactly the stale streams."""
    env = await start(dut, Config(slot_rate=0.3, trim_rate=0.05, program_delay=200), seed=31,
                      seq_start=(1 << 32) - 3000)
    for round_index in range(20):
        await env.run(env.rng.randrange(100, 400))
        env.flushes.append(env.seq_next)
        if round_index % 3 == 0:
            env.gates.append((env.seq_next - env.rng.randrange(1, 50)) & 0xFFFFFFFF)
    await env.drain()
    assert env.stats["flushes"] >= 21 and env.stats["pads"] > 0, env.stats

    # hot and GC hold records below the target, cold only newer ones
    env.cfg.trim_rate = 0.0
    await add_slots(env, HOT, 3)
    await add_slots(env, GC, 2)
    target = env.seq_next
    env.flushes.append(target)
    await add_slots(env, COLD, 2)
    env.pads_seen.clear()
    await wait_for(env, lambda: env.stats["flushes"] == 22, 3000, "the flush")
    padded = sorted(key[0] for key in env.pads_seen)
    assert padded == [HOT, GC], f"padded streams {padded}"
    assert not older(env.last_dut_durable, target)

    # a flush with nothing older left to pad completes without a pad
    env.pads_seen.clear()
    env.flushes.append(target)
    await wait_for(env, lambda: env.stats["flushes"] == 23, 200, "the second flush")
    assert env.pads_seen == [], env.pads_seen
    await env.drain()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def records_move_to_gc_while_hot_waits(dut):
    """Protocol model counterexample 2 at this level: a trim while the hot stream has no place."""
    env = await start(dut, Config(slot_rate=0.2, trim_rate=0.0), seed=41)
    await env.run(1500)
    hot = env.streams[HOT]
    hot.hold = True
    await wait_for(env, lambda: hot.current is not None, 500, "a hot die word line")
    hot.current.padded = True
    await wait_for(env, lambda: hot.current is None, 500, "the hot die word line to seal")
    env.successor_wait = 1
    before = env.stats["gc_extras"]
    trims = 0
    while trims < 30:
        trims += env.trim(entries=1, changed=1.0)
        await env.run(env.rng.randrange(1, 20))
    env.flushes.append(env.seq_next)
    flushed = env.stats["flushes"] + 1
    await wait_for(env, lambda: env.stats["flushes"] == flushed, 5000, "the flush")
    assert env.stats["gc_extras"] - before == 30, env.stats
    env.successor_wait = 0
    hot.hold = False
    env.cfg.trim_rate = 0.05
    await env.run(1500)
    await env.drain()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def trim_ahead_of_a_waiting_program(dut):
    """A trim reaches the journal while the hot stream waits for a die whose program waits for the
    records behind the trim. The trim waits aside and the program goes ahead."""
    env = await start(dut, Config(slot_rate=0.0, trim_rate=0.0, cas_fail_rate=0.0, streams=(HOT,)), seed=81)
    hot = env.streams[HOT]
    await wait_for(env, lambda: hot.current is not None, 200, "a hot die word line")
    held = hot.current
    env.hold_dwl = held
    await add_slots(env, HOT, 3)
    held.padded = True

    # every other die takes one slot and programs, then the cursor is back at the held die
    for _ in range(NUM_DIES - 1):
        await wait_for(env, lambda: hot.current is not None and not hot.current.padded, 200, "the next die")
        await add_slots(env, HOT, 1)
        hot.current.padded = True
    await wait_for(env, lambda: hot.current is None and hot.die == held.die, 200, "the cursor at the held die")
    await env.run(300)
    assert hot.current is None and held.sealed and not held.staged, "the held program did not wait"

    # the trim first, then the updates of the held slots
    assert env.trim(entries=1, changed=1.0) == 1
    trim_seq = record_seq(env.side_order[-1])
    env.release_held(held)
    assert all(older(trim_seq, record_seq(record)) for record in held.slot_records)
    await wait_for(env, lambda: held.staged, 500, "the held die word line to stage")
    assert env.side_order and record_seq(env.side_order[0]) == trim_seq, \
        "the trim was placed before the held die word line opened again"

    env.flushes.append(env.seq_next)
    await wait_for(env, lambda: env.stats["flushes"] == 1, 3000, "the flush")
    home = [dwl for dwl in env.dwls if any(record_seq(record) == trim_seq for record in dwl.extra_records)]
    assert [dwl.key for dwl in home] == [(HOT, held.die, held.sb, held.wl + 1)], [dwl.key for dwl in home]
    assert int(dut.trim_credit.value) == TRIM_CREDITS
    await env.drain()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def commit_is_never_held_by_the_span(dut):
    """Protocol model counterexample 1 at this level: the mark is reached between two records."""
    env = await start(dut, Config(slot_rate=0.0, trim_rate=0.0, cas_fail_rate=0.0, streams=(HOT,)), seed=51)
    await env.run(20)
    env.set_span(s0=env.seq_next, mark=1)
    await env.run(5)
    assert int(dut.span_ok.value) == 1
    await add_slots(env, HOT, 1)
    await wait_for(env, lambda: int(dut.span_ok.value) == 0, 10, "the throttle")
    await add_slots(env, HOT, 1)
    await env.run(3)
    env.flushes.append(env.seq_next)
    await wait_for(env, lambda: env.stats["flushes"] == 1, 3000, "the flush")
    assert env.stats["records"] >= 2 and env.stats["span_low_accepts"] >= 1, env.stats

    # checkpoint commits and moves S0
    env.set_span(s0=env.seq_next)
    await env.run(5)
    assert int(dut.span_ok.value) == 1

    # records keep flowing with the throttle down, with RETIRE records among them
    env.cfg.slot_rate = 0.6
    env.set_span(mark=40)
    retires = 0
    while retires < 6:
        await env.run(150)
        retires += int(env.retire(retires % NUM_DIES, retires % NUM_PLANES, 100 + retires))
    await env.drain()
    assert env.stats["span_low_accepts"] > 100 and env.stats["extras"] == 6, env.stats


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def failed_program_holds_its_records(dut):
    """A program failure keeps the records non-durable while the allocator re-drives, and the hold
    ends once every record numbered before the re-drive settled is durable."""
    env = await start(dut, Config(slot_rate=0.4, trim_rate=0.05), seed=61)
    await env.run(800)
    env.redrive_busy = True
    env.fail_stream = HOT
    await wait_for(env, lambda: env.stats["failed"] == 1, 3000, "the failure report")
    failed = [dwl for dwl in env.dwls if dwl.fail][0]
    oldest = min(failed.seqs, key=lambda seq: (seq - env.seq_start) & 0xFFFFFFFF)
    env.flushes.append(env.seq_next)
    await env.run(1500)
    assert env.stats["flushes"] == 0, "flush done over a failed die word line"
    assert not older(oldest, env.last_dut_durable), "durable sequence passed a failed record"

    # the re-drive settles; the lost records count as durable once every later one is
    bound = env.seq_next
    env.hold_targets.append(bound)
    env.redrive_busy = False
    env.settle_failed(failed)
    await wait_for(env, lambda: not older(env.last_dut_durable, bound), 20000, "the end of the hold")
    env.hold_targets.clear()
    await env.drain()
    assert env.stats["flushes"] == 2, env.stats


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def failed_program_journals_its_trims_again(dut):
    """Trims, poisons and RETIREs in a failed die word line are journaled again with their own
    sequence numbers, and a flush waits until those copies are durable."""
    env = await start(dut, Config(slot_rate=0.2, trim_rate=0.3, streams=(HOT,)), seed=83)
    await env.run(300)
    for index in range(3):
        env.retire(index, index % NUM_PLANES, 200 + index)
    env.redrive_busy = True
    env.fail_stream = HOT
    await wait_for(env, lambda: env.stats["failed"] == 1, 3000, "the failure report")
    failed = [dwl for dwl in env.dwls if dwl.fail][0]
    kept = list(failed.extra_records)
    assert [record for record in kept if not is_control(record)], "no trim or poison in the failed word line"
    flush = env.seq_next
    env.flushes.append(flush)
    env.redrive_busy = False
    env.settle_failed(failed)
    await env.drain()

    # each copy sits in a later die word line of the stream, in the order of the failed one
    copies = [record for dwl in env.dwls if dwl is not failed for record in dwl.again_records]
    assert copies == kept, "records journaled again differ from those of the failed word line"
    assert env.stats["flushes"] == 2, env.stats


async def program_one_slot(env, stream_index, limit=300):
    """Give the stream's next die word line one slot and pad it, or None if none opens in time."""
    stream = env.streams[stream_index]
    for _ in range(limit):
        if stream.current is not None and not stream.current.padded:
            dwl = stream.current
            env.assign_slot(stream)
            dwl.padded = True
            await env.step()
            return dwl
        await env.step()
    return None


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def second_failure_while_a_read_back_waits(dut):
    """A failed die word line's trims wait for a hot place while the hot cursor waits for a program
    status, and a GC program fails meanwhile. Every status is still taken and both failures are
    handled."""
    env = await start(dut, Config(slot_rate=0.0, trim_rate=0.0, cas_fail_rate=0.0, streams=(HOT, GC)), seed=91)
    hot = env.streams[HOT]

    # the hot program of die 0 waits for the updates of its slots
    await wait_for(env, lambda: hot.current is not None, 200, "a hot die word line")
    held = hot.current
    env.hold_dwl = held
    await add_slots(env, HOT, 2)
    held.padded = True
    middle = []
    for _ in range(NUM_DIES - 2):
        middle.append(await program_one_slot(env, HOT))
    await wait_for(env, lambda: all(dwl.staged for dwl in middle), 500, "the middle dies to stage")

    # the last die's word line holds trims and fails, then the cursor waits at die 0
    await wait_for(env, lambda: hot.current is not None and not hot.current.padded, 200, "the last die")
    failed = hot.current
    await add_slots(env, HOT, 2)
    trims = 0
    while trims < 24:
        trims += env.trim(entries=1, changed=1.0)
        await env.step()
    await wait_for(env, lambda: len(failed.extra_records) == 24, 500, "the trims to be placed")
    env.fail_stream = HOT
    failed.padded = True
    await wait_for(env, lambda: env.stats["failed"] == 1, 3000, "the first failure report")
    assert failed.fail and hot.current is None and hot.die == held.die, "the cursor is not at the held die"
    env.hold_targets.append(env.seq_next)
    env.settle_failed(failed)

    # a GC program fails while the read-back waits, and the GC stream keeps programming
    env.fail_stream = GC
    gc_programs = []
    for _ in range(3 * DONE_DEPTH):
        dwl = await program_one_slot(env, GC)
        assert dwl is not None, f"the GC stream stopped after {len(gc_programs)} programs: {env.stats}"
        gc_programs.append(dwl)
    second = [dwl for dwl in gc_programs if dwl.fail]
    assert len(second) == 1, "no GC program failed"
    assert second[0].status and second[0] not in env.dones, "the GC failure was not taken"
    assert env.stats["failed"] == 1 and env.again_waiting, "the first read-back no longer waits"
    env.hold_targets.append(env.seq_next)

    # the held program's status is taken, so the hot stream opens and takes the trims
    env.release_held(held)
    await wait_for(env, lambda: env.stats["failed"] == 2, 5000, "the second failure report")
    env.settle_failed(second[0])
    await env.drain()
    copies = [record for dwl in env.dwls if dwl is not failed for record in dwl.again_records]
    assert copies == failed.extra_records, "records journaled again differ from those of the failed word line"
    assert all(dwl.stream == HOT for dwl in env.dwls if dwl.again_records), "copies outside the hot stream"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def hot_die_with_both_buffers_failed(dut):
    """Two hot programs of one die fail within one hold, and a GC die word line's trims are read
    back while the hot stream waits to open that die again. The buffer whose read-back has ended
    takes the open, so the trims find a hot place and the hold ends."""
    env = await start(dut, Config(slot_rate=0.0, trim_rate=0.0, cas_fail_rate=0.0, streams=(HOT, GC)), seed=97)
    hot = env.streams[HOT]
    gc = env.streams[GC]
    last = NUM_DIES - 1

    def opened(dwl):
        return dwl is not None and all(offer is not dwl for offer in env.opens)

    # the last die fails on two word lines in a row while the re-drive keeps the hold
    env.redrive_busy = True
    failed = []
    for _ in range(2):
        middle = [await program_one_slot(env, HOT) for _ in range(last)]
        assert all(middle), "a hot die word line did not open"
        await wait_for(env, lambda: all(dwl.staged for dwl in middle), 500, "the other dies to stage")
        env.fail_stream = HOT
        dwl = await program_one_slot(env, HOT)
        assert dwl is not None and dwl.die == last, "the hot stream is not at the last die"
        failed.append(dwl)
        await wait_for(env, lambda: env.stats["failed"] == len(failed), 3000, "the hot failure report")
    for _ in range(last):
        assert await program_one_slot(env, HOT) is not None, "a hot die word line did not open"

    # a GC die word line takes trims while the hot stream waits, then fails
    await wait_for(env, lambda: opened(gc.current), 500, "a GC die word line")
    third = gc.current
    await add_slots(env, GC, 1)
    env.successor_wait = 1 << HOT
    trims = 0
    while trims < 24:
        trims += env.trim(entries=1, changed=1.0)
        await env.step()
    await wait_for(env, lambda: len(third.extra_records) == 24, 1000, "the trims to be placed")
    env.successor_wait = 0
    env.fail_stream = GC
    third.padded = True
    await wait_for(env, lambda: env.stats["failed"] == 3, 3000, "the GC failure report")

    # the re-drive settles, and the hot stream opens the last die again in a buffer already read
    env.hold_targets.append(env.seq_next)
    env.redrive_busy = False
    for dwl in failed + [third]:
        env.settle_failed(dwl)
    await wait_for(env, lambda: hot.current is not None and hot.current.die == last and opened(hot.current),
                   5000, "the hot stream to open the last die again")
    await env.drain()
    copies = [record for dwl in env.dwls if dwl.fail is False for record in dwl.again_records]
    assert copies == third.extra_records, "records journaled again differ from those of the GC word line"
    assert all(dwl.stream == HOT for dwl in env.dwls if dwl.again_records), "copies outside the hot stream"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def read_back_while_its_die_has_no_free_buffer(dut):
    """A hot die word line with many trims fails, and the next hot program of that die fails before
    the first is read back. Neither buffer of that die is free, so the hot stream offers no open there
    and counts as waiting, the trims read back go to the GC stream, and once the read-back has freed
    its buffer the hot stream opens the die again."""
    env = await start(dut, Config(slot_rate=0.0, trim_rate=0.0, cas_fail_rate=0.0, streams=(HOT, GC)), seed=101)
    hot = env.streams[HOT]
    last = NUM_DIES - 1
    env.redrive_busy = True
    env.failed_hold = True

    async def other_dies():
        dwls = [await program_one_slot(env, HOT) for _ in range(last)]
        assert all(dwls), "a hot die word line did not open"
        await wait_for(env, lambda: all(dwl.staged for dwl in dwls), 500, "the other dies to stage")

    # the first failure holds far more trims than the read-back queue
    await other_dies()
    await wait_for(env, lambda: hot.current is not None and not hot.current.padded, 300, "the last die")
    first = hot.current
    assert first.die == last, "the hot stream is not at the last die"
    await add_slots(env, HOT, 1)
    trims = 0
    while trims < 200:
        # the credit count shows a take one cycle late
        trims += env.trim(entries=LINE, changed=1.0)
        await env.run(2)
    await wait_for(env, lambda: len(first.extra_records) == trims, 2000, "the trims to be placed")
    env.fail_stream = HOT
    first.padded = True
    await wait_for(env, lambda: first.done_taken, 3000, "the first failed status")

    # the second failure on the same die, while the first waits for its read-back
    await other_dies()
    env.fail_stream = HOT
    second = await program_one_slot(env, HOT)
    assert second is not None and second.die == last, "the second hot program is not on the last die"
    await wait_for(env, lambda: second.done_taken, 3000, "the second failed status")
    await other_dies()
    await env.run(50)
    assert hot.current is None and hot.die == last and hot.journal_wait, "the hot stream does not wait at the last die"
    assert env.open_full(HOT, last), "the journal does not report the last die full"

    # the read-back of the first runs, its trims go to the GC stream, and the hot stream opens the die
    env.failed_hold = False
    env.hold_targets.append(env.seq_next)
    env.redrive_busy = False
    for dwl in (first, second):
        env.settle_failed(dwl)
    await wait_for(env, lambda: hot.current is not None and hot.current.die == last, 20000,
                   "the hot stream to open the last die again")
    await env.drain()
    copies = [record for dwl in env.dwls if dwl.fail is False for record in dwl.again_records]
    assert copies == first.extra_records, "records journaled again differ from those of the failed word line"
    moved = [record for dwl in env.dwls if dwl.stream == GC for record in dwl.again_records]
    assert len(moved) > 0, "no record read back went to the GC stream"
    assert env.stats["refused_opens"] == 0, f"the journal refused {env.stats['refused_opens']} opens"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with records, writes and barriers in flight, then traffic from the first cycle."""
    env = await start(dut, Config(slot_rate=0.5, trim_rate=0.1), seed=71)
    await env.run(1200)
    env.flushes.append(env.seq_next)
    await env.run(37)
    env.seq_start = (1 << 32) - 700
    await env.reset(cycles=3)
    env.flushes.append(env.seq_next)
    env.gates.append(env.seq_next)
    await env.run(2500)
    await env.drain()
    assert env.stats["staged"] > 20, env.stats


def test_journal():
    extra = ["rtl/port/dcf_dram_port.sv", Path(__file__).with_name("tb_journal.sv")]
    parameters = {"NUM_DIES": NUM_DIES, "NUM_PLANES": NUM_PLANES, "NUM_WLS": NUM_WLS}
    run_unit("tb_journal", "test_journal", "unit_journal", ["journal.f"], extra, parameters, seed=7, expected=12)
