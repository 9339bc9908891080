import cocotb

from frontend_env import (DUPLICATE_TAG, FLUSH, LBA_RANGE, NOT_READY, READ, TRIM, WRITE,
                          ZERO_LENGTH, Knobs, start)
from tb.runner import run_unit

NUM_LBAS = 1000


def expect_some(stats, *names):
    for name in names:
        assert stats[name] > 0, f"nothing of {name} happened: {dict(stats)}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def random_traffic(dut):
    env = await start(dut, seed=11, num_lbas=NUM_LBAS)
    stats = await env.run(12000)
    dut._log.info(dict(stats))
    expect_some(stats, "done_read", "done_write", "done_trim", "done_flush", "overtakes",
                "conflicting_accepts", "completed_ahead", "query_hits", "from_buffer",
                "from_die", "retains_sent", "uncorrectable", "poisons", "cpl_stalls", "result_stalls",
                "die_busy_cycles", "die_offers_untaken",
                f"status_{ZERO_LENGTH}", f"status_{LBA_RANGE}", f"status_{DUPLICATE_TAG}",
                "o_stat_read", "o_stat_write", "o_stat_trim", "o_stat_flush", "o_stat_read_block",
                "o_stat_write_block")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def errors_and_not_ready(dut):
    env = await start(dut, seed=12, num_lbas=NUM_LBAS, knobs=Knobs(cmd_rate=0.0))
    last = NUM_LBAS - 4
    env.scripted.extend([(READ, 1, 0, 1, 0), (WRITE, 2, 8, 2, 0), (FLUSH, 3, 0, 0, 0)])

    def errors(env):
        env.hold_handles.add(7)
        env.scripted.extend([
            (WRITE, 7, 100, 8, 1),
            (READ, 7, 100, 1, 0),
            (FLUSH, 7, 0, 0, 0),
            (FLUSH, 8, 0, 0, 0),
            (WRITE, 9, 0, 0, 0),
            (TRIM, 13, 40, 0, 0),
            (READ, 10, last, 5, 0),
            (READ, 11, last, 4, 0),
            (TRIM, 12, 0x7FFFFFFF, 1, 0),
            (WRITE, 14, 0xFFFFFFF0, 0x20, 0),
            (READ, 15, NUM_LBAS, 1, 0),
        ])

    env.hooks[30] = errors
    env.hooks[150] = lambda env: env.extra_handles.extend([(9, 0xAAAA), (11, 0xBBBB), (200, 0xCCCC)])
    env.hooks[300] = lambda env: env.release_handles(7)
    env.hooks[380] = lambda env: env.extra_handles.append((7, 0xDDDD))
    stats = await env.run(400, unmounted=range(0, 20))
    dut._log.info(dict(stats))
    assert stats[f"status_{NOT_READY}"] == 3, dict(stats)
    assert stats[f"status_{DUPLICATE_TAG}"] == 2, dict(stats)
    assert stats[f"status_{ZERO_LENGTH}"] == 2, dict(stats)
    assert stats[f"status_{LBA_RANGE}"] == 4, dict(stats)
    assert stats["done_write"] == 1 and stats["done_read"] == 1 and stats["done_flush"] == 1
    assert stats["releases"] == 4, dict(stats)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def conflict_ordering(dut):
    env = await start(dut, seed=13, num_lbas=NUM_LBAS, knobs=Knobs(cmd_rate=0.0))
    env.hold_handles.update({1, 5})
    env.scripted.extend([
        (WRITE, 1, 100, 16, 0),
        (READ, 2, 110, 1, 0),
        (READ, 3, 500, 4, 0),
        (TRIM, 4, 90, 11, 0),
        (WRITE, 5, 115, 5, 0),
        (READ, 6, 0, 600, 0),
        (READ, 8, 101, 2, 0),
        (WRITE, 9, 700, 3, 0),
    ])
    env.hooks[400] = lambda env: env.release_handles(1)
    env.hooks[401] = lambda env: env.release_handles(5)
    stats = await env.run(600)
    dut._log.info(dict(stats))
    done = env.completed_at
    # orders are acceptance numbers: 0 write A, 1 read B, 2 read C, 3 trim D, 4 write E,
    # 5 read F, 6 read G, 7 write H; only B, D, E, F and G conflict with A
    assert done[2] < done[0] and done[7] < done[0], done
    for younger in (1, 3, 4, 5, 6):
        assert done[younger] > done[0], done
    for older in (3, 4):
        assert done[5] > done[older], done


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def reset_in_traffic(dut):
    env = await start(dut, seed=14, num_lbas=NUM_LBAS)

    def first_command(env):
        tag = env.free_tags()[0]
        return (READ, tag, 5, 2, 0)

    resets = {2500: 3, 5000: 1, 7500: 5}
    stats = await env.run(9000, resets=resets, first_cycle_command=first_command,
                          unmounted=range(7505, 7520))
    dut._log.info(dict(stats))
    assert stats["resets"] == 3 and stats["first_cycle_commands"] == 3, dict(stats)
    assert stats[f"status_{NOT_READY}"] >= 1, dict(stats)
    expect_some(stats, "done_read", "done_write", "done_flush")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def backpressure_and_long_reads(dut):
    knobs = Knobs(cmd_rate=0.03, result_rate=0.25, cpl_rate=0.3, long_share=0.15, long_nlb=300,
                  op_weights={READ: 6, WRITE: 2, TRIM: 1, FLUSH: 1}, query_rate=0.4,
                  die_rate=0.4, map_rate=0.5, block_rate=0.4)
    env = await start(dut, seed=15, num_lbas=NUM_LBAS, knobs=knobs)
    stats = await env.run(6000)
    dut._log.info(dict(stats))
    assert stats["result_stalls"] > 1000 and stats["cpl_stalls"] > 100, dict(stats)
    expect_some(stats, "done_read", "uncorrectable", "tracker_full")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def flush_ordering(dut):
    knobs = Knobs(op_weights={READ: 1, WRITE: 4, TRIM: 2, FLUSH: 3}, barrier_rate=0.3,
                  barrier_delay=(20, 150))
    env = await start(dut, seed=16, num_lbas=NUM_LBAS, knobs=knobs)
    stats = await env.run(8000)
    dut._log.info(dict(stats))
    assert stats["most_flushes"] >= 4, dict(stats)
    expect_some(stats, "done_flush", "done_write", "done_trim")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def trims_starved_of_credits(dut):
    knobs = Knobs(cmd_rate=0.05, credit_pool=4, credit_delay=(5, 40),
                  op_weights={READ: 3, WRITE: 2, TRIM: 4, FLUSH: 1})
    env = await start(dut, seed=17, num_lbas=NUM_LBAS, knobs=knobs)
    stats = await env.run(6000)
    dut._log.info(dict(stats))
    assert stats["done_trim"] > 50 and stats["credit_empty"] > 500, dict(stats)
    assert stats["largest_take"] <= knobs.credit_pool, dict(stats)
    expect_some(stats, "done_read", "done_write", "done_flush", "credits_returned")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def unmapped_trim_returns_credits(dut):
    knobs = Knobs(cmd_rate=0.0, credit_pool=4, credit_delay=(400, 450))
    env = await start(dut, seed=18, num_lbas=NUM_LBAS, knobs=knobs)
    for lba in range(200, 264):
        env.map.pop(lba, None)
    for lba in range(300, 308):
        env.map[lba] = env.fresh_ppa()
    env.resync_reference()

    # 64 unmapped entries on 4 credits finish only if every credit comes back from the front end
    env.scripted.extend([(TRIM, 1, 200, 64, 0), (READ, 2, 200, 64, 0)])
    stats = await env.run(1500, drain=False)
    assert 0 in env.completed_at and 1 in env.completed_at, env.completed_at
    assert stats["credits_returned"] == 64 and env.credit == knobs.credit_pool, dict(stats)

    # mapped entries make records, whose credits wait for the journal
    start_cycle = env.cycle
    env.scripted.append((TRIM, 3, 300, 8, 0))
    await env.run(env.cycle + 310, drain=False)
    assert 2 not in env.completed_at and env.credit == 0, (env.completed_at, env.credit)
    stats = await env.run(env.cycle + 10)
    assert env.completed_at[2] - start_cycle >= 400, env.completed_at
    assert stats["credits_returned"] == 64 and stats["credits_taken"] == 72, dict(stats)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def throttle_holds_trims_only(dut):
    knobs = Knobs(cmd_rate=0.0)
    env = await start(dut, seed=22, num_lbas=NUM_LBAS, knobs=knobs)
    for lba in range(200, 232):
        env.map[lba] = env.fresh_ppa()
    env.resync_reference()

    # while throttled the trim (order 0) issues nothing and a read of other LBAs (order 1) still
    # completes
    env.throttle = True
    env.scripted.extend([(TRIM, 1, 200, 32, 0), (READ, 2, 400, 16, 0)])
    stats = await env.run(800, drain=False)
    assert stats["credits_taken"] == 0, dict(stats)
    assert 1 in env.completed_at and 0 not in env.completed_at, env.completed_at

    env.throttle = False
    stats = await env.run(env.cycle + 800)
    assert 0 in env.completed_at and stats["credits_taken"] == 32, (env.completed_at, dict(stats))


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def rejected_tag_reuse(dut):
    env = await start(dut, seed=19, num_lbas=NUM_LBAS, knobs=Knobs(cmd_rate=0.0, cpl_rate=0.0))
    rounds = [
        (0, (READ, 5, NUM_LBAS - 1, 2, 0), (READ, 5, 20, 1, 0), (READ, 5, 100, 2, 0)),
        (400, (WRITE, 6, 40, 0, 0), (FLUSH, 6, 0, 0, 0), (WRITE, 6, 40, 3, 0)),
        (800, (FLUSH, 7, 0, 0, 0), (TRIM, 7, 70, 1, 0), (TRIM, 7, 60, 4, 0)),
    ]
    rejected_at = {}
    reuse = {tag: later for _, (_, tag, *_), _, later in rounds}

    # the command after a rejected completion goes in the very next cycle
    def on_complete(env, tag, status):
        if tag in reuse and tag not in rejected_at:
            rejected_at[tag] = (env.cycle, status)
            env.scripted.append(reuse[tag])

    env.on_complete = on_complete

    def hold(rejected, early):
        def apply(env):
            env.knobs.cpl_rate = 0.0
            env.scripted.extend([rejected, early])
            if rejected[0] == WRITE:
                env.extra_handles.append((rejected[1], 0xEEEE))
        return apply

    def release(rejected):
        def apply(env):
            if rejected[0] == WRITE:
                assert env.stats["releases"] == 1, "handle of a rejected write not released at once"
            env.knobs.cpl_rate = 1.0
            # offered in the cycle in which the rejected completion transfers
            env.scripted.append((READ, rejected[1], 200, 1, 0))
        return apply

    for base, rejected, early, _ in rounds:
        env.hooks[base] = hold(rejected, early)
        env.hooks[base + 60] = release(rejected)
    stats = await env.run(1200, unmounted=range(800, 801))
    dut._log.info(dict(stats))

    accepted = {}
    for cycle, fields, expect in env.accept_log:
        accepted.setdefault(fields[1], []).append((cycle, fields, expect))
    for base, rejected, early, later in rounds:
        tag = rejected[1]
        done_cycle, status = rejected_at[tag]
        assert status in (LBA_RANGE, ZERO_LENGTH, NOT_READY), rejected_at
        assert done_cycle == base + 60, (tag, rejected_at[tag])
        history = accepted[tag]
        assert [fields for _, fields, _ in history] == \
            [rejected, early, (READ, tag, 200, 1, 0), later], history
        assert [expect for _, _, expect in history[1:]] == [DUPLICATE_TAG, DUPLICATE_TAG, 0], history
        assert history[2][0] == done_cycle and history[3][0] == done_cycle + 1, history
    assert stats[f"status_{DUPLICATE_TAG}"] == 6, dict(stats)
    assert stats["done_read"] == 1 and stats["done_write"] == 1 and stats["done_trim"] == 1
    assert stats["releases"] == 1, dict(stats)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def surplus_handles_before_tag_reuse(dut):
    # the buffer port is held, so both surplus handles are still queued when the tag is reused
    env = await start(dut, seed=23, num_lbas=NUM_LBAS,
                      knobs=Knobs(cmd_rate=0.0, cpl_rate=1.0, buffer_rate=0.0))
    tag = 9
    surplus = [(tag, 0xE001), (tag, 0xE002)]
    reused_at = []

    def reuse(env):
        env.hold_handles.add(tag)
        env.scripted.append((WRITE, tag, 300, 2, 0))

    def on_complete(env, done_tag, status):
        if done_tag == tag and not reused_at:
            reused_at.append(env.cycle)
            env.hooks[env.cycle + 7] = reuse

    def open_buffer(env):
        assert env.stats["releases"] == 0 and env.stats["done_write"] == 0, dict(env.stats)
        env.knobs.buffer_rate = 1.0

    def send_own(env):
        assert env.stats["releases"] == len(surplus), dict(env.stats)
        env.release_handles(tag)

    env.on_complete = on_complete
    env.scripted.append((WRITE, tag, NUM_LBAS - 1, 3, 0))
    env.hooks[4] = lambda env: env.extra_handles.extend(surplus)
    env.hooks[60] = open_buffer
    env.hooks[100] = send_own
    stats = await env.run(300)
    dut._log.info(dict(stats))
    assert reused_at and reused_at[0] < 50, reused_at
    assert stats["done_write"] == 1 and stats["write_blocks"] == 2, dict(stats)
    assert stats["releases"] == len(surplus), dict(stats)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def busy_die_holds_up_no_other(dut):
    # fixed delays, so the two runs differ only in the held die
    knobs = Knobs(cmd_rate=0.0, die_busy_rate=0.0, die_rate=1.0, map_rate=1.0, map_miss_share=0.0,
                  map_delay=(10, 10), die_delay=(30, 30), query_rate=1.0, result_rate=1.0,
                  cpl_rate=1.0, foreign_resp_share=0.0)
    env = await start(dut, seed=20, num_lbas=NUM_LBAS, knobs=knobs)
    busy = 5
    others = [die for die in range(64) if die != busy]
    for lba in range(64):
        env.map[lba] = env.fresh_ppa(die=busy)
    for lba in range(100, 356):
        env.map[lba] = env.fresh_ppa(die=others[lba % len(others)])
    env.resync_reference()

    # reads to the busy die go first, so they are the first to reach the die port
    def batch(first_tag):
        busy_reads = [(READ, first_tag + index, 8 * index, 8, 0) for index in range(8)]
        other_reads = [(READ, first_tag + 8 + index, 100 + 8 * index, 8, 0) for index in range(32)]
        return busy_reads + other_reads

    # reference run with every die ready
    start_cycle = env.cycle
    env.scripted.extend(batch(0))
    await env.run(env.cycle + 100)
    normal = max(env.completed_at[order] for order in range(8, 40)) - start_cycle

    # the same reads with the busy die's ready bit held low
    start_cycle = env.cycle
    env.held_dies.add(busy)
    env.scripted.extend(batch(40))
    limit = start_cycle + normal + normal // 10 + 10
    await env.run(limit, drain=False)
    late = [order for order in range(48, 80) if order not in env.completed_at]
    assert not late, f"reads to ready dies not done within {limit - start_cycle} cycles: {late}"
    held = max(env.completed_at[order] for order in range(48, 80)) - start_cycle
    assert not any(order in env.completed_at for order in range(40, 48)), env.completed_at
    assert not any(die == busy for cycle, die in env.die_read_log if cycle >= start_cycle)
    dut._log.info(f"reads to ready dies done in {held} cycles with die {busy} held, "
                  f"{normal} cycles with every die ready")

    # after release the held reads complete
    release = env.cycle
    env.held_dies.clear()
    stats = await env.run(env.cycle + 1)
    assert all(env.completed_at[order] > release for order in range(40, 48)), env.completed_at
    assert stats["done_read"] == 80 and stats["from_die"] == 640, dict(stats)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def first_cycle_after_reset(dut):
    env = await start(dut, seed=21, num_lbas=NUM_LBAS, knobs=Knobs(cmd_rate=0.2))

    def first_command(env):
        return (READ, env.free_tags()[0], 5, 2, 0)

    # the power-up reset ends before cycle 0, the others before cycles 401 and 802
    env.scripted.append(first_command(env))
    resets = {400: 1, 800: 2}
    stats = await env.run(1200, resets=resets, first_cycle_command=first_command,
                          unmounted=(0, 802))
    dut._log.info(dict(stats))
    first = {cycle: expect for cycle, _, expect in env.accept_log if cycle in (0, 401, 802)}
    assert first == {0: NOT_READY, 401: 0, 802: NOT_READY}, first
    assert stats["resets"] == 2 and stats[f"status_{NOT_READY}"] == 2, dict(stats)
    expect_some(stats, "done_read", "done_write")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def stalled_retain_holds_result(dut):
    # every retain waits 50 cycles on the buffer port while the host takes results at once
    knobs = Knobs(cmd_rate=0.0, confirm_delay=(5000, 5000), retain_delay=(50, 50),
                  retain_stall_share=0.0, result_rate=1.0)
    env = await start(dut, seed=22, num_lbas=NUM_LBAS, knobs=knobs)
    env.scripted.append((WRITE, 1, 200, 8, 0))
    env.hooks[200] = lambda env: env.scripted.extend([(READ, 2, 200, 8, 0), (READ, 3, 204, 4, 0)])
    stats = await env.run(600)
    dut._log.info(dict(stats))
    assert stats["from_buffer"] == 12 and stats["retains_sent"] == 12, dict(stats)
    assert stats["longest_retain_wait"] >= 50 and stats["most_retains"] == 8, dict(stats)
    expect_some(stats, "retain_full")


def test_frontend():
    run_unit("dcf_cmd_frontend", "test_frontend", "unit_frontend", ["frontend.f"], parameters={"NUM_LBAS": NUM_LBAS},
             expected=14)
