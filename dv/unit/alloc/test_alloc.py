import cocotb
import pytest

import alloc_model as m
from alloc_env import Config, start

from tb.runner import run_unit


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def steady_traffic(dut):
    env = await start(dut, Config(), seed=11)
    await env.run(12000)
    await env.drain(6000)
    env.check_end()
    stats = env.stats
    dut._log.info(f"steady traffic: {stats}")
    assert stats["programs"] > 60 and stats["closed"] >= 3 and stats["switches"] >= 6, stats
    assert stats["cas_fail"] > 10 and stats["hits"] > 100 and stats["misses"] > 100, stats
    assert stats["retains"] == stats["hits"] and stats["extras"] > 20 and stats["pads"] > 5, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def backpressure(dut):
    config = Config(ready_rate=0.3, write_rate=0.8, reloc_rate=0.4, query_rate=0.6,
                    map_delay=80, program_delay=200)
    env = await start(dut, config, seed=12)
    await env.run(8000)
    await env.drain(10000)
    env.check_end()
    assert env.stats["programs"] > 20 and env.stats["switches"] >= 3, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def summary_overflow(dut):
    # records that set no slot fill the hot die word lines past one summary
    config = Config(extra_rate=0.95, gc_extra_rate=0.3, write_rate=0.03, reloc_rate=0.05,
                    pad_rate=0.0)
    env = await start(dut, config, seed=13)
    await env.run(8000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["multi_summary"] > 3 and env.stats["extras"] > 1000, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def program_failures(dut):
    # every failed slot is looked up, then re-driven through the GC stream or released as dead
    config = Config(program_fail_rate=0.15)
    env = await start(dut, config, seed=14)
    await env.run(8000)
    await env.drain(6000)
    env.check_end(failures_allowed=True)
    stats = env.stats
    assert stats["program_fail"] >= 3 and stats["releases"] > 50, stats
    assert stats["lookups"] > 10 and stats["redrives"] > 5 and stats["dead"] > 0, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def throttle_holds_new_slots_only(dut):
    # while throttled no write block or relocation takes a slot, and re-drives and the map
    # operations of slots already assigned go on
    config = Config(program_fail_rate=0.15, throttle_rate=0.01, write_rate=0.8, reloc_rate=0.3)
    env = await start(dut, config, seed=28)
    await env.run(10000)
    env.throttle = False
    env.cfg.throttle_rate = 0.0
    await env.drain(8000)
    env.check_end(failures_allowed=True)
    stats = env.stats
    dut._log.info(f"throttle: {stats}")
    assert stats["throttled_cycles"] > 2000 and stats["writes"] > 100 and stats["relocs"] > 10, stats
    assert stats["throttled_map_ops"] > 0 and stats["throttled_redrives"] > 0, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def redrive_copy_fails_again(dut):
    # copies of re-driven slots can fail in turn and are re-driven again
    config = Config(program_fail_rate=0.2, write_rate=0.7, reloc_rate=0.05, stale_rate=0.0)
    env = await start(dut, config, seed=15)
    await env.run(6000)
    await env.drain(8000)
    env.check_end(failures_allowed=True)
    again = [slot for slot in env.slots.values() if slot.redrive and slot.failed]
    assert again and env.stats["redrives"] > len(again), env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def open_records_sent_twice_and_again_after_failure(dut):
    # every successor's OPEN records go out in two die word lines, and a set whose die word line
    # fails, again and again while two other dies stay good, is sent again in the next one before
    # the successor is programmed
    config = Config(program_fail_rate=0.02, open_fail_rate=0.5, cold_rate=0.2)
    env = await start(dut, config, seed=17)
    await env.run(9000)
    await env.drain(8000)
    env.check_end(failures_allowed=True)
    stats = env.stats
    assert stats["switches"] >= 3 and stats["open_set_failures"] >= 2, stats
    assert stats["open_sets"] >= 2 * stats["switches"], stats
    assert stats["stops"] == 0 and (env.dies < 4 or stats["open_set_refailures"] >= 1), stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def open_records_without_room_stop_the_stream(dut):
    # every die word line holding OPEN records fails, so each stream runs out of die word lines in
    # its superblock and reports its stop once
    config = Config(open_fail_rate=1.0, open_fail_floor=0, cold_rate=0.2)
    env = await start(dut, config, seed=18)
    await env.run(8000)
    stats = env.stats
    assert stats["stops"] >= 1 and stats["open_set_failures"] >= 3, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def superblock_lost_before_open_records_stops_the_stream(dut):
    # Every program of the hot stream on word line 0 fails, so its first superblock loses every
    # member die before a set of OPEN records is sent. The stream stops there once and never
    # opens the successor it asked for.
    config = Config(fail_stream=m.STREAM_HOT, fail_below_wl=1, cold_rate=0.2)
    env = await start(dut, config, seed=29)
    await env.run(6000)
    hot = env.streams[m.STREAM_HOT]
    stats = env.stats
    dut._log.info(f"lost before the OPEN records: {stats}")
    assert hot.stopped and stats["stops"] == 1, stats
    assert hot.position == 0 and hot.open_sets == 0 and not env.good_dies(hot.sbs[0]), stats
    assert len(hot.sbs) == 2, f"hot stream superblocks {hot.sbs}"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def one_die_superblock_set_fails_stops_the_stream(dut):
    # Every superblock has one member die, so the second set of OPEN records lies in the last die
    # word line of the superblock. That program fails in the hot stream, which stops once without
    # opening its successor. The GC stream moves on each time both of its sets are durable.
    config = Config(one_die=True, fail_stream=m.STREAM_HOT, fail_last_set=True, cold_rate=0.2,
                    reloc_rate=0.4)
    env = await start(dut, config, seed=30)
    await env.run(8000)
    hot = env.streams[m.STREAM_HOT]
    stats = env.stats
    dut._log.info(f"one-die superblock: {stats}")
    assert hot.stopped and stats["stops"] == 1 and hot.position == 0, stats
    assert stats["open_set_failures"] == 1 and env.streams[m.STREAM_GC].position >= 1, stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def refresh_closes_open_superblock(dut):
    # a refresh of an open superblock pads it, sends the OPEN records in the next die word line
    # and moves the stream to its successor
    config = Config(cold_rate=0.2)
    env = await start(dut, config, seed=16)
    closed = 0
    for _ in range(6):
        await env.run(700)
        for stream in (env.streams[m.STREAM_COLD], env.streams[m.STREAM_GC], env.streams[m.STREAM_HOT]):
            if stream.last_open and stream.last_open[1] < env.wls - 1 and not stream.close_early and \
                    stream.last_open[2] == stream.sbs[stream.position]:
                env.close = stream.sbs[stream.position]
                closed += 1
                break
        await env.run(1)
    await env.drain(6000)
    env.check_end()
    assert env.stats["early_closes"] == closed >= 3 and env.stats["switches"] >= closed, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def erase_failures_and_dram_errors(dut):
    config = Config(erase_fail_rate=0.3, dram_error_rate=0.3, bad_plane_rate=0.2)
    env = await start(dut, config, seed=15)
    await env.run(10000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["erase_fail"] >= 3 and env.stats["dram_error"] >= 2, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_under_traffic(dut):
    env = await start(dut, Config(), seed=16)
    for length in (1500, 700, 2500):
        await env.run(length)
        await env.reset(cycles=env.rng.randint(1, 5))
    await env.run(4000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["programs"] > 30, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def busy_die(dut):
    # one die stays busy with a program staged for it, and the other dies keep getting commands
    env = await start(dut, Config(pad_rate=0.01), seed=17)
    await env.run(3000)
    blocked = 1
    while blocked in env.commands or env.offered is not None:
        await env.step()
    env.blocked_dies = {blocked}
    window_start = env.cycle
    await env.run(6000)
    waiting = [dwl for stream in env.streams for dwl in stream.inflight.values()
               if dwl.die == blocked and dwl.staged_page is not None and not dwl.programmed]
    assert waiting, "no program for the busy die was waiting"
    assert all(die != blocked for cycle, _, die in env.starts if cycle >= window_start), \
        "command started on the busy die"
    staged_at = min(dwl.staged_at for dwl in waiting)
    others = [start for start in env.starts if start[0] > staged_at]
    programs = [start for start in others if start[1] == "program"]
    dut._log.info(f"busy die {blocked}: {len(others)} commands to other dies after its program "
                  f"was staged, {len(programs)} of them programs, {env.stats}")
    assert len(programs) >= 2, f"programs for other dies held up: {others}"
    env.blocked_dies = set()
    await env.drain(10000)
    env.check_end()
    assert env.stats["interleaved"] > 0 and env.stats["withdrawn"] > 0 and env.stats["held"] > 0, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def retain_waits_for_buffer_port(dut):
    # A query hits an unconfirmed slot while the buffer port is stalled. The retain stays queued,
    # and the front end is told only in the cycle after it transfers.
    env = await start(dut, Config(query_rate=0.0, program_delay=400), seed=18)
    await env.run(1500)
    env.traffic = False
    unconfirmed = [slot for slot in env.slots.values() if slot.dwl.status is None]
    assert unconfirmed, "no unconfirmed slot to query"
    slot = unconfirmed[0]
    env.query = slot.ppa
    env.hold_after_query = True
    while env.query is not None:
        await env.step()
    await env.run(40)
    assert env.hits and env.hits[-1][1] == slot.handle, "query did not hit the unconfirmed slot"
    assert not any(cycle > env.hits[-1][0] for cycle, _ in env.retains_sent), "retain went out while stalled"
    env.hold_buffer = False
    await env.run(20)
    answered = env.hits[-1][0]
    sent = [cycle for cycle, handle in env.retains_sent if handle == slot.handle and cycle > answered]
    assert sent and sent[0] >= answered + 30, f"retain of {slot.handle:#x} answered at {answered}, sent {sent}"
    env.traffic = True
    await env.run(500)
    await env.drain(6000)
    env.check_end()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def empty_word_lines(dut):
    # pads seal word lines before any data slot is assigned, and each die must open again after
    config = Config(pad_rate=0.3, write_rate=0.05, reloc_rate=0.0, extra_rate=0.0)
    env = await start(dut, config, seed=19)
    await env.run(6000)
    empty = [(cycle, stream, die) for cycle, stream, die, slots in env.programs if slots == 0]
    assert empty, f"no word line was programmed without data slots: {env.stats}"
    first_cycle, first_stream, first_die = empty[0]
    later = [cycle for cycle, stream, die, _ in env.programs
             if cycle > first_cycle and stream == first_stream and die == first_die]
    assert later, f"stream {first_stream} never programmed die {first_die} again after an empty word line"
    await env.drain(6000)
    env.check_end()
    dut._log.info(f"empty word lines: {len(empty)} of {len(env.programs)} programs, {env.stats}")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pacing_off_takes_nothing(dut):
    # the count is ignored while GC is not pacing, whatever it holds
    env = await start(dut, Config(idle_grant=True), seed=20)
    await env.run(6000)
    await env.drain(6000)
    env.check_end()
    assert env.stats["takes"] == 0 and env.stats["unpaced_opens"] > 20, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pacing_holds_host_streams(dut):
    # With no grant the host streams stop at their next die word line, while relocations and
    # GC-stream opens go on. A grant lets them resume, each open paid with its S_d.
    env = await start(dut, Config(reloc_rate=0.3, bad_plane_rate=0.3), seed=21)
    await env.run(1500)
    env.pacing = True
    await env.run(1500)
    writes, relocs, waits = env.stats["writes"], env.stats["relocs"], env.stats["grant_waits"]
    window_start = env.cycle
    await env.run(3000)
    host_opens = [cycle for cycle, stream in env.opens
                  if cycle >= window_start and stream != m.STREAM_GC]
    gc_opens = [cycle for cycle, stream in env.opens
                if cycle >= window_start and stream == m.STREAM_GC]
    dut._log.info(f"held window: {len(gc_opens)} GC opens, {env.stats}")
    assert env.stats["writes"] == writes and not host_opens, "host stream assigned without a grant"
    assert env.stats["takes"] == 0, env.stats
    assert env.stats["relocs"] > relocs + 50 and len(gc_opens) >= 3, "GC stream held by pacing"
    assert env.stats["grant_waits"] > waits, "held host stream not reported as waiting"
    env.counter = 2 * m.PLANE_SLOTS * env.planes
    await env.run(1500)
    assert env.stats["takes"] >= 1 and env.stats["writes"] > writes, env.stats
    env.cfg.grant_rate = 0.05
    await env.run(4000)
    env.pacing = False
    await env.drain(10000)
    env.check_end()
    assert env.stats["paced_opens"] > 10 and env.stats["reduced_takes"] > 0, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pacing_exact_grant(dut):
    # A grant of exactly S_d lets the one waiting host stream open its next die word line. Writes
    # go to one host stream at a time, and the other keeps a die word line open, so it never
    # competes for the grant.
    config = Config(extra_rate=0.0, pad_rate=0.0, bad_plane_rate=0.3, cold_rate=0.0)
    env = await start(dut, config, seed=24)
    await env.run(1000)
    await wait_for(env, lambda: (env.streams[m.STREAM_HOT].current is not None and
                                 not env.streams[m.STREAM_HOT].current.slots), "hot open")
    env.pacing = True
    for stream in (m.STREAM_COLD, m.STREAM_HOT):
        env.cfg.cold_rate = 1.0 if stream == m.STREAM_COLD else 0.0
        waiting = env.streams[stream]
        for round_index in range(4):
            await wait_for(env, lambda: (env.write is not None and env.write["stream"] == stream and
                                         waiting.current is None and waiting.paid is None),
                           f"stream {stream} waiting")
            await env.run(200)
            opens = len([entry for entry in env.opens if entry[1] == stream])
            assert env.counter == 0 and waiting.current is None, env.stats
            env.counter = env.next_slots(stream)
            await wait_for(env, lambda: env.counter == 0,
                           f"stream {stream} taking a grant of exactly {env.counter} slots")
            await wait_for(env, lambda: waiting.current is not None, f"stream {stream} open")
            assert len([entry for entry in env.opens if entry[1] == stream]) == opens + 1
            if round_index == 3:
                env.cfg.cold_rate = 0.0 if stream == m.STREAM_COLD else 1.0
    env.pacing = False
    await env.drain(10000)
    env.check_end()
    assert env.stats["paced_opens"] == 8 and env.stats["reduced_takes"] > 0, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def relocations_race_host_writes(dut):
    # Relocations and host writes of a few LBAs interleave at the map, which applies operations
    # on one LBA in acceptance order. A relocation whose entry the host changed first fails its
    # compare-and-swap and is answered as failed, and a host write after it replaces the GC copy.
    config = Config(lba_range=6, write_rate=0.6, reloc_rate=0.5, stale_rate=0.0, ordered_map=True,
                    map_delay=60)
    env = await start(dut, config, seed=25)
    await env.run(8000)
    await env.drain(10000)
    env.check_end()
    dut._log.info(f"relocation races: {env.stats}")
    moved = env.stats["relocs"] - env.stats["cas_fail"]
    assert env.stats["raced_cas"] > 20 and moved > 20 and env.stats["host_over_gc"] > 20, env.stats
    for lba, entry in env.map.items():
        slot = env.slots[entry]
        assert slot.lba == lba and slot.changed, f"LBA {lba} maps to {slot}"


async def wait_for(env, condition, what, limit=3000):
    for _ in range(limit):
        await env.step()
        if condition():
            return
    raise AssertionError(f"no {what} within {limit} cycles: {env.stats}")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def pacing_both_host_streams(dut):
    # Short grants with both host streams opening, checked every cycle against overdraw. Grants
    # come in slower than host writes, so both streams wait for the count and one grant can
    # cover both.
    config = Config(write_rate=0.9, reloc_rate=0.2, pacing_rate=0.85, pacing_change_rate=0.002,
                    grant_rate=0.01, grant_max=110, bad_plane_rate=0.25, pad_rate=0.01)
    env = await start(dut, config, seed=22)
    env.pacing = True
    await env.run(16000)
    env.pacing = False
    env.cfg.pacing_change_rate = 0.0
    await env.drain(10000)
    env.check_end()
    dut._log.info(f"both host streams: {env.stats}")
    assert env.stats["takes"] > 40 and env.stats["double_takes"] > 0, env.stats
    assert env.stats["reduced_takes"] > 0 and env.stats["unpaced_opens"] > 0, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def host_waits_at_reserve(dut):
    # At RESERVE + 1 free superblocks the host streams wait for successors and the GC stream
    # still opens one.
    reserve = 2
    env = await start(dut, Config(reserve=reserve, reloc_rate=0.3), seed=23)
    spare = [env.free.pop() for _ in range(len(env.free) - reserve - 5)]
    env.recycle_hold = True
    await env.run(6000)
    dut._log.info(f"at the reserve: {len(env.free)} free, {env.stats}")
    assert len(env.free) == reserve, f"{len(env.free)} superblocks free"
    assert env.stats["host_refused_at_floor"] > 20, env.stats
    assert env.stats["gc_taken_at_floor"] >= 1, env.stats
    env.free.extend(spare)
    env.recycle_hold = False
    await env.run(4000)
    await env.drain(10000)
    env.check_end()
    assert env.stats["switches"] >= 4, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def gc_pad(dut):
    # Every compare-and-swap fails, so the GC die word lines hold no record and only the GC
    # engine's pad seals one that is not full. Random pads meet opens, seals and empty ones.
    config = Config(stale_rate=1.0, pad_rate=0.0, extra_rate=0.0, gc_pad_rate=0.01)
    env = await start(dut, config, seed=25)
    await env.run(5000)
    assert env.stats["gc_pads"] > 5 and env.stats["cas_fail"] > 50, env.stats

    # one more relocation after the traffic stops
    env.cfg.write_rate = env.cfg.query_rate = env.cfg.gc_pad_rate = 0.0
    relocs = env.stats["relocs"]
    env.cfg.reloc_rate = 1.0
    while env.stats["relocs"] == relocs:
        await env.step()
    env.cfg.reloc_rate = 0.0
    dwl = env.streams[m.STREAM_GC].current
    assert dwl is not None and dwl.slots and not dwl.sealed, "no relocated slot waits in the GC stream"
    hosts = [env.streams[stream].current for stream in (m.STREAM_HOT, m.STREAM_COLD)]
    await env.run(3000)
    assert not dwl.sealed and not any(slot.released for slot in dwl.slots), \
        f"{dwl.key} sealed without a pad"

    env.gc_pad_now = True
    for _ in range(3000):
        await env.step()
        if dwl.programmed and all(slot.released for slot in dwl.slots):
            break
    assert dwl.pad and dwl.status == m.DIE_OK, f"{dwl.key} not programmed after the GC pad"
    assert all(slot.released for slot in dwl.slots), f"handles of {dwl.key} held after its program"
    assert all(host is None or not host.pad for host in hosts), "the GC pad reached a host stream"
    await env.drain(6000)
    env.check_end()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def idle_streams_hold_one_superblock(dut):
    # Only host hot writes arrive and nothing pads, so the cold and GC streams keep the superblock
    # each took at format and never ask for a successor, while the hot stream moves on several
    # times.
    config = Config(cold_rate=0.0, reloc_rate=0.0, pad_rate=0.0)
    env = await start(dut, config, seed=26)
    await env.run(8000)
    await env.drain(6000)
    env.check_end()
    dut._log.info(f"idle streams: {env.stats}")
    for stream in (m.STREAM_COLD, m.STREAM_GC):
        assert len(env.streams[stream].sbs) == 1, \
            f"idle stream {stream} took superblocks {env.streams[stream].sbs}"
    # the hot stream may hold a successor it has not yet moved to
    hot = env.streams[m.STREAM_HOT]
    assert env.stats["switches"] >= 3 and len(hot.sbs) - env.stats["switches"] in (1, 2), env.stats
    assert env.stats["pool_requests"] == 3 + len(hot.sbs) - 1, env.stats


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def redrive_takes_reserve(dut):
    # With the pool at the reserve only a GC request made while a re-drive waits is granted, and
    # the holding table names the superblocks of its failed slots to the erase gate.
    reserve = 2
    # Long programs keep statuses, some of them failures, outstanding while the streams stop
    # for successors at the reserve.
    config = Config(reserve=reserve, reloc_rate=0.4, program_fail_rate=0.3, write_rate=0.3,
                    cold_rate=0.0, program_delay=300)
    env = await start(dut, config, seed=27)
    spare = [env.free.pop() for _ in range(len(env.free) - reserve - 3)]
    env.recycle_hold = True
    for _ in range(40):
        await env.run(1000)
        if env.stats["reserve_redrives"]:
            break
    dut._log.info(f"re-drives at the reserve: {len(env.free)} free, {env.stats}")
    assert env.stats["reserve_redrives"] >= 1, env.stats
    assert env.stats["gate_named"] > 0 and env.stats["redrives"] > 0, env.stats
    env.free.extend(spare)
    env.recycle_hold = False
    await env.run(2000)
    await env.drain(10000)
    env.check_end(failures_allowed=True)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def open_waits_for_a_journal_buffer(dut):
    # The journal reports no free staging buffer for the hot stream's next die. The hot stream
    # offers no open there and reports itself waiting, the GC stream goes on opening die word lines
    # through the shared port, and the hot stream opens the die once a buffer is free.
    config = Config(write_rate=0.6, reloc_rate=0.4, cold_rate=0.0, pad_rate=0.0, extra_rate=0.0)
    env = await start(dut, config, seed=29)
    await env.run(1500)
    hot = env.streams[m.STREAM_HOT]
    await wait_for(env, lambda: hot.current is not None and not hot.current.sealed, "filling hot die word line")
    sb, wl, die, _ = env.next_open(hot)
    env.full.add((m.STREAM_HOT, die))
    filling = hot.current
    await wait_for(env, lambda: filling.sealed, "seal of the hot die word line")
    gc_opens = len([entry for entry in env.opens if entry[1] == m.STREAM_GC])
    hot_opens = len([entry for entry in env.opens if entry[1] == m.STREAM_HOT])
    waited = 0
    for _ in range(2000):
        await env.step()
        waited += env.value("o_successor_wait") >> m.STREAM_HOT & 1
    assert len([entry for entry in env.opens if entry[1] == m.STREAM_HOT]) == hot_opens, \
        f"the hot stream opened a die word line while die {die} was full"
    assert len([entry for entry in env.opens if entry[1] == m.STREAM_GC]) > gc_opens + 3, \
        "the GC stream did not go on opening die word lines"
    assert env.value("o_successor_wait") >> m.STREAM_HOT & 1, "the hot stream does not report its wait"
    assert waited > 1500, f"the hot stream reported its wait in {waited} of 2000 cycles"

    env.full.clear()
    await wait_for(env, lambda: hot.last_open == (die, wl, sb), "hot open of the freed die")
    await env.run(1000)
    await env.drain(8000)
    env.check_end()


def pick_superblock(env, wanted):
    """The first free superblock whose member mask from the bad-block table passes wanted."""
    for sb in list(env.free):
        bad = env.bad_bits(sb)
        mask = [(~bad >> (4 * die)) & ((1 << env.planes) - 1) for die in range(env.dies)]
        if wanted(mask):
            return sb, mask
    raise AssertionError("no superblock fits the case")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def resume_keeps_opened_mask(dut):
    # Mount resumes the hot stream at word line W-2 of a superblock in which the highest plane of
    # one die failed a program before the cut, and the cold stream in one in which a die lost
    # every member block. Both keep the mask they were opened with, which the checkpoint records,
    # and pass over those dies for the rest of the superblock although the die of the hot stream
    # still has a good plane. The GC stream starts in a fresh superblock that mount erased.
    env = await start(dut, Config(program_fail_rate=0.0, bad_die_rate=0.0), seed=31)
    wl = env.wls - 2

    def split_die(mask):
        return any(bin(planes).count("1") >= 2 for planes in mask) and \
            len([planes for planes in mask if planes]) >= 2

    hot_sb, hot_mask = pick_superblock(env, split_die)
    hot_die = next(die for die, planes in enumerate(hot_mask) if bin(planes).count("1") >= 2)
    failed_plane = 1 << (hot_mask[hot_die].bit_length() - 1)
    env.free.remove(hot_sb)
    cold_sb, cold_mask = pick_superblock(env, lambda mask: len([planes for planes in mask if planes]) >= 2)
    cold_die = next(die for die, planes in enumerate(cold_mask) if planes)
    env.free.remove(cold_sb)
    gc_sb, _ = pick_superblock(env, any)
    env.free.extend([hot_sb, cold_sb])
    env.resume({m.STREAM_HOT: (hot_sb, wl, {hot_die: failed_plane}),
                m.STREAM_COLD: (cold_sb, wl, {cold_die: cold_mask[cold_die]}),
                m.STREAM_GC: (gc_sb, 0, {})})

    # the checkpoint sees the mask as opened from the first die word line on
    checked = set()
    for _ in range(3000):
        await env.step()
        for index in m.STREAMS:
            if index not in checked and env.streams[index].last_open is not None:
                members = env.value("o_stream_members") >> (256 * index) & (2**256 - 1)
                assert members == env.opened_members[index], \
                    f"stream {index} members {members:#x}, opened with {env.opened_members[index]:#x}"
                checked.add(index)
        if len(checked) == len(m.STREAMS):
            break
    assert len(checked) == len(m.STREAMS), f"streams opened: {sorted(checked)}, {env.stats}"

    await env.run(5000)
    await env.drain(10000)
    env.check_end()
    dut._log.info(f"resumed: {env.stats}")
    for index, sb, skipped in ((m.STREAM_HOT, hot_sb, hot_die), (m.STREAM_COLD, cold_sb, cold_die)):
        mask = hot_mask if index == m.STREAM_HOT else cold_mask
        expected = {die for die, planes in enumerate(mask) if planes and die != skipped}
        for line in range(wl, env.wls):
            dies = {die for stream, die, opened_sb, opened_wl in env.opened
                    if stream == index and opened_sb == sb and opened_wl == line}
            assert dies == expected, f"stream {index} wrote dies {dies} of {sb} word line {line}, expected {expected}"
        assert env.streams[index].position >= 1, f"stream {index} never left superblock {sb}"


GEOMETRIES = {
    "d4p2w4": {"NUM_DIES": 4, "NUM_PLANES": 2, "NUM_SBS": 16, "NUM_WLS": 4},
    "d3p4w3": {"NUM_DIES": 3, "NUM_PLANES": 4, "NUM_SBS": 12, "NUM_WLS": 3},
}


@pytest.mark.parametrize("geometry", sorted(GEOMETRIES))
def test_write_alloc(geometry):
    run_unit("dcf_write_alloc", "test_alloc", f"unit_alloc/{geometry}", ["alloc.f"], parameters=GEOMETRIES[geometry],
             expected=27)
