import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import alloc_model as m

BBT_PAGE = 0x12345
MAX_HANDLE = 1 << 16
MAX_DIES = 64


@dataclass
class Config:
    write_rate: float = 0.5
    reloc_rate: float = 0.2
    stale_rate: float = 0.2
    query_rate: float = 0.3
    extra_rate: float = 0.02
    gc_extra_rate: float = 0.0
    pad_rate: float = 0.002
    gc_pad_rate: float = 0.0
    program_fail_rate: float = 0.0
    open_fail_rate: float = 0.0
    open_fail_floor: int = 2
    erase_fail_rate: float = 0.0
    bad_plane_rate: float = 0.1
    bad_die_rate: float = 0.05
    dram_error_rate: float = 0.0
    foreign_rate: float = 0.2
    ready_rate: float = 0.7
    die_ready_rate: float = 0.8
    port_rate: float = 0.8
    foreign_open_rate: float = 0.01
    map_delay: int = 40
    program_delay: int = 80
    staging_delay: int = 30
    pacing_rate: float = 0.0
    pacing_change_rate: float = 0.0
    grant_rate: float = 0.0
    grant_max: int = 200
    idle_grant: bool = False
    reserve: int = None
    cold_rate: float = 0.3
    lba_range: int = 1 << 12
    ordered_map: bool = False
    throttle_rate: float = 0.0
    # every superblock has one member die
    one_die: bool = False
    # programs of this stream that always fail: those below fail_below_wl, and with
    # fail_last_set those of the last word line that hold a set of OPEN records
    fail_stream: int = None
    fail_below_wl: int = 0
    fail_last_set: bool = False


@dataclass
class Dwl:
    stream: int
    die: int
    sb: int
    wl: int
    planes: int
    slots: list = field(default_factory=list)
    records: int = 0
    extras: int = 0
    open_records: bool = False
    responses: int = 0
    changed: int = 0
    pad: bool = False
    sealed: bool = False
    staged_page: int = None
    staged_at: int = None
    programmed: bool = False
    status: int = None
    failed_at: int = None

    @property
    def key(self):
        return (self.stream, self.die, self.sb, self.wl)

    @property
    def good(self):
        return bin(self.planes).count("1") * m.PLANE_SLOTS


@dataclass
class Slot:
    ppa: int
    stream: int
    lba: int
    handle: int
    context: int
    dwl: Dwl
    changed: int = None
    seq: int = 0
    released: bool = False
    failed: bool = False
    dead: bool = False
    copy: object = None
    redrive: bool = False
    origin: object = None
    looked_at: int = None
    settled_at: int = None


class Stream:
    def __init__(self, index):
        self.index = index
        self.sbs = []
        self.held = set()
        self.position = 0
        self.start_wl = 0
        self.current = None
        self.last_open = None
        self.assigned = deque()
        self.open_records_left = 0
        self.open_record_sb = None
        self.open_record_seq = 0
        # die word lines holding a set of OPEN records not yet confirmed, and the sets sent in the
        # current superblock that did not fail
        self.open_dwls = []
        self.open_sets = 0
        self.deferred_failures = 0
        self.opened_at = None
        self.durable_sets = 0
        self.durable_sbs = set()
        self.close_early = False
        self.open_sent = False
        self.gated_sbs = set()
        self.inflight = {}
        self.paid = None
        self.unpaced = True
        self.stopped = False


