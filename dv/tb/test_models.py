import random

import pytest
from cocotbext.axi.sparse_memory import SparseMemory

from tb.buffers import BufferError, BufferManager, SlotData
from tb.formats import (
    BUFFER_MSG,
    COMPLETION,
    DIE_ERASE,
    DIE_ERASE_FAIL,
    DIE_ERASED,
    DIE_HEADER,
    DIE_OK,
    DIE_PROGRAM,
    DIE_PROGRAM_FAIL,
    DIE_READ,
    DIE_SLOT,
    DIE_STATUS,
    DIE_UNCORRECTABLE,
    HOST_CMD,
    MAP_RECORD,
    CONTROL_RECORD,
    POSITION,
    OOB_NONE,
    READ_RESULT,
    ROOT_HEADER,
    ROOT_MAGIC,
    SOURCE_DRAM,
    SOURCE_HANDLE,
    SOURCE_PAD,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    STATUS_UNWRITTEN,
    SUMMARY_HEADER,
    SUMMARY_MAGIC,
    UNIT_ALLOC,
    UNIT_FRONTEND,
    UNIT_MOUNT,
    WRITE_HANDLE,
    Ppa,
    position_ppa,
)
from tb.model import (
    STREAM_GC,
    STREAM_HOT,
    DieWordLine,
    Geometry,
    ModelError,
    Policy,
    ReferenceModel,
    WriteAmplificationRun,
    checkpoint_pages,
    checkpoint_slots,
    expected_mount_reads,
    overwrite_trace,
    wa_geometry,
    write_amplification,
    bucket,
    bucket_thresholds,
    member_positions,
    pacing_grant,
    stream_order,
    summaries_needed,
    weight,
)
from tb.nand import SCALED, ChannelControllers, NandArray, NandError, PageRead

SMALL = Geometry(dies=4, planes=2, sbs=16, wls=8, lbas=3000)


class Dram:
    def __init__(self):
        self.mem = SparseMemory(1 << 34)

    def read(self, address, length):
        return self.mem.read(address, length)

    def write(self, address, data):
        self.mem.write(address, bytes(data))


def test_format_widths_match_the_package():
    widths = {
        HOST_CMD: 59,
        WRITE_HANDLE: 24,
        READ_RESULT: 44,
        COMPLETION: 12,
        BUFFER_MSG: 17,
        DIE_HEADER: 128,
        DIE_SLOT: 128,
        DIE_STATUS: 120,
        MAP_RECORD: 128,
        CONTROL_RECORD: 128,
        SUMMARY_HEADER: 128,
        ROOT_HEADER: 128,
    }
    for form, width in widths.items():
        assert form.width == width, form.name
    word = HOST_CMD.pack(op=1, tag=0xA5, lba=0x1234_5678, nlb=7, cold=1)
    assert word >> 57 == 1 and (word >> 49) & 0xFF == 0xA5 and (word >> 17) & 0xFFFF_FFFF == 0x1234_5678
    assert HOST_CMD.unpack(word).nlb == 7
    with pytest.raises(ValueError):
        HOST_CMD.pack(tag=256)


def test_ppa_and_bitmap_index_follow_the_interface():
    ppa = Ppa(die=5, plane=3, block=700, page=2045, slot=2)
    assert Ppa.unpack(ppa.pack()) == ppa
    assert ppa.pack() == (5 << 25) | (3 << 23) | (700 << 13) | (2045 << 2) | 2
    index = ppa.bitmap_index
    assert index >> 21 == 700
    assert index == (700 << 21) | (2045 << 10) | (5 << 4) | (3 << 2) | 2
    assert Ppa.from_bitmap_index(index) == ppa
    assert position_ppa(5, 700, 681, 47) == Ppa(5, 3, 700, 2045, 3)
    assert position_ppa(0, 9, 0, 13).position == 13


def test_victim_weights_and_buckets():
    assert weight(0) == 64_520
    assert weight(63) == 257
    assert all(weight(b) > weight(b + 1) for b in range(63))
    capacity = SMALL.capacity
    thresholds = bucket_thresholds(capacity)
    for count in range(capacity + 1):
        assert bucket(count, capacity) == sum(count >= threshold for threshold in thresholds)
    assert bucket(capacity, capacity) == 63


