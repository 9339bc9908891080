import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, Timer
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

NUM_DIES = 4
NUM_PLANES = 4
NUM_WLS = 8
GOOD_SLOTS = 12 * NUM_PLANES
BUFFER_SLOTS = 12 * NUM_PLANES
RECORDS_PER_SUMMARY = 255
JOURNAL_PAGE = 0x2345
SEQ_MASK = (1 << 32) - 1
HOT, COLD, GC = 0, 1, 2
STREAMS = (HOT, COLD, GC)
CONTROL_OPEN, CONTROL_RETIRE = 1, 2
SUMMARY_MAGIC = 0xD5F1
OPEN_RECORDS = 4
LINE = 16
NOSLOT_ENTRIES = 64
POISON_CREDITS = 8
TRIM_CREDITS = NOSLOT_ENTRIES - POISON_CREDITS
DONE_DEPTH = 4


def older(a, b):
    """a is older than b, modulo 2^32."""
    return ((a - b) & SEQ_MASK) >= (1 << 31)


def ppa(die, plane, block, page, slot):
    return (die << 25) | (plane << 23) | (block << 13) | (page << 2) | slot


def position_ppa(dwl, k):
    plane, level, slot = k // 12, (k % 12) // 4, k % 4
    return ppa(dwl.die, plane, dwl.sb, 3 * dwl.wl + level, slot)


def map_record(seq, lba, previous, desired):
    return (seq << 96) | (lba << 64) | (previous << 32) | desired


def control_record(seq, kind, stream=0, sb=0, chunk=0, die=0, plane=0, payload=0):
    return ((seq << 96) | (1 << 95) | (kind << 91) | (stream << 89) | (sb << 79) | (chunk << 77) |
            (die << 71) | (plane << 69) | payload)


def record_seq(record):
    return record >> 96


def is_control(record):
    return (record >> 95) & 1


def sets_slot(record):
    desired = record & 0xFFFFFFFF
    return not is_control(record) and desired != 0 and not (desired >> 31)


def is_poison(record):
    return not is_control(record) and (record >> 31) & 1


def dwl_word(stream, die, sb, wl):
    return (stream << 26) | (die << 20) | (sb << 10) | wl