class AllocEnv:
    INPUT_VALIDS = ("i_write_valid", "i_reloc_valid", "i_query_valid", "i_map_resp_valid",
                    "i_status_valid", "i_dram_r_valid", "i_pool_grant_valid", "i_dwl_staged_valid",
                    "i_extra_valid", "i_pad_valid", "i_open_durable_valid", "i_start", "i_pacing")

    def __init__(self, dut, config, seed):
        self.dut = dut
        self.cfg = config
        self.rng = random.Random(seed)
        self.dies = int(dut.NUM_DIES.value)
        self.planes = int(dut.NUM_PLANES.value)
        self.num_sbs = int(dut.NUM_SBS.value)
        self.wls = int(dut.NUM_WLS.value)
        self.cycle = 0
        self.next_handle = 1
        self.bbt = {}
        self.stats = {"writes": 0, "relocs": 0, "programs": 0, "erases": 0, "releases": 0,
                      "hits": 0, "misses": 0, "closed": 0, "cas_fail": 0, "extras": 0,
                      "pads": 0, "program_fail": 0, "erase_fail": 0, "dram_error": 0,
                      "multi_summary": 0, "switches": 0, "retains": 0, "interleaved": 0,
                      "withdrawn": 0, "held": 0, "takes": 0, "reduced_takes": 0,
                      "double_takes": 0, "paced_opens": 0, "unpaced_opens": 0, "grant_waits": 0,
                      "host_refused_at_floor": 0, "gc_taken_at_floor": 0, "raced_cas": 0,
                      "host_over_gc": 0, "lookups": 0, "redrives": 0, "dead": 0,
                      "early_closes": 0, "gc_pads": 0, "open_sets": 0, "open_set_failures": 0,
                      "open_set_refailures": 0, "stops": 0,
                      "pool_requests": 0, "gate_named": 0,
                      "reserve_redrives": 0, "passed_over": 0, "throttled_cycles": 0,
                      "throttled_redrives": 0, "throttled_map_ops": 0}
        self.throttle = False
        self.traffic = True
        self.open_failed_sbs = set()
        self.doomed = set()
        self.blocked_dies = set()
        self.hold_buffer = False
        self.hold_after_query = False
        self.hits = []
        self.retains_sent = []
        self.starts = []
        self.programs = []
        self.opens = []
        self.pacing = False
        self.counter = 0
        self.recycle_hold = False
        self.close = None
        self.resume_word = None
        self.opened = []
        # stream and die pairs that the journal reports with no free staging buffer
        self.full = set()
        self.reset_state()

    # model state that a reset forfeits
    def reset_state(self):
        self.streams = [Stream(index) for index in m.STREAMS]
        self.free = deque(self.rng.sample(range(2, self.num_sbs), self.num_sbs - 2))
        self.grants = deque()
        self.granted = deque()
        self.sb_mask = {}
        self.resumed = set()
        self.opened_members = {}
        self.opening = {}
        self.ar_beats = deque()
        self.error_reads = set()
        self.dram_errors_expected = 0
        self.hold_full_at = None
        self.statuses = []
        self.status_held = None
        self.map = {}
        self.lba_due = {}
        self.fresh_relocs = set()
        self.seq_next = 1
        self.responses = []
        self.map_outstanding = 0
        self.expected_done = deque()
        self.journal_notices = deque()
        self.tracker_notices = deque()
        self.stage_queue = []
        self.durable_queue = []
        self.slots = {}
        self.by_handle = {}
        self.lookups = deque()
        self.pending_retains = {}
        self.answers = deque()
        self.write = None
        self.reloc = None
        self.query = None
        self.extra = None
        self.pad = None
        self.gc_pad = False
        self.gc_pad_now = False
        self.commands = {}
        self.foreign_open = {}
        self.dies_ready = 0
        self.dies_open = 0
        self.offered = None
        self.retain_sent_due = False
        self.recycle = []
        self.start_pulse = False
        self.first_access = False
        self.gate_sb = 0
        self.gate_sb_checked = 0
        self.counter = 0

    # ---------------------------------------------------------------- drive
    def ready(self):
        return self.rng.random() < self.cfg.ready_rate

    def new_handle(self):
        handle = self.next_handle
        self.next_handle += 1
        assert self.next_handle < MAX_HANDLE, "test ran out of buffer handles"
        return handle

    def drive(self):
        dut = self.dut
        cfg = self.cfg
        rng = self.rng
        dut.i_start.value = int(self.start_pulse)
        self.start_pulse = False
        dut.i_resume_load.value = int(self.resume_word is not None)
        dut.i_resume.value = self.resume_word or 0
        self.resume_word = None
        dut.i_bbt_page.value = BBT_PAGE
        dut.i_seq_next.value = self.seq_next
        self.seq_driven = self.seq_next

        # span throttle, a level that changes now and then
        if cfg.throttle_rate and rng.random() < cfg.throttle_rate:
            self.throttle = not self.throttle
        dut.i_throttle.value = int(self.throttle)

        # host writes
        first_access = self.first_access
        self.first_access = False
        if self.write is None and (first_access or self.traffic and rng.random() < cfg.write_rate):
            stream = m.STREAM_COLD if rng.random() < cfg.cold_rate else m.STREAM_HOT
            self.write = {"tag": rng.randrange(256), "offset": rng.randrange(8),
                          "lba": rng.randrange(cfg.lba_range), "handle": self.new_handle(),
                          "stream": stream}
        dut.i_write_valid.value = int(self.write is not None)
        dut.i_write.value = m.pack(m.WRITE_BLOCK, self.write or {})

        # relocations, some stale so their compare-and-swap fails
        if self.reloc is None and self.traffic and rng.random() < cfg.reloc_rate and self.map:
            lba = rng.choice(list(self.map))
            victim = self.map[lba]
            fresh = victim != 0 and rng.random() >= cfg.stale_rate
            if not fresh:
                victim = rng.randrange(1, 1 << 31)
            self.reloc = {"lba": lba, "victim": victim, "handle": self.new_handle()}
            if fresh:
                self.fresh_relocs.add(self.reloc["handle"])
        dut.i_reloc_valid.value = int(self.reloc is not None)
        dut.i_reloc.value = m.pack(m.RELOCATION, self.reloc or {})

        # in-flight queries
        if self.query is None and (first_access or self.traffic and rng.random() < cfg.query_rate):
            if self.slots and rng.random() < 0.8:
                ppa = rng.choice(list(self.slots))
            else:
                ppa = m.ppa_word(rng.randrange(self.dies), rng.randrange(self.planes),
                                 rng.randrange(self.num_sbs), rng.randrange(3 * self.wls),
                                 rng.randrange(4))
            self.query = ppa
        dut.i_query_valid.value = int(self.query is not None)
        dut.i_query_ppa.value = self.query or 0

        # records that set no slot, aimed at the filling die word line
        self.extra = None
        if self.traffic:
            for stream, rate in ((m.STREAM_HOT, cfg.extra_rate), (m.STREAM_GC, cfg.gc_extra_rate)):
                current = self.streams[stream].current
                if self.extra is None and current and not current.sealed and rng.random() < rate:
                    self.extra = {"stream": stream, "die": current.die}
        dut.i_extra_valid.value = int(self.extra is not None)
        dut.i_extra.value = m.pack(m.DWL_REF, self.extra or {})

        # pad requests
        self.pad = None
        rate = cfg.pad_rate if self.traffic else 0.05
        if rng.random() < rate:
            stream = rng.choice(m.STREAMS)
            current = self.streams[stream].current
            if current and not current.sealed and (self.traffic or current.records):
                self.pad = {"stream": stream, "die": current.die}
        dut.i_pad_valid.value = int(self.pad is not None)
        dut.i_pad.value = m.pack(m.DWL_REF, self.pad or {})

        # GC engine pads, with no backpressure
        self.gc_pad = self.gc_pad_now or (cfg.gc_pad_rate > 0 and rng.random() < cfg.gc_pad_rate)
        self.gc_pad_now = False
        dut.i_gc_pad.value = int(self.gc_pad)

        # GC pacing: the counter is a register that already holds the takes of earlier cycles
        if rng.random() < cfg.pacing_change_rate:
            self.pacing = rng.random() < cfg.pacing_rate
        if self.pacing:
            if rng.random() < cfg.grant_rate:
                self.counter += rng.randint(1, cfg.grant_max)
        elif cfg.idle_grant:
            self.counter = rng.randrange(1 << 26)
        else:
            self.counter = 0
        dut.i_pacing.value = int(self.pacing)
        dut.i_host_grant.value = self.counter

        # the erase gate asks about superblocks that held failed slots, and now and then another
        failed_sbs = sorted({slot.dwl.sb for slot in self.slots.values() if slot.failed})
        if failed_sbs and rng.random() < 0.8:
            self.gate_sb = rng.choice(failed_sbs)
        elif rng.random() < 0.1:
            self.gate_sb = rng.randrange(self.num_sbs)
        dut.i_gate_sb.value = self.gate_sb

        # refresh requests seen by the allocator, a pulse each
        dut.i_close_valid.value = int(self.close is not None)
        dut.i_close_sb.value = self.close if self.close is not None else 0

        durable = [entry for entry in self.durable_queue if entry[0] <= self.cycle]
        dut.i_open_durable_valid.value = int(bool(durable))
        dut.i_open_durable_stream.value = durable[0][1] if durable else 0
        self.durable_now = durable[0][1] if durable else None

        # map responses, with responses to other clients mixed in
        self.response_now = None
        due = [entry for entry in self.responses if entry[0] <= self.cycle]
        if due:
            self.response_now = min(due)
            self.responses.remove(self.response_now)
            dut.i_map_resp_valid.value = 1
            dut.i_map_resp.value = self.apply_map(self.response_now[2])
        elif rng.random() < cfg.foreign_rate:
            dut.i_map_resp_valid.value = 1
            dut.i_map_resp.value = m.pack(m.MAP_RESP, {"client": m.CLIENT_FRONTEND,
                                                       "id": rng.randrange(1 << 16)})
        else:
            dut.i_map_resp_valid.value = 0
        dut.i_map_ready.value = int(self.ready())

        # staging notices
        due = sorted(entry for entry in self.stage_queue if entry[0] <= self.cycle)
        self.staged_now = None
        if due:
            self.staged_now = due[0]
            self.stage_queue.remove(due[0])
            _, _, dwl = due[0]
            dwl.staged_page = self.rng.randrange(1 << 20) << 2
            dwl.staged_at = self.cycle
            dut.i_dwl_staged.value = m.pack(m.DWL_STAGED, {"stream": dwl.stream, "die": dwl.die,
                                                          "page": dwl.staged_page})
        dut.i_dwl_staged_valid.value = int(self.staged_now is not None)

        # pool grants in request order
        self.grant_now = None
        if self.grants and self.grants[0][0] <= self.cycle:
            self.grant_now = self.grants.popleft()
        dut.i_pool_grant_valid.value = int(self.grant_now is not None)
        dut.i_pool_grant_sb.value = self.grant_now[1] if self.grant_now else 0
        self.pool_ready = self.ready() and bool(self.free)
        dut.i_pool_req_ready.value = int(self.pool_ready)

        # bad-block table reads
        self.r_now = None
        if self.ar_beats and self.ar_beats[0][0] <= self.cycle:
            self.r_now = self.ar_beats.popleft()
        dut.i_dram_r_valid.value = int(self.r_now is not None)
        dut.i_dram_r.value = self.r_now[1] if self.r_now else 0
        dut.i_dram_ar_ready.value = int(self.ready())

        # die statuses
        if self.status_held is None:
            due = sorted(entry for entry in self.statuses if entry[0] <= self.cycle)
            if due:
                self.status_held = due[0]
                self.statuses.remove(due[0])
        dut.i_status_valid.value = int(self.status_held is not None)
        dut.i_status.value = self.status_held[2] if self.status_held else 0

        dut.i_dwl_open_full.value = sum(1 << (stream * self.dies + die) for stream, die in self.full)

        for name in ("i_buffer_ready", "i_sb_closed_ready", "i_tracker_done_ready",
                     "i_dwl_open_ready", "i_dwl_seal_ready", "i_journal_done_ready",
                     "i_control_ready"):
            getattr(dut, name).value = int(self.ready())
        if self.hold_buffer:
            dut.i_buffer_ready.value = 0

        # Die ready bits, and commands that other clients of the die port hold open. A die the
        # allocator has a command open on is never opened by another client.
        for die in [die for die, until in self.foreign_open.items() if until <= self.cycle]:
            del self.foreign_open[die]
        if rng.random() < cfg.foreign_open_rate:
            die = rng.randrange(self.dies)
            if die not in self.commands and die not in self.foreign_open:
                self.foreign_open[die] = self.cycle + rng.randint(1, 30)
        self.dies_ready = sum(1 << die for die in range(MAX_DIES)
                              if die not in self.blocked_dies and rng.random() < cfg.die_ready_rate)
        self.dies_open = sum(1 << die for die in list(self.commands) + list(self.foreign_open))
        dut.i_dies_ready.value = self.dies_ready
        dut.i_dies_open.value = self.dies_open

    def drive_port(self):
        """The die port takes an offered beat only for a ready die, and a host read can win."""
        die = self.value("o_die") >> 130 if self.value("o_die_valid") else None
        take = die is not None and (self.dies_ready >> die) & 1 and self.rng.random() < self.cfg.port_rate
        self.dut.i_die_ready.value = int(bool(take))

        # The free pool hands a host stream a superblock only above RESERVE + 1, and the GC
        # stream only above RESERVE unless the request is for a re-drive destination.
        if self.cfg.reserve is not None and self.value("o_pool_req_valid"):
            stream = self.value("o_pool_req_stream")
            floor = self.pool_floor(stream, self.value("o_pool_req_redrive"))
            if len(self.free) <= floor:
                self.dut.i_pool_req_ready.value = 0
                if stream != m.STREAM_GC and len(self.free) == self.cfg.reserve + 1:
                    self.stats["host_refused_at_floor"] += 1
            else:
                self.dut.i_pool_req_ready.value = int(self.pool_ready)

    def pool_floor(self, stream, redrive):
        if stream == m.STREAM_GC:
            return 0 if redrive else self.cfg.reserve
        return self.cfg.reserve + 1

    def apply_map(self, request):
        """The map cache's commit stage for one allocator request."""
        slot = request["slot"]
        if request["op"] == m.MAP_LOOKUP:
            previous = self.map.get(request["lba"], 0)
            slot.dead = previous != slot.ppa
            self.stats["dead" if slot.dead else "redrives"] += 1
            self.map_outstanding -= 1
            return m.pack(m.MAP_RESP, {"client": m.CLIENT_ALLOC, "id": request["id"],
                                       "changed": 0, "seq": self.rng.randrange(1 << 32),
                                       "previous": previous})
        previous = self.map.get(request["lba"], 0)
        if request["op"] == m.MAP_UPDATE or previous == request["expected"]:
            self.map[request["lba"]] = request["desired"]
            changed, seq = 1, self.seq_next
            self.seq_next += 1
            moved = self.slots.get(previous)
            if request["op"] == m.MAP_UPDATE and moved is not None and moved.stream == m.STREAM_GC:
                self.stats["host_over_gc"] += 1
        else:
            changed, seq = 0, self.rng.randrange(1 << 32)
            self.stats["cas_fail"] += 1
            if slot.handle in self.fresh_relocs:
                # the entry named the victim when the relocation was made, so a host write or a
                # relocation of the same LBA changed it since
                self.stats["raced_cas"] += 1
        slot.changed, slot.seq = changed, seq
        slot.dwl.responses += 1
        slot.dwl.changed += changed
        self.map_outstanding -= 1
        if slot.redrive:
            pass
        elif slot.stream == m.STREAM_GC:
            self.expected_done.append(("reloc", slot.context, slot.lba, changed))
        else:
            self.expected_done.append(("block", slot.context))
        return m.pack(m.MAP_RESP, {"client": m.CLIENT_ALLOC, "id": request["id"],
                                   "changed": changed, "seq": seq, "previous": previous})

    # --------------------------------------------------------------- sample
    def value(self, name):
        return int(getattr(self.dut, name).value)

    def sample(self):
        dut = self.dut
        value = self.value
        where = f"cycle {self.cycle}"

        # queries are classed before this cycle's events change any slot
        if self.query is not None and value("o_query_ready"):
            self.answers.append((self.cycle + 2, self.classify(self.query)))
            self.query = None
            if self.hold_after_query:
                self.hold_buffer = True
                self.hold_after_query = False
        self.check_answer(where)
        self.check_gate(where)
        if not int(dut.failed_merge_ready.value):
            self.hold_full_at = self.cycle

        if value("i_status_valid") and value("o_status_ready"):
            self.take_status(self.status_held, where)
            self.status_held = None
        else:
            assert not value("o_program_fail_valid"), f"{where}: program failure without status"
            assert not value("o_erase_fail_valid"), f"{where}: erase failure without status"

        # a GC engine pad seals the GC stream's filling die word line only once it holds a slot
        if self.gc_pad:
            dwl = self.streams[m.STREAM_GC].current
            if dwl is not None and not dwl.sealed and dwl.slots:
                dwl.pad = True
                self.stats["gc_pads"] += 1

        # a record and a data slot in one cycle must fit together, so the record counts first
        if self.extra is not None and value("o_extra_ready"):
            dwl = self.streams[self.extra["stream"]].current
            assert dwl.die == self.extra["die"] and not dwl.sealed, f"{where}: extra record taken"
            assert m.data_fits(len(dwl.slots), dwl.records, dwl.good), \
                f"{where}: record taken by a full die word line"
            dwl.records += 1
            dwl.extras += 1
            self.stats["extras"] += 1
        if self.throttle:
            assert not value("o_write_ready") and not value("o_reloc_ready"), \
                f"{where}: write block or relocation taken while throttled"
            self.stats["throttled_cycles"] += 1
            self.stats["throttled_redrives"] += int(dut.redrive_valid.value) and int(dut.redrive_ready.value)
        if self.write is not None and value("o_write_ready"):
            self.assign(self.write["stream"], self.write["lba"], self.write["handle"],
                        self.write["tag"], where)
            self.write = None
            self.stats["writes"] += 1
        if int(dut.redrive_valid.value) and int(dut.redrive_ready.value):
            redrive = m.unpack(m.RELOCATION, int(dut.redrive.value))
            failed = self.slots.get(redrive["victim"])
            assert failed is not None and failed.failed and failed.dead is False and \
                failed.copy is None and failed.handle == redrive["handle"] and \
                failed.lba == redrive["lba"], f"{where}: re-drive {redrive} of no live failed slot"
            assert not value("o_reloc_ready"), f"{where}: relocation taken beside a re-drive"
            self.assign(m.STREAM_GC, redrive["lba"], redrive["handle"], redrive["victim"], where)
            copy = self.streams[m.STREAM_GC].assigned[-1][0]
            copy.redrive = True
            copy.origin = failed
            failed.copy = copy
        if self.reloc is not None and value("o_reloc_ready"):
            self.assign(m.STREAM_GC, self.reloc["lba"], self.reloc["handle"],
                        self.reloc["victim"], where)
            self.reloc = None
            self.stats["relocs"] += 1
        if self.pad is not None:
            assert value("o_pad_ready"), f"{where}: pad request refused"
            self.streams[self.pad["stream"]].current.pad = True
            self.stats["pads"] += 1
        for stream in self.streams:
            if stream.current and not stream.current.sealed:
                dwl = stream.current
                assert len(dwl.slots) + m.summaries_for(dwl.records) <= dwl.good, \
                    f"{where}: {dwl.key} holds more slots than its good planes"

        # the holding table pads the GC stream's filling die word line once its re-drives are in
        if int(dut.hold_pad.value):
            current = self.streams[m.STREAM_GC].current
            if current and not current.sealed:
                current.pad = True

        if self.close is not None:
            for stream in self.streams:
                if stream.last_open and stream.last_open[2] == self.close and \
                        stream.sbs[stream.position] == self.close:
                    stream.close_early = True
                    self.stats["early_closes"] += 1
                    if stream.current and not stream.current.sealed:
                        stream.current.pad = True
            self.close = None

        # A stream stops, with a single pulse, only when its superblock has no die word line left
        # and fewer than two sets of OPEN records stand there.
        stops = [stream for stream in self.streams
                 if int(dut.g_stream[stream.index].u_stream.o_stop.value)]
        assert value("o_stop") == int(bool(stops)), f"{where}: stop {value('o_stop')} for streams {stops}"
        for stream in stops:
            assert not stream.stopped, f"{where}: stream {stream.index} stopped twice"
            assert self.stranded(stream), \
                f"{where}: stream {stream.index} stopped with room for its OPEN records at {stream.last_open}"
            stream.stopped = True
            self.stats["stops"] += 1

        if self.durable_now is not None:
            due = [entry for entry in self.durable_queue if entry[1] == self.durable_now and entry[0] <= self.cycle]
            self.durable_queue.remove(due[0])
            # the successor is programmed only once both sets of its OPEN records are durable
            stream = self.streams[self.durable_now]
            stream.durable_sets += 1
            if stream.durable_sets == 2:
                stream.durable_sets = 0
                stream.durable_sbs.add(stream.open_record_sb)

        self.check_map_request(where)
        self.check_done(where)
        self.check_grants(where)
        self.check_journal(where)
        self.check_pool(where)
        self.check_die(where)
        self.check_buffer(where)
        self.check_notices(where)

        if value("o_dram_error"):
            assert self.dram_errors_expected > 0, f"{where}: DRAM error pulse without an error"
            self.dram_errors_expected -= 1
            self.stats["dram_error"] += 1
        assert not value("o_fatal"), f"{where}: allocator stopped"

        for entry in [entry for entry in self.recycle
                      if entry[0] <= self.cycle and not self.recycle_hold]:
            self.recycle.remove(entry)
            self.free.append(entry[1])

    def classify(self, ppa):
        slot = self.slots.get(ppa)
        if slot is None:
            return ("miss", None)
        if slot.failed:
            # held until the copy reports or the dead handle goes back
            settled = slot.released or (slot.copy is not None and slot.copy.dwl.status is not None)
            return ("either" if settled or slot.dead else "hit", slot)
        if slot.dwl.status is None or slot.dwl.status != m.DIE_OK:
            return ("hit", slot)
        if slot.released:
            return ("miss", None)
        return ("either", slot)

    def check_grants(self, where):
        """Host grant takes against the pacing counter, each paid for one die word line."""
        valid = self.value("o_grant_take_valid")
        slots = self.value("o_grant_take_slots")
        takes = {}
        for stream in (m.STREAM_HOT, m.STREAM_COLD):
            if valid >> stream & 1:
                takes[stream] = slots >> (6 * stream) & 0x3F
        if not self.pacing:
            assert not takes, f"{where}: grant taken while not pacing: {takes}"
        total = sum(takes.values())
        assert total <= self.counter, f"{where}: takes {takes} overdraw the counter {self.counter}"
        if self.pacing:
            self.counter -= total
        for stream, count in takes.items():
            host = self.streams[stream]
            assert host.paid is None, f"{where}: stream {stream} took twice for one die word line"
            host.paid = count
            self.stats["takes"] += 1
        self.stats["double_takes"] += int(len(takes) == 2)
        if self.pacing and (self.value("o_successor_wait") & 3):
            self.stats["grant_waits"] += 1
        for stream in (m.STREAM_HOT, m.STREAM_COLD):
            if not self.pacing:
                self.streams[stream].unpaced = True

    def check_answer(self, where):
        valid = self.value("o_answer_valid")
        due = bool(self.answers) and self.answers[0][0] == self.cycle
        assert valid == int(due), f"{where}: answer valid {valid}, expected {int(due)}"
        if not due:
            return
        _, (kind, slot) = self.answers.popleft()
        if kind == "hit" and slot.failed and (slot.dead or slot.released or (
                slot.copy is not None and slot.copy.dwl.status is not None)):
            # the failed slot settled between the query and its answer
            kind = "either"
        answer = m.unpack(m.ANSWER, self.value("o_answer"))
        if kind == "hit":
            assert answer["hit"], f"{where}: unconfirmed slot {slot.ppa:#x} missed"
        if kind == "miss":
            assert not answer["hit"], f"{where}: query hit a slot that is not in flight"
        if answer["hit"]:
            assert answer["handle"] == slot.handle, f"{where}: query answered the wrong handle"
            self.pending_retains[slot.handle] = self.pending_retains.get(slot.handle, 0) + 1
            self.hits.append((self.cycle, slot.handle))
            self.stats["hits"] += 1
        else:
            self.stats["misses"] += 1

    def assign(self, stream_index, lba, handle, context, where):
        stream = self.streams[stream_index]
        dwl = stream.current
        assert dwl is not None and not dwl.sealed, f"{where}: slot given without a die word line"
        assert m.data_fits(len(dwl.slots), dwl.records, dwl.good), \
            f"{where}: data slot given to full die word line {dwl.key}"
        k = m.good_positions(dwl.planes)[len(dwl.slots)]
        ppa = m.position_ppa(dwl.die, dwl.sb, dwl.wl, k)
        slot = Slot(ppa, stream_index, lba, handle, context, dwl)
        dwl.slots.append(slot)
        dwl.records += 1
        self.slots[ppa] = slot
        self.by_handle[handle] = slot
        stream.assigned.append((slot, k))

    def check_map_request(self, where):
        if not (self.value("o_map_valid") and int(self.dut.i_map_ready.value)):
            return
        self.stats["throttled_map_ops"] += int(self.throttle)
        request = m.unpack(m.MAP_REQ, self.value("o_map"))
        stream = request["id"] >> 14
        if stream == 3:
            # a holding-table lookup of a failed slot that carries a record
            waiting = [slot for slot in self.lookups if slot.lba == request["lba"]]
            assert waiting, f"{where}: lookup {request} for no failed slot"
            # Failed slots of one LBA, the older ones overwritten by the newer, are told apart by
            # the PPA the holding entry in the request ID holds.
            entry = request["id"] & ((1 << 14) - 1)
            ppa = int(self.dut.u_holding.ppa_r[entry].value)
            waiting = [slot for slot in waiting if slot.ppa == ppa]
            assert waiting, f"{where}: lookup {request} of entry {entry} at {ppa:#x}, no such failed slot"
            slot = waiting[0]
            self.lookups.remove(slot)
            slot.looked_at = self.cycle
            assert request["op"] == m.MAP_LOOKUP and request["client"] == m.CLIENT_ALLOC, \
                f"{where}: holding request {request}"
            self.map_outstanding += 1
            assert self.map_outstanding <= 16, f"{where}: map requests beyond the response room"
            self.stats["lookups"] += 1
            request["slot"] = slot
            self.responses.append((self.cycle + self.rng.randint(2, self.cfg.map_delay),
                                   self.rng.random(), request))
            return
        assert stream in m.STREAMS and self.streams[stream].assigned, f"{where}: map request {request}"
        slot, k = self.streams[stream].assigned.popleft()
        is_gc = stream == m.STREAM_GC
        expected = {"op": m.MAP_CAS if is_gc else m.MAP_UPDATE, "client": m.CLIENT_ALLOC,
                    "id": (stream << 14) | (slot.dwl.die << 8) | (k << 2), "lba": slot.lba,
                    "last": 0, "expected": slot.context if is_gc else 0, "desired": slot.ppa}
        assert request == expected, f"{where}: map request {request}, expected {expected}"
        self.map_outstanding += 1
        assert self.map_outstanding <= 16, f"{where}: map requests beyond the response room"
        request["slot"] = slot
        delay = self.cycle + self.rng.randint(2, self.cfg.map_delay)
        if self.cfg.ordered_map:
            # the map cache applies operations on one LBA in acceptance order
            delay = max(delay, self.lba_due.get(slot.lba, 0) + 1)
            self.lba_due[slot.lba] = delay
        self.responses.append((delay, self.rng.random(), request))

    def check_done(self, where):
        block = self.value("o_block_done_valid")
        reloc = self.value("o_reloc_done_valid")
        assert not (block and reloc), f"{where}: two completions in one cycle"
        if not (block or reloc):
            return
        assert self.expected_done, f"{where}: completion without a map response"
        expected = self.expected_done.popleft()
        if block:
            assert expected == ("block", self.value("o_block_done_tag")), \
                f"{where}: block done {self.value('o_block_done_tag')}, expected {expected}"
        else:
            done = m.unpack(m.RELOCATION_DONE, self.value("o_reloc_done"))
            assert expected == ("reloc", done["victim"], done["lba"], done["success"]), \
                f"{where}: relocation done {done}, expected {expected}"

    # journal side: opens, OPEN records, seals, done notices
    def check_journal(self, where):
        value = self.value
        dut = self.dut
        # no stream offers an open of a die that the journal reports full
        for stream in m.STREAMS:
            unit = dut.g_stream[stream].u_stream
            if int(unit.o_open_valid.value):
                die = m.unpack(m.DWL, int(unit.o_open.value))["die"]
                assert (stream, die) not in self.full, f"{where}: stream {stream} offers die {die}, which is full"
        if value("o_dwl_open_valid") and int(dut.i_dwl_open_ready.value):
            self.take_open(m.unpack(m.DWL, value("o_dwl_open")), where)
        if value("o_control_valid") and int(dut.i_control_ready.value):
            record = m.unpack(m.CONTROL, value("o_control"))
            stream = self.streams[record["stream"]]
            assert stream.open_records_left > 0, f"{where}: unexpected control record {record}"
            chunk = 4 - stream.open_records_left
            successor = stream.sbs[stream.position + 1]
            mask = self.mask_bits(successor)
            expected = {"seq": stream.open_record_seq, "control": 1, "kind": m.CONTROL_OPEN,
                        "stream": record["stream"], "sb": successor, "chunk": chunk, "die": 0,
                        "plane": 0, "reserved": 0, "payload": mask >> (64 * chunk) & (2**64 - 1)}
            assert record == expected, f"{where}: OPEN record {record}, expected {expected}"
            stream.open_records_left -= 1
            stream.open_record_sb = successor
        if value("o_dwl_seal_valid") and int(dut.i_dwl_seal_ready.value):
            seal = m.unpack(m.DWL_SEAL, value("o_dwl_seal"))
            dwl = self.streams[seal["stream"]].inflight.get(seal["die"])
            assert dwl is not None and not dwl.sealed, f"{where}: seal {seal} without a die word line"
            expected = {"stream": dwl.stream, "die": dwl.die, "data_slots": len(dwl.slots),
                        "records": dwl.changed, "summaries": m.summaries_for(dwl.records)}
            assert seal == expected, f"{where}: seal {seal}, expected {expected}"
            assert dwl.responses == len(dwl.slots), f"{where}: sealed with map operations open"
            assert dwl.pad or not m.data_fits(len(dwl.slots), dwl.records, dwl.good), \
                f"{where}: {dwl.key} sealed before it was full"
            dwl.sealed = True
            if self.streams[dwl.stream].current is dwl:
                self.streams[dwl.stream].current = None
            self.stats["multi_summary"] += int(seal["summaries"] > 1)
            self.stage_queue.append((self.cycle + self.rng.randint(1, self.cfg.staging_delay),
                                     self.rng.random(), dwl))

    def mask_bits(self, sb):
        bits = 0
        for die, planes in enumerate(self.sb_mask[sb]):
            bits |= planes << (4 * die)
        return bits

    def good_dies(self, sb):
        return [die for die, planes in enumerate(self.sb_mask[sb]) if planes]

    def next_open(self, stream):
        """Superblock, word line and die of the stream's next die word line, and whether it
        starts the next superblock."""
        if stream.last_open is None:
            sb = stream.sbs[0]
            return sb, stream.start_wl, self.good_dies(sb)[0], False
        last_die, last_wl, last_sb = stream.last_open
        if stream.close_early and stream.open_sets == 2:
            sb = stream.sbs[stream.position + 1]
            return sb, 0, self.good_dies(sb)[0], True
        after = [die for die in self.good_dies(last_sb) if die > last_die]
        if after:
            return last_sb, last_wl, after[0], False
        if last_wl + 1 < self.wls and self.good_dies(last_sb):
            return last_sb, last_wl + 1, self.good_dies(last_sb)[0], False
        sb = stream.sbs[stream.position + 1]
        return sb, 0, self.good_dies(sb)[0], True

    def stranded(self, stream):
        """Whether the stream's superblock has no die word line left after its last one and holds
        fewer than two sets of OPEN records that did not fail."""
        if stream.last_open is None:
            return False
        last_die, last_wl, last_sb = stream.last_open
        good = self.good_dies(last_sb)
        left = any(die > last_die for die in good) or (last_wl + 1 < self.wls and good)
        return last_sb == stream.sbs[stream.position] and not left and \
            stream.open_sets - stream.deferred_failures < 2

    def position_after(self, sb, wl, die):
        after = [other for other in self.good_dies(sb) if other > die]
        if after:
            return sb, wl, after[0]
        if wl + 1 < self.wls:
            return sb, wl + 1, self.good_dies(sb)[0]
        return None

    def passed_over(self, stream, die):
        """Whether the stream may pass over the die: its last die word line there failed and the
        holding table has been full since, so its slots may still wait in the slot table."""
        previous = stream.inflight.get(die)
        return previous is not None and previous.status == m.DIE_PROGRAM_FAIL and \
            self.hold_full_at is not None and self.hold_full_at >= previous.failed_at

    def next_slots(self, stream_index):
        """S_d of the stream's next die word line, from the model's member masks."""
        sb, _, die, _ = self.next_open(self.streams[stream_index])
        return bin(self.sb_mask[sb][die]).count("1") * m.PLANE_SLOTS

    def take_open(self, notice, where):
        stream = self.streams[notice["stream"]]
        assert stream.open_records_left == 0, f"{where}: open before the OPEN records went out"
        sb, wl, die, switch = self.next_open(stream)
        while (notice["sb"], notice["wl"], notice["die"]) != (sb, wl, die) and \
                self.passed_over(stream, die) and self.position_after(sb, wl, die):
            sb, wl, die = self.position_after(sb, wl, die)
            self.stats["passed_over"] += 1
        assert not stream.stopped, f"{where}: stream {stream.index} opened {notice} after its stop"
        if switch:
            stream.position += 1
            self.stats["switches"] += 1
            assert sb in stream.durable_sbs, \
                f"{where}: successor {sb} opened before both sets of its OPEN records were durable"
        expected = {"stream": stream.index, "die": die, "sb": sb, "wl": wl}
        assert notice == expected, f"{where}: die word line open {notice}, expected {expected}"
        previous = stream.inflight.get(die)
        assert previous is None or previous.status is not None, \
            f"{where}: die {die} opened with {previous and previous.key} still in flight"
        if wl >= self.wls - 2:
            assert stream.position + 1 < len(stream.sbs), f"{where}: word line {wl} without a successor"
            successor = stream.sbs[stream.position + 1]
            assert self.opening.get(successor) == "held", f"{where}: successor {successor} not erased"
        dwl = Dwl(stream.index, die, sb, wl, self.sb_mask[sb][die])
        if switch:
            stream.close_early = False
            stream.open_sent = False
            stream.open_sets = 0
        # two sets, in the first two die word lines from word line W-2 or from an early close on,
        # and a set whose die word line failed again in the next one
        records_due = (wl >= self.wls - 2 or stream.close_early) and stream.open_sets < 2
        assert self.value("o_dwl_open_records") == int(records_due), \
            f"{where}: {dwl.key} OPEN flag {self.value('o_dwl_open_records')}, expected {int(records_due)}"
        # word line W-1 holds back every die word line without a set until both sets are durable
        if wl == self.wls - 1 and not records_due:
            assert stream.sbs[stream.position + 1] in stream.durable_sbs, \
                f"{where}: {dwl.key} opened before the OPEN records were durable"
        if records_due:
            stream.open_sent = True
            dwl.pad = stream.close_early
            stream.open_records_left = 4
            stream.open_record_seq = self.seq_driven
            stream.open_sets += 1
            stream.open_dwls.append(dwl)
            self.stats["open_sets"] += 1
            dwl.open_records = True
            dwl.records = m.OPEN_RECORDS
            stream.gated_sbs.add(stream.sbs[stream.position + 1])
        stream.open_sets -= stream.deferred_failures
        stream.deferred_failures = 0
        stream.opened_at = self.cycle
        stream.last_open = (die, wl, sb)
        stream.current = dwl
        stream.inflight[die] = dwl
        self.opened.append(dwl.key)
        self.opens.append((self.cycle, stream.index))
        if stream.index == m.STREAM_GC:
            return
        # An open offered while pacing was off is not paid, and every other one is paid with
        # exactly the good-plane slots of its die word line.
        if stream.paid is not None:
            assert stream.paid == dwl.good, \
                f"{where}: {dwl.key} paid {stream.paid} slots, has {dwl.good} on member planes"
            self.stats["paced_opens"] += 1
            self.stats["reduced_takes"] += int(dwl.good < m.PLANE_SLOTS * self.planes)
        else:
            assert stream.unpaced, f"{where}: {dwl.key} opened while pacing without a grant"
            self.stats["unpaced_opens"] += 1
        stream.paid = None
        stream.unpaced = not self.pacing

    def check_notices(self, where):
        for port, queue in (("journal_done", self.journal_notices),
                            ("tracker_done", self.tracker_notices)):
            if self.value(f"o_{port}_valid") and int(getattr(self.dut, f"i_{port}_ready").value):
                notice = m.unpack(m.DWL_DONE, self.value(f"o_{port}"))
                assert queue, f"{where}: {port} {notice} without a program status"
                expected = queue.popleft()
                assert notice == expected, f"{where}: {port} {notice}, expected {expected}"
                stream = self.streams[notice["stream"]]
                key = (notice["stream"], notice["die"], notice["sb"], notice["wl"])
                holding = [dwl for dwl in stream.open_dwls if dwl.key == key]
                if port == "journal_done" and holding:
                    stream.open_dwls.remove(holding[0])
                    if notice["ok"]:
                        self.durable_queue.append((self.cycle + self.rng.randint(1, 20),
                                                   notice["stream"]))

    # valid tracker side: pool and closes
    def check_pool(self, where):
        value = self.value
        if value("o_pool_req_valid") and int(self.dut.i_pool_req_ready.value):
            stream = value("o_pool_req_stream")
            assert self.successor_due(self.streams[stream]), \
                f"{where}: stream {stream} asked for a successor at {self.streams[stream].last_open}"
            self.stats["pool_requests"] += 1
            redrive = value("o_pool_req_redrive")
            # the flag asks for the reserve only for a re-drive waiting at the GC stream
            assert not redrive or (stream == m.STREAM_GC and int(self.dut.redrive_valid.value)), \
                f"{where}: stream {stream} asked for the reserve with no re-drive waiting"
            if self.cfg.reserve is not None:
                floor = self.pool_floor(stream, redrive)
                assert len(self.free) > floor, f"{where}: stream {stream} took from the reserve"
                self.stats["reserve_redrives"] += int(len(self.free) <= self.cfg.reserve)
                self.stats["gc_taken_at_floor"] += int(stream == m.STREAM_GC and
                                                       len(self.free) == self.cfg.reserve + 1)
            sb = self.free.popleft()
            due = max([self.cycle + self.rng.randint(1, 4)] + [entry[0] for entry in self.grants])
            self.grants.append((due, sb))
            self.granted.append(stream)
        if self.grant_now is not None:
            stream = self.granted.popleft()
            sb = self.grant_now[1]
            self.streams[stream].sbs.append(sb)
            self.streams[stream].held.add(sb)
            self.opening[sb] = ("granted", stream)
        if value("o_dram_ar_valid") and int(self.dut.i_dram_ar_ready.value):
            command = m.unpack(m.DRAM_CMD, value("o_dram_ar"))
            stream = command["tag"] & 3
            sb = self.streams[stream].sbs[-1]
            expected = {"tag": stream, "addr": (BBT_PAGE << 12) + 32 * sb, "len": 1}
            assert command == expected, f"{where}: bad-block read {command}, expected {expected}"
            bad = self.bad_bits(sb)
            error = self.rng.random() < self.cfg.dram_error_rate and sb not in self.error_reads
            if error:
                self.error_reads.add(sb)
                self.dram_errors_expected += 1
            due = self.cycle + self.rng.randint(2, 10)
            for beat in range(2):
                word = m.pack(m.DRAM_RBEAT, {"tag": stream, "data": bad >> (128 * beat) & (2**128 - 1),
                                             "resp": 2 if error and beat == 0 else 0,
                                             "last": beat})
                self.ar_beats.append((due + beat, word))
            # a resumed superblock keeps the mask of its resume position, whatever the table says
            if not error and sb not in self.resumed:
                self.sb_mask[sb] = [(~bad >> (4 * die)) & ((1 << self.planes) - 1)
                                    for die in range(self.dies)]
                self.opening[sb] = ("erase", stream, set(), set(self.good_dies(sb)))
        assert value("o_dram_r_ready"), f"{where}: bad-block data refused"
        if value("o_sb_closed_valid") and int(self.dut.i_sb_closed_ready.value):
            sb = value("o_sb_closed_sb")
            owners = [stream for stream in self.streams if sb in stream.held]
            assert len(owners) == 1, f"{where}: close of superblock {sb} that no stream holds"
            stream = owners[0]
            last_die, last_wl, last_sb = stream.last_open
            # a superblock ends at its last word line, or early once program failures have
            # taken every die out of it
            good = self.good_dies(sb)
            assert last_sb != sb or stream.close_early or (
                all(die <= last_die for die in good) and (last_wl == self.wls - 1 or not good)), \
                f"{where}: superblock {sb} closed while filling"
            # a failed die word line counts as done, its slots being re-driven elsewhere
            for dwl in self.dwls_of(sb):
                assert dwl.status is not None, f"{where}: {sb} closed with {dwl.key} unconfirmed"
            stream.held.remove(sb)
            stream.gated_sbs.discard(sb)
            stream.durable_sbs.discard(sb)
            self.opening.pop(sb)
            self.resumed.discard(sb)
            self.recycle.append((self.cycle + self.rng.randint(1, 50), sb))
            self.stats["closed"] += 1

    def successor_due(self, stream):
        """Whether the stream may ask the pool for a superblock: its first one, or a successor
        from the last member die of word line W-3 on, at an early close, or when failures left
        its superblock without member dies."""
        def due(sb, wl, die):
            return wl >= self.wls - 2 or (wl == self.wls - 3 and die == self.good_dies(sb)[-1])

        if not stream.sbs or stream.close_early:
            return True
        if len(stream.sbs) > stream.position + 1:
            # granted and maybe taken, with no die word line opened in it yet
            successor = stream.sbs[-1]
            return due(successor, 0, self.good_dies(successor)[0])
        sb = stream.sbs[stream.position]
        if not self.good_dies(sb):
            return True
        if stream.last_open is not None and stream.last_open[2] == sb and \
                due(sb, stream.last_open[1], stream.last_open[0]):
            return True
        next_sb, wl, die, switch = self.next_open(stream)
        return not switch and due(next_sb, wl, die)

    def dwls_of(self, sb):
        return {slot.dwl.key: slot.dwl for slot in self.slots.values() if slot.dwl.sb == sb}.values()

    def bad_bits(self, sb):
        if sb not in self.bbt:
            bad = 0
            for die in range(64):
                for plane in range(4):
                    absent = die >= self.dies or plane >= self.planes
                    retired = self.rng.random() < self.cfg.bad_plane_rate
                    if absent or retired:
                        bad |= 1 << (4 * die + plane)
                if die < self.dies and self.rng.random() < self.cfg.bad_die_rate:
                    bad |= 0xF << (4 * die)
            keep = self.rng.randrange(self.dies)
            if self.cfg.one_die:
                bad |= sum(0xF << (4 * die) for die in range(self.dies) if die != keep)
            bad &= ~(1 << (4 * keep))
            self.bbt[sb] = bad
        return self.bbt[sb]

    def resume(self, plan):
        """Start the streams from mount's resume positions instead of format. The plan gives each
        stream's superblock, word line and the planes that failed there after the open. The member
        mask is the one the superblock was opened with, and a die with a failed plane is skipped."""
        word = 0
        width = sum(bits for _, bits in m.RESUME_POSITION)
        for index, (sb, wl, failed) in plan.items():
            stream = self.streams[index]
            self.free.remove(sb)
            bad = self.bad_bits(sb)
            mask = [(~bad >> (4 * die)) & ((1 << self.planes) - 1) for die in range(self.dies)]
            skipped = 0
            for die, planes in failed.items():
                assert mask[die] & planes == planes, f"plane {planes:#x} of die {die} not a member of {sb}"
                self.bbt[sb] |= planes << (4 * die)
                skipped |= 1 << die
            members = sum(planes << (4 * die) for die, planes in enumerate(mask))
            self.opened_members[index] = members
            self.sb_mask[sb] = [0 if skipped >> die & 1 else planes for die, planes in enumerate(mask)]
            self.resumed.add(sb)
            self.opening[sb] = "held"
            stream.sbs.append(sb)
            stream.held.add(sb)
            stream.start_wl = wl
            position = {"open": 1, "wl": wl, "sb": sb, "members": members, "skipped": skipped}
            word |= m.pack(m.RESUME_POSITION, position) << (width * index)
        self.resume_word = word
        self.start_pulse = False

    # die port side
    def check_die(self, where):
        offered, self.offered = self.offered, None
        valid = self.value("o_die_valid")
        word = self.value("o_die") if valid else None
        if offered is not None:
            assert valid and word == offered, f"{where}: slot beat withdrawn or changed while stalled"
            self.stats["held"] += 1
        if not valid:
            return
        beat = m.unpack(m.DIE_BEAT, word)
        die = beat["die"]
        taken = int(self.dut.i_die_ready.value)
        if beat["first"]:
            assert (self.dies_ready >> die) & 1 and not (self.dies_open >> die) & 1, \
                f"{where}: command offered to die {die}, which cannot start one"
            assert die not in self.commands, f"{where}: header for die {die} inside a command"
            if not taken:
                self.stats["withdrawn"] += 1
                return
        else:
            assert die in self.commands, f"{where}: slot beat for die {die} without a header"
            assert offered is not None or (self.dies_ready >> die) & 1, \
                f"{where}: slot beat offered to die {die} while it is not ready"
            if not taken:
                self.offered = word
                return
        if beat["first"]:
            header = m.unpack(m.DIE_HEADER, beat["data"])
            assert header["die"] == die < self.dies, f"{where}: die id {beat}"
            assert header["unit"] == m.UNIT_ALLOC, f"{where}: context unit {header['unit']}"
            stream = header["index"] >> 10 & 3
            erase = header["index"] >> 12
            if erase:
                self.take_erase(header, stream, beat, where)
            else:
                self.take_program_header(header, stream, beat, where)
            self.starts.append((self.cycle, "erase" if erase else "program", die))
            return
        self.take_slot_beat(beat, where)

    def take_erase(self, header, stream, beat, where):
        assert beat["last"] and header["kind"] == m.DIE_ERASE, f"{where}: erase {header}"
        sb = header["block"]
        state = self.opening.get(sb)
        assert state and state[0] == "erase" and state[1] == stream, f"{where}: erase of {sb}"
        die = header["die"]
        assert die not in state[2], f"{where}: die {die} erased twice"
        assert header["planes"] == self.sb_mask[sb][die] != 0, f"{where}: erase planes {header}"
        assert header["page"] == 0 and header["slots"] == 0, f"{where}: erase fields {header}"
        state[2].add(die)
        state[3].discard(die)
        failed = 0
        if self.rng.random() < self.cfg.erase_fail_rate:
            failed = header["planes"] & self.rng.randrange(1, 16)
        result = m.DIE_ERASE_FAIL if failed else m.DIE_OK
        status = m.pack(m.DIE_STATUS, {"unit": m.UNIT_ALLOC, "index": header["index"],
                                       "die": die, "result": result, "last": 1,
                                       "failed_planes": failed})
        info = ("erase", sb, die, failed, stream)
        self.statuses.append((self.cycle + self.rng.randint(3, 40), self.rng.random(), status, info))
        self.stats["erases"] += 1

    def take_program_header(self, header, stream_index, beat, where):
        stream = self.streams[stream_index]
        dwl = stream.inflight.get(header["die"])
        assert dwl is not None and dwl.staged_page is not None and not dwl.programmed, \
            f"{where}: program without staging {header}"
        assert dwl.sb not in stream.gated_sbs or dwl.sb in stream.durable_sbs, \
            f"{where}: {dwl.key} programmed before its OPEN records were durable"
        expected = {"kind": m.DIE_PROGRAM, "die": dwl.die, "unit": m.UNIT_ALLOC,
                    "index": header["index"], "priority_read": 0, "to_dram": 0,
                    "planes": dwl.planes, "block": dwl.sb, "page": 3 * dwl.wl, "slots": 0,
                    "dram_addr": 0, "reserved": 0}
        assert header == expected, f"{where}: program header {header}, expected {expected}"
        assert not beat["last"], f"{where}: program without slot beats"
        dwl.programmed = True
        self.programs.append((self.cycle, dwl.stream, dwl.die, len(dwl.slots)))
        self.commands[dwl.die] = {"dwl": dwl, "index": 0, "header": header}
        self.stats["interleaved"] += int(len(self.commands) > 1)

    def take_slot_beat(self, beat, where):
        command = self.commands[beat["die"]]
        dwl = command["dwl"]
        index = command["index"]
        good = dwl.good
        data = len(dwl.slots)
        summaries = m.summaries_for(dwl.records)
        slot_beat = m.unpack(m.DIE_SLOT, beat["data"])
        expected = {"source": m.SOURCE_PAD, "dram_addr": 0, "handle": 0, "oob_lba": m.ALL_ONES_32,
                    "oob_seq": 0, "reserved": 0}
        if index < data:
            slot = dwl.slots[index]
            expected.update(source=m.SOURCE_HANDLE, handle=slot.handle)
            if slot.changed:
                expected.update(oob_lba=slot.lba, oob_seq=slot.seq)
        elif index >= good - summaries:
            expected.update(source=m.SOURCE_DRAM,
                            dram_addr=(dwl.staged_page + good - 1 - index) << 12)
        assert beat["die"] == dwl.die, f"{where}: slot beat for another die"
        assert slot_beat == expected, f"{where}: {dwl.key} slot {index}: {slot_beat}, expected {expected}"
        assert beat["last"] == (index == good - 1), f"{where}: last flag at slot {index} of {good}"
        command["index"] += 1
        if beat["last"]:
            failed = 0
            # Where sets of OPEN records fail, a program from word line W-3 on, which can still be
            # in flight when the first set is sent, fails only while open_fail_floor other dies of
            # its superblock stay good, failures not yet reported counted as taken. With the
            # default of two the stream always has a die word line left for a set sent again.
            # Without such failures the die of the first set always stays good for the second.
            others = [die for die in self.good_dies(dwl.sb)
                      if die != dwl.die and (dwl.sb, die) not in self.doomed]
            rate = self.cfg.open_fail_rate if dwl.open_records else self.cfg.program_fail_rate
            if self.cfg.open_fail_rate and dwl.wl >= self.wls - 3 and \
                    len(others) < self.cfg.open_fail_floor:
                rate = 0.0
            # The last good die of a superblock never fails unless sets may find no place, because
            # a superblock that loses every die before its first set stops the stream.
            if not others and self.cfg.open_fail_floor:
                rate = 0.0
            if dwl.stream == self.cfg.fail_stream and (
                    dwl.wl < self.cfg.fail_below_wl or
                    self.cfg.fail_last_set and dwl.open_records and dwl.wl == self.wls - 1):
                rate = 1.0
            if self.rng.random() < rate:
                if dwl.open_records:
                    self.stats["open_set_refailures"] += int(dwl.sb in self.open_failed_sbs)
                    self.open_failed_sbs.add(dwl.sb)
                failed = dwl.planes & self.rng.randrange(1, 16) or dwl.planes
                self.doomed.add((dwl.sb, dwl.die))
            result = m.DIE_PROGRAM_FAIL if failed else m.DIE_OK
            status = m.pack(m.DIE_STATUS, {"unit": m.UNIT_ALLOC,
                                           "index": command["header"]["index"],
                                           "die": dwl.die, "result": result, "last": 1,
                                           "failed_planes": failed})
            delay = self.cycle + self.rng.randint(5, self.cfg.program_delay)
            self.statuses.append((delay, self.rng.random(), status, ("program", dwl, failed)))
            del self.commands[dwl.die]
            self.stats["programs"] += 1

    def take_status(self, held, where):
        info = held[3]
        if info[0] == "erase":
            _, sb, die, failed, stream = info
            state = self.opening[sb]
            if failed:
                event = m.unpack(m.MEDIA_FAIL, self.value("o_erase_fail"))
                assert self.value("o_erase_fail_valid"), f"{where}: erase failure not reported"
                assert event == {"stream": stream, "die": die, "sb": sb, "wl": 0, "planes": failed}, \
                    f"{where}: erase failure report {event}"
                self.sb_mask[sb][die] &= ~failed
                self.stats["erase_fail"] += 1
            else:
                assert not self.value("o_erase_fail_valid"), f"{where}: erase failure reported"
            assert not self.value("o_program_fail_valid"), f"{where}: program failure on erase"
            state[2].discard(die)
            if not state[2] and not state[3]:
                self.opening[sb] = "held"
                if not self.good_dies(sb):
                    # nothing left to write, so the opener asks for another superblock
                    self.streams[stream].sbs.pop()
                    self.streams[stream].held.discard(sb)
                    del self.opening[sb]
            return
        _, dwl, failed = info
        assert not self.value("o_erase_fail_valid"), f"{where}: erase failure on a program"
        for slot in dwl.slots:
            if slot.origin is not None:
                slot.origin.settled_at = self.cycle
        notice = {"stream": dwl.stream, "die": dwl.die, "sb": dwl.sb, "wl": dwl.wl,
                  "ok": int(not failed)}
        self.journal_notices.append(notice)
        self.tracker_notices.append(notice)
        if failed:
            event = m.unpack(m.MEDIA_FAIL, self.value("o_program_fail"))
            assert self.value("o_program_fail_valid"), f"{where}: program failure not reported"
            assert event == {"stream": dwl.stream, "die": dwl.die, "sb": dwl.sb, "wl": dwl.wl,
                             "planes": failed}, f"{where}: program failure report {event}"
            dwl.status = m.DIE_PROGRAM_FAIL
            dwl.failed_at = self.cycle
            self.doomed.discard((dwl.sb, dwl.die))
            for slot in dwl.slots:
                slot.failed = True
                if slot.changed:
                    self.lookups.append(slot)
                else:
                    slot.dead = True
                    self.stats["dead"] += 1
            stream = self.streams[dwl.stream]
            if stream.last_open and stream.last_open[2] == dwl.sb:
                self.sb_mask[dwl.sb][dwl.die] = 0
                if dwl.open_records:
                    # an open already offered keeps the set count of its first offer
                    offered = int(self.dut.g_stream[dwl.stream].u_stream.o_open_valid.value)
                    if offered and stream.opened_at != self.cycle:
                        stream.deferred_failures += 1
                    else:
                        stream.open_sets -= 1
                    self.stats["open_set_failures"] += 1
            self.stats["program_fail"] += 1
        else:
            assert not self.value("o_program_fail_valid"), f"{where}: program failure reported"
            dwl.status = m.DIE_OK

    def check_gate(self, where):
        """The holding table names a superblock while a failed slot of it waits for its lookup,
        re-drive or release. The answer is registered, and a re-driven entry leaves a few cycles
        after its copy's status, so only clear cases are checked."""
        sb = self.gate_sb_checked
        self.gate_sb_checked = self.gate_sb
        failed = [slot for slot in self.slots.values() if slot.failed and slot.dwl.sb == sb]
        named = self.value("o_gate_held")
        if any(slot.looked_at is not None and slot.looked_at <= self.cycle - 2 and
               slot.settled_at is None for slot in failed):
            assert named, f"{where}: superblock {sb} not named while a failed slot of it is held"
            self.stats["gate_named"] += 1
        elif all(slot.settled_at is not None and slot.settled_at <= self.cycle - 40 for slot in failed):
            assert not named, f"{where}: superblock {sb} named with no failed slot held"

    def check_buffer(self, where):
        # the front end learns of each retain the cycle after it transfers, never earlier
        due, self.retain_sent_due = self.retain_sent_due, False
        assert self.value("o_retain_sent") == int(due), \
            f"{where}: retain sent {self.value('o_retain_sent')}, expected {int(due)}"
        if not (self.value("o_buffer_valid") and int(self.dut.i_buffer_ready.value)):
            return
        message = m.unpack(m.BUFFER_MSG, self.value("o_buffer"))
        handle = message["handle"]
        if message["op"] == m.BUFFER_RETAIN:
            assert self.pending_retains.get(handle, 0) > 0, f"{where}: retain of {handle} unasked"
            self.pending_retains[handle] -= 1
            self.stats["retains"] += 1
            self.retain_sent_due = True
            self.retains_sent.append((self.cycle, handle))
            return
        slot = self.by_handle.get(handle)
        assert slot is not None, f"{where}: release of unknown handle {handle}"
        assert not slot.released, f"{where}: handle {handle} released twice"
        assert slot.dwl.status == m.DIE_OK or (slot.failed and slot.dead), \
            f"{where}: handle {handle} released before success"
        assert self.pending_retains.get(handle, 0) == 0, f"{where}: release of {handle} before its retain"
        slot.released = True
        if slot.failed and slot.dead:
            slot.settled_at = self.cycle
        self.stats["releases"] += 1

    # --------------------------------------------------------------- runs
    async def reset(self, cycles=4):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
            self.drive_idle()
            await ReadOnly()
            self.check_reset_outputs()
            self.cycle += 1
        await FallingEdge(dut.i_clk)
        for name in self.INPUT_VALIDS:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 1
        self.reset_state()
        self.start_pulse = True
        self.first_access = True

    def drive_idle(self):
        # inputs toggle freely in reset, and nothing may be taken
        for name in self.INPUT_VALIDS:
            getattr(self.dut, name).value = int(self.rng.random() < 0.5)
        for name in ("i_buffer_ready", "i_die_ready", "i_map_ready", "i_pool_req_ready", "i_gc_pad"):
            getattr(self.dut, name).value = 1
        self.dut.i_dies_ready.value = (1 << MAX_DIES) - 1
        self.dut.i_dies_open.value = 0
        self.dut.i_host_grant.value = self.rng.randrange(1 << 26)

    def check_reset_outputs(self):
        for name in ("o_write_ready", "o_reloc_ready", "o_query_ready", "o_map_valid",
                     "o_buffer_valid", "o_die_valid", "o_status_ready", "o_dram_ar_valid",
                     "o_dram_r_ready", "o_pool_req_valid", "o_sb_closed_valid",
                     "o_tracker_done_valid", "o_dwl_open_valid", "o_dwl_seal_valid",
                     "o_journal_done_valid", "o_control_valid", "o_extra_ready", "o_pad_ready",
                     "o_answer_valid", "o_block_done_valid", "o_reloc_done_valid",
                     "o_retain_sent", "o_grant_take_valid", "o_stop"):
            assert self.value(name) == 0, f"cycle {self.cycle}: {name} high in reset"

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.drive()
        await Timer(1, unit="ns")
        self.drive_port()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit, settle=200):
        """Stop traffic and pad until nothing is left in flight."""
        self.traffic = False
        quiet = 0
        last = None
        for _ in range(limit):
            await self.step()
            busy = (self.responses, self.statuses, self.status_held, self.stage_queue,
                    self.expected_done, self.journal_notices, self.tracker_notices, self.answers,
                    self.durable_queue)
            state = (self.stats["programs"], self.stats["releases"], self.stats["erases"],
                     len(self.journal_notices), self.cycle if any(busy) else 0)
            quiet = quiet + 1 if state == last else 0
            last = state
            if quiet > settle and not any(busy):
                return
        raise AssertionError(f"allocator did not settle: {self.stats}")

    def check_end(self, failures_allowed=False):
        assert not self.lookups, f"failed slots never looked up: {[hex(slot.ppa) for slot in self.lookups]}"
        for slot in self.slots.values():
            if slot.dwl.status == m.DIE_OK:
                assert slot.released, f"handle {slot.handle} of {slot.dwl.key} never released"
            elif slot.failed and slot.dead:
                assert slot.released, f"handle {slot.handle} of dead failed slot {slot.ppa:#x} never released"
            elif slot.failed:
                assert slot.copy is not None, f"failed slot {slot.ppa:#x} of LBA {slot.lba:#x} never re-driven"
            else:
                assert not slot.released, f"handle {slot.handle} released without success"
            if not failures_allowed:
                assert slot.dwl.status is not None or not slot.dwl.sealed, \
                    f"{slot.dwl.key} sealed but never programmed"
        for stream in self.streams:
            assert not stream.assigned, "slot given without a map request"
        assert all(count == 0 for count in self.pending_retains.values()), "retain never sent"
        assert self.dram_errors_expected == 0, "DRAM error not reported"


async def start(dut, config, seed):
    env = AllocEnv(dut, config, seed)
    dut.i_rst_n.value = 0
    for name in env.INPUT_VALIDS:
        getattr(dut, name).value = 0
    dut.i_gc_pad.value = 0
    dut.i_throttle.value = 0
    # no mount in these tests, so no stream resumes
    dut.i_resume_load.value = 0
    Clock(dut.i_clk, 10, unit="ns").start()
    await env.reset()
    return env