def test_summary_slots_and_die_word_line_fill():
    assert summaries_needed(0) == 1
    assert summaries_needed(255) == 1
    assert summaries_needed(256) == 2
    assert member_positions(0b0101) == list(range(12)) + list(range(24, 36))

    dwl = DieWordLine(member_positions(0b1111))
    taken = []
    while (position := dwl.take_data()) is not None:
        taken.append(position)
    assert taken == list(range(47))
    assert dwl.summary_positions == [47]
    assert not dwl.full
    while dwl.take_record():
        pass
    assert dwl.records == 255
    assert dwl.full

    dwl = DieWordLine(member_positions(0b0001))
    for _ in range(5):
        assert dwl.take_data() is not None
    records = 0
    while dwl.take_record():
        records += 1
    assert dwl.records == 5 + records
    assert dwl.data == list(range(5))
    assert dwl.summary_positions[0] == 11
    assert len(dwl.data) + len(dwl.summary_positions) + len(dwl.padding_positions) == 12


def test_stream_order_and_pacing():
    members = {0: 0b11, 1: 0, 2: 0b01}
    assert stream_order(members, 2) == [(0, 0), (0, 2), (1, 0), (1, 2)]
    assert pacing_grant(768, 100, 8, 8) == 768 - 112
    assert pacing_grant(768, 100, 6, 8) == 768 - 112 - 2 * 12
    assert pacing_grant(768, 760, 8, 8) == 0


def test_buffer_reference_counts():
    buffers = BufferManager()
    handle = buffers.alloc_host(42)
    buffers.give_to_block(handle)
    buffers.retain(handle)
    assert buffers.result_to_host(handle).tag == 42
    buffers.host_release(handle)
    buffers.release(handle)
    with pytest.raises(BufferError, match="double release or unknown"):
        buffers.release(handle)
    with pytest.raises(BufferError, match="use after free"):
        buffers.fetch(handle)

    buffers = BufferManager()
    with pytest.raises(BufferError):
        buffers.release(1234)
    held = buffers.alloc_host(7)
    buffers.give_to_block(held)
    buffers.forfeit()
    assert buffers.block_held() == {}
    with pytest.raises(BufferError, match="use after free"):
        buffers.fetch(held)


def program_beats(die, block, wl, planes, slots, unit=UNIT_ALLOC, index=0):
    header = DIE_HEADER.pack(kind=DIE_PROGRAM, die=die, unit=unit, index=index, planes=planes, block=block, page=3 * wl)
    return [header] + [DIE_SLOT.pack(**slot) for slot in slots]


def data_slot(handle, lba, seq):
    return {"source": SOURCE_HANDLE, "handle": handle, "oob_lba": lba, "oob_seq": seq}


def pad_slot():
    return {"source": SOURCE_PAD, "oob_lba": OOB_NONE}


class Bench:
    def __init__(self, geometry=SMALL, seed=5):
        self.geometry = geometry
        self.nand = NandArray(geometry.dies, geometry.planes, geometry.sbs, geometry.wls)
        self.buffers = BufferManager()
        self.dram = Dram()
        self.channels = ChannelControllers(geometry, self.nand, self.buffers, self.dram, SCALED, random.Random(seed))
        self.cycle = 0
        self.received = []

    def send(self, die, beats):
        for position, beat in enumerate(beats):
            while True:
                self.step()
                if self.channels.ready_driven >> die & 1:
                    break
            self.channels.sample_beat(1, die, int(position == 0), int(position == len(beats) - 1), beat)

    def step(self, status_ready=1):
        self.cycle += 1
        self.channels.advance(self.cycle)
        if self.channels.presenting is not None and status_ready:
            status = DIE_STATUS.unpack(self.channels.presenting.word)
            self.channels.sample_status(1)
            self.received.append((self.cycle, status))
        self.channels.drive_die_inputs()
        self.channels.status_word(False)

    def run(self, cycles):
        for _ in range(cycles):
            self.step()