def summaries_for(records):
    return max(1, -(-records // RECORDS_PER_SUMMARY))


def record_fits(data, records):
    return data + summaries_for(records + 1) <= GOOD_SLOTS


def data_fits(data, records):
    return data + 1 + summaries_for(records + 1) <= GOOD_SLOTS


def buffer_pages(stream, die):
    """First staging pages of the two buffers of a stream and die."""
    return [JOURNAL_PAGE + (die * 6 + stream * 2 + half) * BUFFER_SLOTS for half in (0, 1)]


@dataclass
class Dwl:
    stream: int
    die: int
    sb: int
    wl: int
    data: int = 0
    reserved: int = 0
    extras: int = 0
    slot_count: int = 0
    slot_records: list = field(default_factory=list)
    held_slots: list = field(default_factory=list)
    extra_records: list = field(default_factory=list)
    again_records: list = field(default_factory=list)
    open_records: list = field(default_factory=list)
    padded: bool = False
    sealed: bool = False
    staged: bool = False
    fail: bool = False
    status: bool = False
    seqs: list = field(default_factory=list)
    page: int = None
    opened: bool = False
    done_taken: bool = False
    reported: bool = False

    @property
    def key(self):
        return (self.stream, self.die, self.sb, self.wl)


@dataclass
class Config:
    slot_rate: float = 0.3
    trim_rate: float = 0.05
    changed_share: float = 0.7
    poison_share: float = 0.25
    cas_fail_rate: float = 0.1
    extra_ready_rate: float = 0.7
    done_ready_rate: float = 0.8
    record_rate: float = 0.9
    program_delay: int = 60
    early_seal: float = 0.05
    streams: tuple = (HOT, COLD, GC)
    busy: float = 0.2


class StreamModel:
    def __init__(self, index, sbs):
        self.index = index
        self.sbs = deque(sbs)
        self.sb = self.sbs.popleft()
        self.wl = 0
        self.die = 0
        self.current = None
        self.inflight = {}
        self.open_pending = None
        self.wait_open_durable = False
        self.hold = False
        self.journal_wait = False


class JournalEnv:
    def __init__(self, dut, config, seed, seq_start=1):
        self.dut = dut
        self.cfg = config
        self.rng = random.Random(seed)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          mem=SparseMemory(2**34))
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.seq_start = seq_start
        self.cycle = 0
        self.traffic = True
        self.stats = {"records": 0, "trims": 0, "staged": 0, "programs": 0, "pads": 0, "extras": 0,
                      "gc_extras": 0, "flushes": 0, "multi_summary": 0, "open_records": 0,
                      "open_durable": 0, "span_low_accepts": 0, "failed": 0, "stale_pads": 0, "again": 0,
                      "most_summaries": 0, "poisons": 0, "credit_returns": 0, "credit_waits": 0,
                      "fewest_trim_credits": TRIM_CREDITS, "refused_opens": 0, "full_waits": 0}
        self.reset_state()

    def reset_state(self):
        rng = self.rng
        free = list(range(2, 1024))
        rng.shuffle(free)
        self.streams = [StreamModel(s, free[s * 40:(s + 1) * 40]) for s in STREAMS]
        self.seq_next = self.seq_start
        self.records = deque()
        self.controls = deque()
        self.retires = deque()
        self.opens = deque()
        self.seals = deque()
        self.dones = deque()
        self.statuses = deque()
        self.programs = []
        self.flushes = deque()
        self.flush_pending = deque()
        self.gates = deque()
        self.gate_pending = deque()
        self.durable = {}
        self.model_durable = self.seq_start
        self.last_dut_durable = None
        self.side_order = deque()
        self.retire_waiting = deque()
        self.again_waiting = deque()
        self.credits = {"trim": dict(taken=0, returned=0, left=0, due=0, pool=TRIM_CREDITS),
                        "poison": dict(taken=0, returned=0, left=0, due=0, pool=POISON_CREDITS)}
        self.hold_dwl = None
        self.fresh = True
        self.trim_take = 0
        self.poison_take = 0
        self.bursts = deque()
        self.written = set()
        self.expect_open_durable = None
        self.fail_stream = None
        self.dwls = []
        self.successor_wait = 0
        self.driven_wait = 0
        self.failed_hold = False
        self.opened_streams = set()
        self.in_use = {}
        self.buffer_history = deque(maxlen=2)
        self.seq_load = True
        self.s0 = self.seq_start
        self.s0_load = True
        self.span_mark = 1 << 30
        self.span_history = deque([None, None])
        self.s0_reg = None
        self.span_skip = 3
        self.failed_reports = deque()
        self.redrive_busy = False
        self.hold_targets = []
        self.releases = deque()
        self.release_now = None
        self.pads_seen = []
        self.done_now = None
        self.first_access = False

    # ---------------------------------------------------------------- allocator stand-in
    def open_next(self, stream):
        stream.journal_wait = False
        if stream.current is not None or stream.hold or stream.open_pending is not None:
            return
        if stream.wait_open_durable and stream.wl == 0:
            return
        previous = stream.inflight.get(stream.die)
        if previous is not None and not previous.status:
            return
        # as in the allocator, a die that the journal reports full is not offered, and the stream waits
        if self.open_full(stream.index, stream.die):
            stream.journal_wait = True
            self.stats["full_waits"] += 1
            return
        dwl = Dwl(stream.index, stream.die, stream.sb, stream.wl)
        if stream.wl == NUM_WLS - 2 and stream.die == 0:
            successor = stream.sbs[0]
            seq = self.seq_next & SEQ_MASK
            for chunk in range(OPEN_RECORDS):
                mask = self.rng.getrandbits(64)
                record = control_record(seq, CONTROL_OPEN, stream.index, successor, chunk, payload=mask)
                dwl.open_records.append(record)
                self.controls.append(record)
            dwl.reserved += OPEN_RECORDS
            stream.wait_open_durable = True
            self.stats["open_records"] += OPEN_RECORDS
        self.dwls.append(dwl)
        stream.current = dwl
        stream.inflight[stream.die] = dwl
        self.opens.append(dwl)

    def open_full(self, stream, die):
        return (self.value("open_full") >> (stream * NUM_DIES + die)) & 1

    def waits(self):
        return self.successor_wait | sum(1 << stream.index for stream in self.streams if stream.journal_wait)

    def buffer_counts(self):
        """Per stream and die, the staging buffers that may be in use and those that surely are: a
        die word line whose open was taken holds its buffer until its status is taken, a failed one
        until its read-back has been reported and has ended."""
        upper = {key: len(dwls) for key, dwls in self.in_use.items()}
        lower = {key: sum(1 for dwl in dwls if not dwl.done_taken or (dwl.fail and not dwl.reported))
                 for key, dwls in self.in_use.items()}
        return upper, lower

    def take_open(self, dwl, where):
        key = (dwl.stream, dwl.die)
        held = self.in_use.get(key, [])
        sure = [other for other in held if not other.done_taken or (other.fail and not other.reported)]
        assert len(sure) <= 1, f"{where}: open of {dwl.key} taken with both buffers of {key} in use"
        # a buffer whose read-back may have ended is kept only while it could be the other half
        maybe = [other for other in held if other not in sure]
        self.in_use[key] = sure + maybe[-1:][:1 - len(sure)] + [dwl]
        dwl.opened = True
        self.opened_streams.add(dwl.stream)

    def check_full(self, where):
        """open_full is registered from the buffer states, so it shows the handshakes of two cycles
        ago."""
        if len(self.buffer_history) < 2:
            return
        upper, lower = self.buffer_history[0]
        full = self.value("open_full")
        for stream in STREAMS:
            for die in range(NUM_DIES):
                bit = (full >> (stream * NUM_DIES + die)) & 1
                key = (stream, die)
                if bit:
                    assert upper.get(key, 0) >= 2, f"{where}: {key} reported full with a buffer free"
                if lower.get(key, 0) >= 2:
                    assert bit, f"{where}: {key} not reported full with both buffers in use"

    def advance(self, stream):
        stream.die += 1
        if stream.die == NUM_DIES:
            stream.die = 0
            stream.wl += 1
            if stream.wl == NUM_WLS:
                stream.wl = 0
                stream.sb = stream.sbs.popleft()

    def new_seq(self):
        seq = self.seq_next & SEQ_MASK
        self.seq_next = (self.seq_next + 1) & SEQ_MASK
        return seq

    def assign_slot(self, stream):
        dwl = stream.current
        k = dwl.data
        dwl.data += 1
        dwl.reserved += 1
        if self.rng.random() < self.cfg.cas_fail_rate:
            return
        dwl.slot_count += 1
        if dwl is self.hold_dwl:
            dwl.held_slots.append(k)
        else:
            self.commit_slot(dwl, k)

    def commit_slot(self, dwl, k):
        seq = self.new_seq()
        record = map_record(seq, self.rng.randrange(1 << 31), self.rng.randrange(1 << 31),
                            position_ppa(dwl, k))
        dwl.slot_records.append(record)
        dwl.seqs.append(seq)
        self.durable[seq] = dwl
        self.records.append(record)

    def release_held(self, dwl):
        """Commit the updates of slots assigned earlier, as a slow map pipeline would."""
        for k in dwl.held_slots:
            self.commit_slot(dwl, k)
        dwl.held_slots = []

    def commit_noslot(self, desired):
        seq = self.new_seq()
        record = map_record(seq, self.rng.randrange(1 << 31), self.rng.randrange(1 << 31), desired)
        self.side_order.append(record)
        self.durable[seq] = None
        self.records.append(record)
        return record

    def trim(self, entries=None, changed=None):
        """A trim op of the commit stage, issued only while it holds a credit per entry."""
        rng = self.rng
        if entries is None:
            entries = 1 if rng.random() < 0.5 else rng.randint(2, LINE)
        pool = self.credits["trim"]
        if self.trim_take or self.value("trim_credit") < entries:
            self.stats["credit_waits"] += 1
            return 0
        self.trim_take = entries
        made = 0
        for _ in range(entries):
            if rng.random() < (self.cfg.changed_share if changed is None else changed):
                self.commit_noslot(0)
                made += 1
            else:
                pool["due"] += 1
        self.stats["trims"] += made
        return made

    def poison(self):
        pool = self.credits["poison"]
        if self.poison_take or self.value("poison_credit") == 0:
            self.stats["credit_waits"] += 1
            return 0
        self.poison_take = 1
        if self.rng.random() < self.cfg.changed_share:
            self.commit_noslot((1 << 31) | self.rng.randrange(1 << 31))
            self.stats["poisons"] += 1
            return 1
        pool["due"] += 1
        return 0

    def retire(self, die, plane, block):
        record = control_record(self.seq_next, CONTROL_RETIRE, sb=block, die=die, plane=plane)
        self.retires.append(record)
        self.retire_waiting.append(record)
        return True

    def seal(self, stream):
        dwl = stream.current
        dwl.sealed = True
        stream.current = None
        self.seals.append(dwl)
        self.advance(stream)

    def allocator_step(self):
        for stream in self.streams:
            if stream.index not in self.cfg.streams:
                continue
            self.open_next(stream)
            dwl = stream.current
            if dwl is None:
                continue
            if dwl.padded:
                self.seal(stream)
            elif not data_fits(dwl.data, dwl.reserved) and (not record_fits(dwl.data, dwl.reserved) or
                                                            self.rng.random() < self.cfg.early_seal):
                self.seal(stream)
            elif self.traffic and self.rng.random() < self.cfg.slot_rate and data_fits(dwl.data, dwl.reserved):
                self.assign_slot(stream)
        if self.traffic and self.rng.random() < self.cfg.trim_rate:
            if self.rng.random() < self.cfg.poison_share:
                self.poison()
            else:
                self.trim()

    # ---------------------------------------------------------------- drive
    def check_credits(self):
        """A pool holds what was never taken, what came back, and the entries of records that
        left the side queue for a place."""
        for name, pool in self.credits.items():
            value = self.value(f"{name}_credit")
            expected = pool["pool"] - pool["taken"] + pool["returned"] + pool["left"]
            assert value == expected, f"cycle {self.cycle}: {name} credits {value}, expected {expected} ({pool})"
        self.stats["fewest_trim_credits"] = min(self.stats["fewest_trim_credits"], self.value("trim_credit"))

    def drive_credits(self):
        dut = self.dut
        dut.trim_credit_take.value = self.trim_take
        dut.poison_credit_take.value = self.poison_take
        self.credits["trim"]["taken"] += self.trim_take
        self.credits["poison"]["taken"] += self.poison_take
        self.trim_take = 0
        self.poison_take = 0
        for name in ("trim", "poison"):
            pool = self.credits[name]
            back = int(pool["due"] > 0 and self.rng.random() < 0.7)
            pool["due"] -= back
            pool["returned"] += back
            self.stats["credit_returns"] += back
            getattr(dut, f"{name}_credit_return").value = back

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.journal_page.value = JOURNAL_PAGE
        if not self.fresh:
            self.check_credits()
        self.fresh = False
        self.allocator_step()
        self.drive_credits()

        dut.seq_load.value = int(self.seq_load)
        dut.seq_start.value = self.seq_start
        self.seq_load = False
        dut.s0_load.value = int(self.s0_load)
        dut.s0.value = self.s0
        self.s0_load = False
        dut.span_mark.value = self.span_mark
        dut.seq_next.value = self.seq_next

        def present(valid, data, queue):
            head = queue[0] if queue else None
            getattr(dut, valid).value = int(head is not None)
            getattr(dut, data).value = head if head is not None else 0

        present("record_valid", "record", self.records)
        present("control_valid", "control", self.controls)
        present("retire_valid", "retire", self.retires)
        dut.open_valid.value = int(bool(self.opens))
        dut.open.value = dwl_word(*self.opens[0].key) if self.opens else 0
        dut.open_records.value = int(bool(self.opens and self.opens[0].open_records))
        dut.redrive_busy.value = int(self.redrive_busy)
        if self.seals:
            dwl = self.seals[0]
            dut.seal.value = ((dwl.stream << 24) | (dwl.die << 18) | (dwl.data << 12) |
                              (dwl.slot_count << 6) | summaries_for(dwl.reserved))
        dut.seal_valid.value = int(bool(self.seals))

        # Program statuses in completion order. As in the allocator, a status is taken only while
        # its done notice has room, and a stream waits at a die until that die's status is taken.
        for entry in [entry for entry in self.programs if entry[0] <= self.cycle]:
            self.programs.remove(entry)
            self.statuses.append(entry[1])
        while self.statuses and len(self.dones) < DONE_DEPTH:
            dwl = self.statuses.popleft()
            dwl.status = True
            self.dones.append(dwl)
        if self.dones:
            dwl = self.dones[0]
            dut.done.value = (dwl_word(*dwl.key) << 1) | int(not dwl.fail)
        dut.done_valid.value = int(bool(self.dones))

        self.driven_wait = self.waits()
        dut.successor_wait.value = self.driven_wait
        dut.extra_ready.value = 0
        dut.pad_ready.value = 1
        dut.failed_ready.value = int(rng.random() < 0.5 and not self.failed_hold)
        dut.release_valid.value = int(bool(self.releases))
        dut.release_dwl.value = dwl_word(*self.releases[0].key) if self.releases else 0

        dut.flush_valid.value = int(bool(self.flushes))
        dut.flush_target.value = self.flushes[0] if self.flushes else 0
        dut.gate_valid.value = int(bool(self.gates))
        dut.gate_target.value = self.gates[0] if self.gates else 0
        dut.ckpt_valid.value = 0
        dut.ckpt_target.value = 0

    def respond(self):
        """The allocator takes an extra record only for its own filling die word line with room."""
        dut = self.dut
        ready = 0
        if self.value("extra_valid"):
            word = self.value("extra")
            stream, die = word >> 6, word & 63
            dwl = self.streams[stream].current if stream in STREAMS else None
            if (dwl is not None and dwl.die == die and not dwl.padded and
                    record_fits(dwl.data, dwl.reserved)):
                ready = int(self.rng.random() < self.cfg.extra_ready_rate)
        dut.extra_ready.value = ready

    # ---------------------------------------------------------------- sample
    def value(self, name):
        return int(getattr(self.dut, name).value)

    def sample(self):
        value = self.value
        where = f"cycle {self.cycle}"
        successor_wait = self.driven_wait
        known = set(self.opened_streams)
        self.check_full(where)

        if self.records and value("record_valid") and value("record_ready"):
            record = self.records.popleft()
            self.stats["records"] += 1
            if not value("span_ok"):
                self.stats["span_low_accepts"] += 1
        if self.controls and value("control_ready"):
            self.controls.popleft()
        if self.retires and value("retire_ready"):
            self.retires.popleft()
        if self.opens and value("open_ready"):
            self.take_open(self.opens.popleft(), where)
        elif self.opens:
            self.stats["refused_opens"] += 1
        if self.seals and value("seal_ready"):
            self.seals.popleft()
        if self.dones and value("done_ready"):
            dwl = self.dones.popleft()
            dwl.done_taken = True
            if not dwl.fail:
                self.in_use[(dwl.stream, dwl.die)].remove(dwl)
                self.mark_durable(dwl)
                if dwl.open_records:
                    self.expect_open_durable = dwl.stream
            else:
                self.failed_reports.append(dwl)
        if self.releases and value("release_ready"):
            dwl = self.releases.popleft()
            held = self.in_use[(dwl.stream, dwl.die)]
            if dwl in held:
                held.remove(dwl)
            self.mark_durable(dwl)

        # Records that set no slot, from the side queue, the RETIRE channel or those journaled again
        # after a failure. Which goes first is the design's choice, so it is read from the design,
        # and the record is not.
        if value("extra_valid") and int(self.dut.extra_ready.value):
            word = value("extra")
            stream, die = word >> 6, word & 63
            # hot, or GC while hot waits, or cold while both wait; a stream that has not opened has no place
            expected_stream = HOT
            if successor_wait >> HOT & 1 and GC in known:
                expected_stream = GC
                if successor_wait >> GC & 1 and COLD in known and not successor_wait >> COLD & 1:
                    expected_stream = COLD
            assert stream == expected_stream, f"{where}: extra record for stream {stream}, expected {expected_stream}"
            dwl = self.streams[stream].current
            assert dwl is not None and dwl.die == die and not dwl.sealed, \
                f"{where}: extra record for {stream}/{die} with no filling die word line there"
            source = int(self.dut.u_dut.extra_source.value)
            queue = (self.side_order, self.retire_waiting, self.again_waiting)[source]
            assert queue, f"{where}: extra record with none waiting"
            record = queue.popleft()
            dwl.extra_records.append(record)
            if source == 2:
                dwl.again_records.append(record)
                self.stats["again"] += 1
            if not is_control(record):
                dwl.seqs.append(record_seq(record))
                self.durable[record_seq(record)] = dwl
                if source == 0:
                    self.credits["poison" if is_poison(record) else "trim"]["left"] += 1
            dwl.reserved += 1
            dwl.extras += 1
            self.stats["extras"] += 1
            self.stats["gc_extras"] += int(stream == GC)

        if value("pad_valid"):
            word = value("pad")
            stream, die = word >> 6, word & 63
            candidates = [dwl for dwl in self.dwls if dwl.stream == stream and dwl.die == die and not dwl.staged]
            assert candidates, f"{where}: pad for {stream}/{die} with no die word line"
            dwl = candidates[-1]
            targets = list(self.flush_pending) + list(self.gate_pending) + self.hold_targets
            held = [seq for seq in dwl.seqs if any(older(seq, target) for target in targets)]
            if dwl.sealed:
                self.stats["stale_pads"] += 1
            else:
                assert held, f"{where}: pad of {dwl.key} holding no record older than {targets}"
                dwl.padded = True
            self.pads_seen.append(dwl.key)
            self.stats["pads"] += 1

        # staging writes count as written once their response is taken
        if value("axi_awvalid") and value("axi_awready"):
            self.bursts.append((value("axi_awaddr"), value("axi_awlen") + 1))
        if value("axi_bvalid") and value("axi_bready"):
            address, beats = self.bursts.popleft()
            self.written.update(range(address, address + 16 * beats, 16))

        if value("staged_valid"):
            self.take_staged(value("staged"), where)

        if value("open_durable_valid"):
            stream = value("open_durable_stream")
            assert self.expect_open_durable == stream, \
                f"{where}: OPEN records of stream {stream} reported durable"
            self.expect_open_durable = None
            self.streams[stream].wait_open_durable = False
            self.stats["open_durable"] += 1

        if value("failed_valid") and int(self.dut.failed_ready.value):
            # failed die word lines are reported in any order
            named = [dwl for dwl in self.failed_reports if dwl_word(*dwl.key) == value("failed_dwl")]
            assert named, f"{where}: failure report without a failed program of that word line"
            dwl = named[0]
            self.failed_reports.remove(dwl)
            dwl.reported = True
            assert value("failed_page") == dwl.page, f"{where}: failure report page"
            total = len(dwl.slot_records) + len(dwl.open_records) + dwl.extras
            assert value("failed_records") == total, f"{where}: failure report counts {value('failed_records')}"
            # every record that set no slot of it is journaled again, in staging order
            self.again_waiting.extend(dwl.extra_records)
            self.stats["failed"] += 1

        # barriers
        if self.flushes and value("flush_ready"):
            self.flush_pending.append(self.flushes.popleft())
        if value("flush_done"):
            assert self.flush_pending, f"{where}: flush done with none waiting"
            target = self.flush_pending.popleft()
            assert not older(self.model_durable, target), \
                f"{where}: flush to {target:#x} done while {self.model_durable:#x} is not durable"
            self.stats["flushes"] += 1
        if self.gates and value("gate_ready"):
            self.gate_pending.append(self.gates.popleft())
        if value("gate_done"):
            assert self.gate_pending, f"{where}: gate barrier done with none waiting"
            target = self.gate_pending.popleft()
            assert not older(self.model_durable, target), f"{where}: gate barrier done early"

        # durable sequence against the model
        durable = value("durable_seq")
        if self.last_dut_durable is None and durable != self.seq_start:
            durable = None
        elif self.last_dut_durable is not None:
            assert not older(durable, self.last_dut_durable), f"{where}: durable sequence moved back"
            assert not older(self.model_durable, durable), \
                f"{where}: durable sequence {durable:#x} passed the model's {self.model_durable:#x}"
        self.last_dut_durable = durable
        self.buffer_history.append(self.buffer_counts())

        # throttle, two cycles behind its inputs
        if self.span_skip:
            self.span_skip -= 1
            self.span_history.append(None)
        else:
            self.span_history.append(((self.seq_next - self.s0) & SEQ_MASK) < self.span_mark)
        expected = self.span_history.popleft()
        if expected is not None:
            assert value("span_ok") == int(expected), f"{where}: span_ok {value('span_ok')}, expected {expected}"
        assert not value("dram_error"), f"{where}: DRAM error"

    def set_span(self, s0=None, mark=None):
        if s0 is not None:
            self.s0 = s0 & SEQ_MASK
            self.s0_load = True
        if mark is not None:
            self.span_mark = mark
        self.span_skip = 3

    def mark_durable(self, dwl):
        for seq in dwl.seqs:
            if self.durable.get(seq) is dwl:
                self.durable[seq] = True
        self.advance_durable()

    def settle_failed(self, dwl):
        """The re-drive of a failed die word line settled: its slot records count as durable, and
        the records that set no slot wait for their copies."""
        for record in dwl.slot_records:
            self.durable[record_seq(record)] = True
        self.advance_durable()

    def advance_durable(self):
        while self.durable.get(self.model_durable) is True:
            del self.durable[self.model_durable]
            self.model_durable = (self.model_durable + 1) & SEQ_MASK

    def take_staged(self, word, where):
        stream, die, page = word >> 28, (word >> 22) & 63, word & ((1 << 22) - 1)
        dwl = self.streams[stream].inflight.get(die)
        assert dwl is not None and dwl.sealed and not dwl.staged, f"{where}: staged answer for {stream}/{die}"
        assert page in buffer_pages(stream, die), f"{where}: staging page {page:#x} outside the buffers of {stream}/{die}"
        dwl.staged = True
        dwl.page = page
        if self.fail_stream == stream:
            dwl.fail = True
            self.fail_stream = None
        self.check_summary(dwl, page, where)
        self.stats["staged"] += 1
        delay = self.cycle + self.rng.randint(3, self.cfg.program_delay)
        self.programs.append((delay, dwl))

    def check_summary(self, dwl, page, where):
        summaries = summaries_for(dwl.reserved)
        total = len(dwl.slot_records) + len(dwl.open_records) + dwl.extras
        found = []
        for index in range(summaries):
            base = (page + index) << 12
            assert base in self.written, f"{where}: {dwl.key} staged before its summary {index} header was written"
            header = int.from_bytes(self.ram.read(base, 16), "little")
            records = min(RECORDS_PER_SUMMARY, max(0, total - RECORDS_PER_SUMMARY * index))
            assert all(base + 16 * entry in self.written for entry in range(1, records + 1)), \
                f"{where}: {dwl.key} staged before every record write was answered"
            entries = [int.from_bytes(self.ram.read(base + 16 * entry, 16), "little")
                       for entry in range(1, records + 1)]
            self.written.difference_update(range(base, base + 16 * (records + 1), 16))
            first = record_seq(entries[0]) if entries else 0
            expected = ((SUMMARY_MAGIC << 112) | (dwl.stream << 110) | (dwl.sb << 98) | (dwl.wl << 88) |
                        (dwl.die << 82) | (records << 74) | (index << 68) | (summaries << 62) | (first << 30))
            assert header == expected, \
                f"{where}: {dwl.key} summary {index} header {header:#034x}, expected {expected:#034x}"
            found += entries
        self.stats["multi_summary"] += int(summaries > 1)
        self.stats["most_summaries"] = max(self.stats["most_summaries"], summaries)

        # Records of the die word line: slot records and records that set no slot each in sequence
        # order, OPEN records in chunk order. A record that waited for a place may follow newer ones.
        slot = [record for record in found if sets_slot(record)]
        opens = [record for record in found if is_control(record) and (record >> 91) & 15 == CONTROL_OPEN]
        others = [record for record in found if not sets_slot(record) and
                  not (is_control(record) and (record >> 91) & 15 == CONTROL_OPEN)]
        assert slot == dwl.slot_records, f"{where}: {dwl.key} slot records differ"
        assert opens == dwl.open_records, f"{where}: {dwl.key} OPEN records differ"
        assert others == dwl.extra_records, f"{where}: {dwl.key} holds other records than those granted"
        others_in_order = [record for record in others if not is_control(record) and record not in dwl.again_records]
        for records in (slot, others_in_order):
            seqs = [record_seq(record) for record in records]
            assert all(older(a, b) for a, b in zip(seqs, seqs[1:])), f"{where}: {dwl.key} records out of order"

    # ---------------------------------------------------------------- runs
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadWrite()
        self.respond()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Stop traffic, flush, and wait until every record is durable."""
        self.traffic = False
        self.flushes.append(self.seq_next)
        for _ in range(limit):
            await self.step()
            if (not self.records and not self.flushes and not self.flush_pending and not self.programs and
                    not self.statuses and not self.dones and self.model_durable == self.seq_next and
                    self.last_dut_durable == self.seq_next and not self.side_order and
                    not self.retire_waiting and not self.again_waiting and
                    not any(pool["due"] for pool in self.credits.values())):
                await self.step()
                for name, pool in self.credits.items():
                    assert self.value(f"{name}_credit") == pool["pool"], \
                        f"{name} credits {self.value(f'{name}_credit')} after the drain, pool {pool['pool']}"
                return
        raise AssertionError(f"journal did not drain: durable {self.last_dut_durable}, model "
                             f"{self.model_durable}, next {self.seq_next}, stats {self.stats}")

    def drive_idle(self):
        for name in ("record_valid", "control_valid", "retire_valid", "open_valid", "seal_valid",
                     "done_valid", "flush_valid", "gate_valid", "ckpt_valid", "release_valid", "seq_load",
                     "s0_load", "open_records", "redrive_busy"):
            getattr(self.dut, name).value = int(self.rng.random() < 0.5)
        for name in ("extra_ready", "pad_ready", "failed_ready"):
            getattr(self.dut, name).value = 1
        self.dut.trim_credit_take.value = self.rng.randrange(LINE + 1)
        for name in ("trim_credit_return", "poison_credit_take", "poison_credit_return"):
            getattr(self.dut, name).value = int(self.rng.random() < 0.5)

    def check_reset_outputs(self):
        for name in ("record_ready", "control_ready", "retire_ready", "open_ready", "seal_ready", "done_ready",
                     "staged_valid", "extra_valid", "pad_valid", "open_durable_valid", "flush_ready",
                     "gate_ready", "ckpt_ready", "flush_done", "gate_done", "ckpt_done", "failed_valid",
                     "release_ready", "dram_error", "axi_arvalid", "axi_awvalid", "axi_wvalid", "axi_rready",
                     "axi_bready"):
            assert self.value(name) == 0, f"cycle {self.cycle}: {name} high in reset"
        for name in ("trim_credit", "poison_credit"):
            assert self.value(name) == 0, f"cycle {self.cycle}: {name} offered in reset"
        # the journal's side of the DRAM port
        for name in ("o_dram_aw_valid", "o_dram_w_valid", "o_dram_ar_valid", "o_dram_b_ready", "o_dram_r_ready"):
            assert int(getattr(self.dut.u_dut, name).value) == 0, f"cycle {self.cycle}: {name} high in reset"

    async def reset(self, cycles=4):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            self.drive_idle()
            await ReadOnly()
            self.check_reset_outputs()
            self.cycle += 1
        # traffic starts in the first cycle after reset
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_state()
        self.drive()
        await ReadWrite()
        self.respond()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    def latency(self, busy):
        def pauses():
            while True:
                yield self.rng.random() < busy

        for channel in (self.ram.read_if.ar_channel, self.ram.read_if.r_channel, self.ram.write_if.aw_channel,
                        self.ram.write_if.w_channel, self.ram.write_if.b_channel):
            channel.set_pause_generator(pauses() if busy else None)


async def start(dut, config, seed, seq_start=1):
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    env = JournalEnv(dut, config, seed, seq_start)
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    env.latency(config.busy)
    await env.reset()
    return env