def test_program_read_and_priority_suspend():
    bench = Bench()
    handles = [bench.buffers.alloc_host(100 + k) for k in range(24)]
    for handle in handles:
        bench.buffers.give_to_block(handle)
    slots = [data_slot(handles[k], 10 + k, 500 + k) for k in range(23)] + [
        {"source": SOURCE_DRAM, "dram_addr": 0x40_0000, "oob_lba": OOB_NONE}
    ]
    bench.dram.write(0x40_0000, b"\x5a" * 4096)
    bench.send(1, program_beats(1, 3, 0, 0b11, slots))
    bench.run(200)

    # a host read of an erased page during the program suspends it
    read = DIE_HEADER.pack(kind=DIE_READ, die=1, unit=UNIT_FRONTEND, index=9, priority_read=1, planes=0b10, block=3, page=20, slots=0b0100)
    bench.send(1, [read])
    bench.run(400)
    assert [status.index for _, status in bench.received] == [9]
    assert bench.received[0][1].result == DIE_ERASED
    bench.run(2000)
    program = [status for _, status in bench.received if status.unit == UNIT_ALLOC]
    assert len(program) == 1 and program[0].result == DIE_OK and program[0].last == 1
    program_done = [cycle for cycle, status in bench.received if status.unit == UNIT_ALLOC][0]
    assert program_done >= 24 * SCALED.transfer + SCALED.program + SCALED.read

    # plane 1 lower page slot 1 is position 13
    ppa = position_ppa(1, 3, 0, 13)
    read = DIE_HEADER.pack(kind=DIE_READ, die=1, unit=UNIT_FRONTEND, index=4, priority_read=1, planes=1 << ppa.plane, block=3, page=ppa.page, slots=1 << ppa.slot)
    bench.received.clear()
    bench.send(1, [read])
    bench.run(300)
    (_, status), = bench.received
    assert status.result == DIE_OK and status.oob_lba == 10 + 13 and status.oob_seq == 513
    assert bench.buffers.data(status.handle).tag == 113
    summary = bench.nand.slot(position_ppa(1, 3, 0, 23))
    assert summary[0].payload == b"\x5a" * 4096 and summary[1] == OOB_NONE


def test_failures_and_bad_blocks():
    bench = Bench()
    bench.nand.add_factory_bad(0, 1, 4)
    bench.nand.fail_program(2, 0b01, block=4, wl=0)
    for die in (0, 2):
        bench.send(die, program_beats(die, 4, 0, 0b11, [pad_slot()] * 24))
    bench.run(4000)
    results = {status.die: status for _, status in bench.received}
    assert results[0].result == DIE_PROGRAM_FAIL and results[0].failed_planes == 0b10
    assert results[2].result == DIE_PROGRAM_FAIL and results[2].failed_planes == 0b01
    assert bench.nand.read(Ppa(2, 0, 4, 1, 0)).result == DIE_UNCORRECTABLE
    assert bench.nand.read(Ppa(2, 1, 4, 1, 0)).result == DIE_OK
    assert bench.nand.read(Ppa(0, 1, 4, 0, 0)).result == DIE_ERASED

    with pytest.raises(NandError, match="not erased"):
        bench.nand.program(2, 0b10, 4, 0, [(None, OOB_NONE, 0)] * 12)

    bench.nand.fail_erase(2, 0b10, block=4)
    bench.received.clear()
    bench.send(2, [DIE_HEADER.pack(kind=DIE_ERASE, die=2, unit=UNIT_ALLOC, planes=0b11, block=4)])
    bench.run(4000)
    (_, status), = bench.received
    assert status.result == DIE_ERASE_FAIL and status.failed_planes == 0b10
    assert bench.nand.read(Ppa(2, 0, 4, 1, 0)).result == DIE_ERASED
    assert bench.nand.read(Ppa(2, 1, 4, 1, 0)).result == DIE_UNCORRECTABLE

    bench.nand.program(3, 0b01, 5, 1, [(SlotData(tag=k), k, k + 1) for k in range(12)])
    lost = []
    bench.nand.loss_listeners.append(lambda ppa, data, lba, sticky: lost.append((lba, sticky)))
    bench.nand.inject_uncorrectable(Ppa(3, 0, 5, 3, 1), sticky=False)
    bench.nand.inject_uncorrectable(Ppa(3, 0, 5, 4, 2), sticky=True)
    assert bench.nand.read(Ppa(3, 0, 5, 3, 1)).result == DIE_UNCORRECTABLE
    assert bench.nand.read(Ppa(3, 0, 5, 3, 1)).result == DIE_OK
    assert bench.nand.read(Ppa(3, 0, 5, 4, 2)).result == DIE_UNCORRECTABLE
    assert bench.nand.read(Ppa(3, 0, 5, 4, 2)).result == DIE_UNCORRECTABLE
    assert lost == [(1, False), (6, True), (6, True)]


def test_protocol_errors_are_caught():
    bench = Bench()
    bench.run(2)
    with pytest.raises(NandError, match="without a program header"):
        bench.channels.sample_beat(1, 0, 0, 0, DIE_SLOT.pack(**pad_slot()))
    bench = Bench()
    bench.run(2)
    bench.channels.held_dies.add(1)
    bench.step()
    with pytest.raises(NandError, match="ready bit was low"):
        bench.channels.sample_beat(1, 1, 1, 1, DIE_HEADER.pack(kind=DIE_ERASE, die=1, planes=1, block=2))
    bench = Bench()
    bench.run(2)
    with pytest.raises(NandError, match="priority"):
        bench.channels.sample_beat(1, 0, 1, 1, DIE_HEADER.pack(kind=DIE_READ, die=0, unit=2, priority_read=1, planes=1, block=2, slots=1))


def test_reset_drops_queued_programs_without_fetching():
    bench = Bench()
    bench.channels.queue_limit = 8
    handles = []
    for k in range(3):
        slots = []
        for _ in range(24):
            handle = bench.buffers.alloc_host(k)
            bench.buffers.give_to_block(handle)
            handles.append(handle)
            slots.append(data_slot(handle, k, k + 1))
        bench.send(0, program_beats(0, 6, k, 0b11, slots, index=k))
    bench.run(50)
    assert not bench.channels.die_idle(0)
    bench.channels.reset()
    bench.buffers.forfeit()
    bench.run(4000)
    assert bench.received == []
    assert bench.channels.die_idle(0)
    assert bench.nand.slot(position_ppa(0, 6, 0, 0)) is not None
    assert bench.nand.slot(position_ppa(0, 6, 1, 0)) is None
    assert bench.buffers.errors == []


def test_power_cut_tears_unconfirmed_programs():
    bench = Bench(seed=9)
    bench.send(3, program_beats(3, 7, 2, 0b11, [pad_slot()] * 24))
    bench.run(SCALED.program // 2)
    bench.channels.power_cut()
    states = {bench.nand.read(Ppa(3, plane, 7, 6 + level, 0)).result for plane in range(2) for level in range(3)}
    assert states <= {DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED}
    assert len(states) > 1
    assert all(bench.channels.die_idle(die) for die in range(4))


def test_model_reads_flushes_and_cuts():
    model = ReferenceModel(SMALL)
    first = model.accept_write(10, [1, 2])
    (before,) = model.accept_read(11, 1)
    second = model.accept_write(11, [3])
    (after,) = model.accept_read(11, 1)
    model.check_result(before, STATUS_OK, 2, "old data")
    model.check_result(after, STATUS_OK, 3, "new data")
    with pytest.raises(ModelError):
        model.check_result(after, STATUS_OK, 2, "stale data")
    model.complete(first, 100)
    token = model.accept_flush(100)
    model.complete(second, 101)
    model.flush_done(token)
    model.power_cut()
    (cut,) = model.accept_read(11, 1)
    model.check_result(cut, STATUS_OK, 2, "flushed data")
    model.check_result(cut, STATUS_OK, 3, "later write")
    with pytest.raises(ModelError):
        model.check_result(cut, STATUS_UNWRITTEN, None, "lost flushed data")
    (trimmed,) = model.accept_read(500, 1)
    model.check_result(trimmed, STATUS_UNWRITTEN, None, "never written")

    # an LBA settled uncorrectable after the cut may read poisoned later, never its data
    model.settle(11, STATUS_UNCORRECTABLE, None)
    (settled,) = model.accept_read(11, 1)
    model.check_result(settled, STATUS_POISONED, None, "poisoned after an uncorrectable read")
    with pytest.raises(ModelError):
        model.check_result(settled, STATUS_OK, 3, "data after an uncorrectable read")

    model.media_loss(10, 1, sticky=True)
    (lost,) = model.accept_read(10, 1)
    model.check_result(lost, STATUS_POISONED, None, "poisoned")
    model.check_result(lost, STATUS_UNCORRECTABLE, None, "uncorrectable")


def test_model_media_loss_after_a_cut():
    model = ReferenceModel(SMALL)
    write = model.accept_write(10, [1, 2])
    model.complete(write, 100)
    model.flush_done(model.accept_flush(100))
    model.power_cut()
    model.settle(10, STATUS_OK, 1)
    model.settle(11, STATUS_OK, 2)

    # slots read as lost after a second cut, with no write of their LBAs since the first
    model.power_cut()
    model.media_loss(10, 1, sticky=True)
    model.media_loss(11, 2, sticky=False)
    (sticky,) = model.accept_read(10, 1)
    model.check_result(sticky, STATUS_UNCORRECTABLE, None, "sticky loss")
    model.check_result(sticky, STATUS_POISONED, None, "poisoned after a sticky loss")
    with pytest.raises(ModelError):
        model.check_result(sticky, STATUS_OK, 1, "data of a sticky loss")
    (transient,) = model.accept_read(11, 1)
    model.check_result(transient, STATUS_UNCORRECTABLE, None, "transient loss")
    model.check_result(transient, STATUS_OK, 2, "data read again after a transient loss")


def test_model_detects_a_stale_relocation():
    model = ReferenceModel(SMALL)
    model.accept_write(5, [1])
    model.accept_write(5, [2])
    model.observe_data_slot(5, 1, 10)
    model.observe_data_slot(5, 2, 11)
    model.observe_data_slot(5, 2, 12)
    with pytest.raises(ModelError, match="newer"):
        model.observe_data_slot(5, 1, 13)


def test_model_counts_relocation_outcomes():
    model = ReferenceModel(SMALL)
    first = model.accept_write(0, [1, 2, 3])
    model.complete(first, 10)

    # untouched until its copy programs
    model.relocation_read(0, 1, handle=4, cycle=20)
    model.relocation_copy(4)
    model.accept_write(0, [9])

    # overwritten and completed before the read returned
    overwrite = model.accept_write(1, [7])
    model.complete(overwrite, 15)
    model.relocation_read(1, 2, handle=5, cycle=20)

    # overwritten between the read and the copy
    model.relocation_read(2, 3, handle=6, cycle=20)
    model.accept_trim(2, 1)
    model.relocation_copy(6)
    assert model.relocation_outcomes() == (1, 1, 1)


def test_model_invariants():
    model = ReferenceModel(SMALL)
    model.accept_write(0, [7, 8])
    model.accept_trim(1, 1)
    ppa = Ppa(1, 0, 4, 0, 0)
    other = Ppa(1, 0, 4, 0, 1)
    contents = {ppa: (SlotData(tag=7), 0, 1), other: (SlotData(tag=8), 1, 2)}
    entries = {lba: 0 for lba in range(SMALL.lbas)}
    entries[0] = ppa.pack()
    assert model.check_invariants(entries, {ppa.bitmap_index}, contents.get, {4: 1}) == []
    problems = model.check_invariants(entries, {ppa.bitmap_index, other.bitmap_index}, contents.get, {4: 1})
    assert any("no mapped LBA" in problem for problem in problems)
    assert any("count is 1" in problem for problem in problems)
    entries[1] = other.pack()
    problems = model.check_invariants(entries, {ppa.bitmap_index, other.bitmap_index}, contents.get, None)
    assert any("LBA 0x1" in problem for problem in problems)
    entries[1] = ppa.pack()
    problems = model.check_invariants(entries, {ppa.bitmap_index}, contents.get, None)
    assert any("one slot" in problem for problem in problems)


def test_model_orphans_from_dram_poison():
    model = ReferenceModel(SMALL)
    model.accept_write(20, [9])
    model.dram_poison(range(20, 24))
    ppa = Ppa(0, 1, 6, 3, 2)
    entries = {lba: 0 for lba in range(SMALL.lbas)}
    for lba in range(20, 24):
        entries[lba] = 1 << 31
    contents = {ppa: (SlotData(tag=9), 20, 4)}
    assert model.check_invariants(entries, {ppa.bitmap_index}, contents.get, {6: 1}) == []
    (read,) = model.accept_read(21, 1)
    model.check_result(read, STATUS_POISONED, None, "poisoned unmapped entry")


def test_geometry_rules():
    assert SMALL.check() == []
    assert Geometry.full().check() == []
    assert Geometry(4, 2, 16, 8, 11_000).check() == ["NUM_LBAS leaves less than 7% overprovisioning"]


# write amplification trace

CHECKPOINT_LIMIT = 4


def seven_percent(dies, planes, sbs, wls):
    return Geometry(dies, planes, sbs, wls, (sbs - 2) * dies * (12 * planes - 1) * wls * 100 // 107)


def checkpoint_fits(geometry):
    return checkpoint_pages(geometry) <= CHECKPOINT_LIMIT * 3 * geometry.planes * geometry.dies * geometry.wls


def check_trace_run(run, result, trace, policy):
    geometry = run.geometry
    assert run.check() == []
    assert len(run.mapping) == len(set(trace))
    assert result.host_blocks == len(trace)
    assert result.pool_min >= policy.reserve
    assert result.pool_min_window is None or result.pool_min_window >= result.pool_min

    # every stream program accounts for all 12P slots of its die word line
    dwl_slots = 12 * geometry.planes
    stream_slots = sum(result.slots[kind] for kind in ("data", "relocation", "padding", "summary"))
    assert stream_slots == run.programs * dwl_slots
    assert result.slots["checkpoint"] % dwl_slots == 0
    filling = {stream.index: len(stream.dwl.data) if stream.dwl else 0 for stream in run.streams}
    assert result.slots["data"] + filling[STREAM_HOT] == result.host_blocks
    assert result.slots["relocation"] + filling[STREAM_GC] == result.relocations
    assert result.slots["summary"] >= run.programs
    assert result.wa == pytest.approx(sum(result.slots.values()) / result.host_blocks)


def test_write_amplification_short_trace():
    geometry = seven_percent(dies=4, planes=2, sbs=256, wls=4)
    assert geometry.check() == [] and checkpoint_fits(geometry)
    policy = Policy()
    run = WriteAmplificationRun(geometry, policy)
    trace = overwrite_trace(geometry, geometry.lbas // 16, seed=3)
    result = run.run(trace, window_start=geometry.lbas)
    check_trace_run(run, result, trace, policy)

    # the fill is sequential and relocates nothing, the overwrites must collect
    assert result.victims > 0 and result.relocations > 0
    assert result.checkpoints > 1 and result.abandoned_checkpoints == 0
    assert 1 < result.wa < result.window_wa


def test_write_amplification_without_checkpoint_unit():
    geometry = seven_percent(dies=4, planes=2, sbs=256, wls=4)
    policy = Policy()
    run = WriteAmplificationRun(geometry, policy, checkpoint_unit=False)
    trace = overwrite_trace(geometry, geometry.lbas // 16, seed=3)
    result = run.run(trace, window_start=geometry.lbas)
    check_trace_run(run, result, trace, policy)
    assert result.victims > 0 and result.relocations > 0
    assert result.checkpoints == 0 and result.slots["checkpoint"] == 0 and result.slots["padding"] == 0
    assert not any(sb.protected for sb in run.superblocks)
    assert not any(sb.state == "CHECKPOINT" for sb in run.superblocks)
    assert not result.checkpoint_unit and result.window_counts["victims"] > 0


def test_closed_superblock_listed_once_confirmed():
    geometry = seven_percent(dies=2, planes=2, sbs=32, wls=4)
    run = WriteAmplificationRun(geometry, checkpoint_unit=False)
    hot = run.streams[STREAM_HOT]
    first = hot.sb
    lba = 0
    while first.state == "OPEN":
        run.write(lba)
        lba += 1

    # closed at its last assignment, listed only once that die word line has programmed
    assert first.state == "CLOSED" and first.list_key is None and hot.dwl is not None
    while hot.dwl is not None and hot.sb is first:
        run.write(lba)
        lba += 1
    assert first.list_key is not None and not first.protected
    assert run.check() == []


def test_gate_waits_for_older_records_of_every_stream():
    geometry = seven_percent(dies=2, planes=2, sbs=32, wls=4)
    run = WriteAmplificationRun(geometry, checkpoint_unit=False)
    gc = run.streams[STREAM_GC]
    assert run.take_slot(gc) is not None
    run.note_record(gc)
    held = run.seq
    run.seq += 1

    # a record of the GC stream older than the bound holds the superblock at the gate
    victim = run.pool[0]
    run.open_superblock()
    victim.state = "CLOSED"
    run.gate(victim)
    assert victim.state == "GATED" and victim.bound > held and run.durable_seq == held
    run.program(gc, padded=True)
    assert victim.state == "FREE" and victim in run.pool


def test_pacing_off_while_no_superblock_is_eligible():
    geometry = seven_percent(dies=2, planes=2, sbs=32, wls=4)
    for checkpoint_unit in (True, False):
        run = WriteAmplificationRun(geometry, checkpoint_unit=checkpoint_unit)
        run.gc_active = True
        run.grant = 0
        run.write(0)
        assert run.no_victim and not run.pacing and run.host_blocks == 1
        assert run.checkpoints == (2 if checkpoint_unit else 0)

        # one checkpoint request until a superblock is listed again
        run.write(1)
        assert run.checkpoints == (2 if checkpoint_unit else 0)


def test_gc_stays_active_while_walking():
    geometry = seven_percent(dies=2, planes=2, sbs=32, wls=4)
    policy = Policy()
    run = WriteAmplificationRun(geometry, policy, checkpoint_unit=False)
    run.gc_active = True
    run.walking = True
    assert run.free >= policy.gc_stop
    run.update_gc()
    assert run.gc_active
    run.walking = False
    run.update_gc()
    assert not run.gc_active


def test_write_amplification_fill_only():
    geometry = seven_percent(dies=4, planes=2, sbs=256, wls=4)
    policy = Policy()
    run = WriteAmplificationRun(geometry, policy)
    trace = overwrite_trace(geometry, 0)
    result = run.run(trace)
    check_trace_run(run, result, trace, policy)
    assert result.victims == 0 and result.relocations == 0
    assert result.wa > 1 + 1 / (12 * geometry.planes)


def test_checkpoint_image_fits_its_superblocks():
    full = Geometry.full()
    assert checkpoint_slots(full) == 1_831_055 + 65_536 + 8 + 128 + 2
    assert checkpoint_pages(full) == 474_183
    assert checkpoint_pages(full) <= 3 * full.planes * full.dies * full.wls
    assert checkpoint_pages(full, fresh=True) == 35

    # at the plan geometry a bitmap part is one slot, so four share a page
    geometry = wa_geometry()
    assert checkpoint_slots(geometry) == 86 + 512 + 4 + 64 + 1
    assert checkpoint_pages(geometry) == 167
    assert checkpoint_fits(geometry)


def test_write_amplification_at_plan_geometry():
    geometry = wa_geometry()
    assert geometry == Geometry(2, 2, 512, 4, 87_700)
    policy = Policy()
    run, result = write_amplification(geometry, policy, check_every=geometry.lbas // 4)
    check_trace_run(run, result, overwrite_trace(geometry, 3 * geometry.lbas), policy)
    assert result.abandoned_checkpoints == 0 and result.checkpoints > 1
    assert result.victims > 0 and result.window_wa > 1


# mount reads

MOUNT = Geometry(dies=2, planes=2, sbs=16, wls=6, lbas=2000)
ALL_GOOD = 0x33


def slot_bytes(entries):
    raw = b"".join(entry.to_bytes(16, "little") for entry in entries)
    return SlotData(payload=raw + bytes(4096 - len(raw)))


def root_slot(root_seq, checkpoint_sbs, streams=(), resumes=()):
    entries = [0] * 95
    entries[0] = ROOT_HEADER.pack(magic=ROOT_MAGIC, root_seq=root_seq, s0=100, dies=MOUNT.dies, planes=MOUNT.planes,
                                  sbs=MOUNT.sbs, wls=MOUNT.wls, checkpoint_sbs=len(checkpoint_sbs))

    def place(index, sb, wl, mask, valid=1):
        entries[index] = POSITION.pack(sb=sb, wl=wl, valid=valid)
        entries[index + 1] = mask & (1 << 128) - 1
        entries[index + 2] = mask >> 128

    for index, sb in enumerate(checkpoint_sbs):
        place(1 + 3 * index, sb, 0, ALL_GOOD, valid=0)
    for stream, (sb, wl, mask) in streams:
        place(13 + 3 * stream, sb, wl, mask)
    for stream, index, (sb, wl, mask) in resumes:
        place(22 + 3 * (8 * stream + index), sb, wl, mask)
    return slot_bytes(entries)


def summary_slot(stream, sb, wl, die, records=(), index=0, summaries=1):
    header = SUMMARY_HEADER.pack(magic=SUMMARY_MAGIC, stream=stream, sb=sb, wl=wl, die=die, records=len(records),
                                 summary_index=index, summaries=summaries)
    return slot_bytes([header] + list(records))


def open_records(stream, successor, mask):
    return [
        CONTROL_RECORD.pack(control=1, kind=1, stream=stream, sb=successor, chunk=chunk, payload=mask >> 64 * chunk & (1 << 64) - 1)
        for chunk in range(4)
    ]


def program_dwl(nand, die, planes, sb, wl, stream, records=(), summaries=1):
    positions = member_positions(planes)
    contents = [(SlotData(tag=wl * 100 + k), 10 * wl + k, 1000 + k) for k in range(len(positions))]
    for index in range(summaries):
        contents[-1 - index] = (summary_slot(stream, sb, wl, die, records, index, summaries), OOB_NONE, 0)
    assert nand.program(die, planes, sb, wl, contents) == 0


def wordline_pages(die, planes, sb, wl):
    return {(die, plane, sb, 3 * wl + level) for plane in range(2) if planes >> plane & 1 for level in range(3)}


def mount_media():
    nand = NandArray(MOUNT.dies, MOUNT.planes, MOUNT.sbs, MOUNT.wls)
    hot, cold, gc = (0, (5, 1, ALL_GOOD)), (1, (6, 0, ALL_GOOD)), (2, (7, 0, 0x13))
    nand.program(0, 0b01, 0, 0, [(root_slot(1, [2]), OOB_NONE, 0)] + [(None, OOB_NONE, 0)] * 11)
    nand.program(0, 0b01, 1, 0, [(root_slot(2, [3], [hot, cold, gc], [(1, 0, (10, 2, ALL_GOOD))]), OOB_NONE, 0)] + [(None, OOB_NONE, 0)] * 11)

    # hot stream: OPEN records at word line 2 of die 0, a lost summary at word line 3 of die 0
    for wl in range(4):
        for die in range(2):
            records = open_records(0, 9, ALL_GOOD) if (wl, die) == (2, 0) else ()
            program_dwl(nand, die, 0b11, 5, wl, 0, records)
    nand.inject_uncorrectable(position_ppa(0, 5, 3, 23))

    # its successor, with die 1 erased at word line 0 and written at word line 1
    program_dwl(nand, 0, 0b11, 9, 0, 0)
    program_dwl(nand, 1, 0b11, 9, 1, 0)

    # cold stream: nothing written since the checkpoint, then a resume position with two summaries
    program_dwl(nand, 0, 0b11, 10, 2, 1, summaries=2)

    # GC stream with plane 1 of die 1 retired
    program_dwl(nand, 0, 0b11, 7, 0, 2)
    program_dwl(nand, 1, 0b01, 7, 0, 2)
    return nand


def reads_of(expected, probes):
    reads = [PageRead(0, die, 0, block, 3 * wl, 1, UNIT_MOUNT, True) for die, block, wl in probes]
    for key, masks in expected.checkpoint.items():
        reads += [PageRead(0, *key, mask, UNIT_MOUNT, True) for mask in masks]
    for pages in (expected.summaries, expected.tails):
        reads += [PageRead(0, *key, mask, UNIT_MOUNT, True) for key, mask in pages.items()]
    return reads


def test_mount_read_set():
    nand = mount_media()
    expected = expected_mount_reads(MOUNT, nand.read)

    # the image of 22 slots fills die 0 word line 0 of superblock 3 and is read once per part on each page
    assert checkpoint_slots(MOUNT) == 22
    assert set(expected.checkpoint) == wordline_pages(0, 0b11, 3, 0)
    assert expected.checkpoint[(0, 0, 3, 0)] == [0b0011, 0b0100, 0b1000]
    assert expected.checkpoint[(0, 1, 3, 1)] == [0b0001, 0b0010, 0b0100, 0b1000]
    assert expected.checkpoint[(0, 1, 3, 2)] == [0b0001, 0b0010]
    assert expected.checkpoint_reads == 21

    # primary summaries at plane 1 upper page slot 3, or plane 0 for the die with one member plane
    summaries = {(die, 1, 5, 3 * wl + 2) for wl in range(1, 5) for die in range(2)}
    summaries |= {(die, 1, 9, 3 * wl + 2) for wl in range(3) for die in range(2)}
    summaries |= {(die, 1, 6, 2) for die in range(2)}
    summaries |= {(die, 1, 10, 3 * wl + 2) for wl in (2, 3) for die in range(2)}
    summaries |= {(0, 1, 7, 3 * wl + 2) for wl in (0, 1)} | {(1, 0, 7, 3 * wl + 2) for wl in (0, 1)}
    assert set(expected.summaries) == summaries
    assert expected.summaries[(0, 1, 10, 8)] == 0b1100
    assert expected.summaries[(1, 0, 7, 2)] == 0b1000

    # the lost summary of die 0 also checks the word line below it
    tails = wordline_pages(0, 0b11, 5, 3) | wordline_pages(0, 0b11, 5, 2) | wordline_pages(1, 0b11, 5, 3)
    tails |= wordline_pages(0, 0b11, 9, 0) | wordline_pages(1, 0b11, 9, 1)
    tails |= wordline_pages(0, 0b11, 10, 2)
    tails |= wordline_pages(0, 0b11, 7, 0) | wordline_pages(1, 0b01, 7, 0)

    # the pad word line above the highest written one where each stream resumes
    tails |= wordline_pages(0, 0b11, 9, 2) | wordline_pages(1, 0b11, 9, 2)
    tails |= wordline_pages(0, 0b11, 10, 3) | wordline_pages(1, 0b11, 10, 3)
    tails |= wordline_pages(0, 0b11, 7, 1) | wordline_pages(1, 0b01, 7, 1)
    assert set(expected.tails) == tails
    assert expected.tail_pages == 78

    probes = [(die, block, wl) for block in (0, 1) for die in range(2) for wl in (0, 3, 1, 0)]
    assert expected.check(reads_of(expected, probes)) == []

    # a data page that is no tail, a checkpoint page past the image, too many probes, a skipped tail
    data_read = PageRead(0, 0, 0, 5, 3, 0b0001, UNIT_MOUNT, True)
    assert any("outside" in problem for problem in expected.check(reads_of(expected, probes) + [data_read]))
    past_image = PageRead(0, 1, 0, 3, 0, 0b0001, UNIT_MOUNT, True)
    assert any("outside" in problem for problem in expected.check(reads_of(expected, probes) + [past_image]))
    many = probes * 10
    assert any("root probes" in problem for problem in expected.check(reads_of(expected, many)))
    skipped = [read for read in reads_of(expected, probes) if (read.die, read.plane, read.block, read.page) != (1, 0, 7, 0)]
    assert any("tail page" in problem for problem in expected.check(skipped))

