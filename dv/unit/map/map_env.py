"""Testbench pieces for the map cache: DRAM model, reference map, client drivers and monitors."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.sparse_memory import SparseMemory

CLIENTS = 3
CLIENT_ALLOC = 1
LOOKUP, UPDATE, CAS, TRIM = 0, 1, 2, 3
OP_NAMES = ("lookup", "update", "cas", "trim")
POISON = 1 << 31
PPA_MASK = (1 << 31) - 1
LINE_ENTRIES = 16
LINE_BYTES = 64
BEAT_BYTES = 16
SETS = 256
WAYS = 8
MAP_PAGE = 0x100
MAP_BASE = MAP_PAGE << 12

ARBITER_DEPTH = 2
REQ_BITS = 119
RESP_BITS = 84


def line_of(lba):
    return lba >> 4


def set_of(lba):
    return (lba >> 4) & 0xFF


def lba_of(line, offset=0):
    return (line << 4) | offset


def line_in_set(tag, set_index):
    return (tag << 8) | set_index


def mapped(entry):
    return entry != 0 and not entry & POISON


def pack_request(op, ident, lba, last, expected, desired, client=0):
    value = op
    value = (value << 2) | client
    value = (value << 16) | ident
    value = (value << 31) | lba
    value = (value << 4) | last
    value = (value << 32) | expected
    value = (value << 32) | desired
    return value


def unpack_response(value):
    return {
        "client": (value >> 81) & 0x3,
        "id": (value >> 65) & 0xFFFF,
        "changed": (value >> 64) & 1,
        "seq": (value >> 32) & 0xFFFFFFFF,
        "previous": value & 0xFFFFFFFF,
    }


def unpack_record(value):
    return {
        "seq": (value >> 96) & 0xFFFFFFFF,
        "control": (value >> 95) & 1,
        "lba": (value >> 64) & PPA_MASK,
        "previous": (value >> 32) & 0xFFFFFFFF,
        "new": value & 0xFFFFFFFF,
    }


def unpack_valid_op(value):
    return {
        "clear": (value >> 63) & 1,
        "clear_ppa": (value >> 32) & PPA_MASK,
        "set": (value >> 31) & 1,
        "set_ppa": value & PPA_MASK,
    }


RESET_LOW = (
    "req_ready", "accept_valid", "reject_valid", "resp_valid", "record_valid", "valid_op_valid",
    "drain_done", "clean_done", "writeback_fail", "ecc_corrected", "ecc_double",
    "axi_arvalid", "axi_awvalid", "axi_wvalid", "axi_rready", "axi_bready",
)


class MapDram:
    """AXI4 DRAM over a SparseMemory with a fixed read latency, overlapped across reads, and
    error responses chosen per line (reads per beat, writes per response)."""

    def __init__(self, dut, read_latency=20, write_latency=6):
        bus = AxiBus.from_prefix(dut, "axi")
        self.dut = dut
        self.mem = SparseMemory(1 << 34)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ar = AxiARSink(bus.read.ar, dut.clk, dut.rst_n, False)
        self.r = AxiRSource(bus.read.r, dut.clk, dut.rst_n, False)
        self.aw = AxiAWSink(bus.write.aw, dut.clk, dut.rst_n, False)
        self.w = AxiWSink(bus.write.w, dut.clk, dut.rst_n, False)
        self.b = AxiBSource(bus.write.b, dut.clk, dut.rst_n, False)
        for channel in (self.ar, self.aw, self.w):
            channel.queue_occupancy_limit = 64
        self.r.queue_occupancy_limit = 4
        self.read_errors = {}
        self.write_errors = {}
        self.pending_writes = {}
        self.read_queue = deque()
        self.arrived = Event()
        self.cycle = 0
        self.failures = []
        self.reads = 0
        self.writes = 0
        self.read_log = []
        self.write_log = []
        self.tasks = []
        self.responders = []

    def backpressure(self, probability, rng):
        """Each AXI channel of the model stalls a beat with the given probability."""

        def pauses():
            while True:
                yield rng.random() < probability

        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            if probability:
                channel.set_pause_generator(pauses())
            else:
                # the pause flag keeps its last value when its generator is dropped
                channel.clear_pause_generator()
                channel.pause = False

    def start(self):
        self.tasks = [
            cocotb.start_soon(self._count()),
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._serve_reads()),
            cocotb.start_soon(self._serve_writes()),
        ]

    def reset(self):
        # write responses still waiting out their latency belong to bursts from before the reset
        for task in self.tasks + self.responders:
            if not task.done():
                task.cancel()
        self.responders = []
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self.read_queue.clear()
        self.pending_writes.clear()
        self.start()

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # contents
    def entry(self, lba):
        return int.from_bytes(self.mem.read(MAP_BASE + 4 * lba, 4), "little")

    def set_entry(self, lba, value):
        self.mem.write(MAP_BASE + 4 * lba, int(value).to_bytes(4, "little"))

    def line_address(self, line):
        return MAP_BASE + LINE_BYTES * line

    # injection
    def fail_read(self, line, beat_resps):
        """The next fill of the line answers beat b with beat_resps[b]."""
        self.read_errors[self.line_address(line)] = list(beat_resps)

    def fail_write(self, line, count):
        """The next count write-backs of the line get SLVERR."""
        self.write_errors[self.line_address(line)] = count

    def _fail(self, message):
        self.failures.append(message)

    async def _accept_reads(self):
        while True:
            ar = await self.ar.recv()
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            if beats != 4 or address % LINE_BYTES or int(ar.arsize) != 4 or int(ar.arburst) != 1:
                self._fail(f"fill at {address:#x} is not an aligned four-beat INCR burst")
            if address in self.pending_writes:
                self._fail(f"fill of {address:#x} issued before the write-back response")
            if int(ar.arid) >> 5:
                self._fail(f"fill id {int(ar.arid):#x} outside the map cache range")
            self.reads += 1
            self.read_log.append(address)
            self.read_queue.append((int(ar.arid), address, beats, self.cycle + self.read_latency))
            self.arrived.set()

    async def _serve_reads(self):
        while True:
            if not self.read_queue:
                self.arrived.clear()
                await self.arrived.wait()
                continue
            wait = self.read_queue[0][3] - self.cycle
            if wait > 0:
                await ClockCycles(self.dut.clk, wait)
                continue
            arid, address, beats, _ = self.read_queue.popleft()
            resps = self.read_errors.pop(address, [AxiResp.OKAY] * beats)
            for beat in range(beats):
                r = self.r._transaction_obj()
                r.rid = arid
                r.rresp = int(resps[beat])
                r.rlast = int(beat == beats - 1)
                r.rdata = int.from_bytes(self.mem.read(address + BEAT_BYTES * beat, BEAT_BYTES), "little")
                await self.r.send(r)

    async def _serve_writes(self):
        while True:
            aw = await self.aw.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            if beats != 4 or address % LINE_BYTES:
                self._fail(f"write-back at {address:#x} is not an aligned four-beat burst")
            self.pending_writes[address] = self.pending_writes.get(address, 0) + 1
            error = self.write_errors.get(address, 0) > 0
            if error:
                self.write_errors[address] -= 1
            data = b""
            for beat in range(beats):
                w = await self.w.recv()
                if int(w.wstrb) != 0xFFFF or int(w.wlast) != int(beat == beats - 1):
                    self._fail(f"write-back beat {beat} at {address:#x} has bad strobes or last")
                data += int(w.wdata).to_bytes(BEAT_BYTES, "little")
            if not error:
                self.mem.write(address, data)
            self.writes += 1
            self.write_log.append((address, error))
            self.responders = [task for task in self.responders if not task.done()]
            self.responders.append(cocotb.start_soon(self._respond(int(aw.awid), address, error)))

    async def _respond(self, awid, address, error):
        await ClockCycles(self.dut.clk, self.write_latency)
        b = self.b._transaction_obj()
        b.bid = awid
        b.bresp = int(AxiResp.SLVERR if error else AxiResp.OKAY)
        await self.b.send(b)
        self.pending_writes[address] -= 1
        if not self.pending_writes[address]:
            del self.pending_writes[address]


class Request:
    def __init__(self, op, ident, lba, last=None, expected=0, desired=0):
        self.op = op
        self.ident = ident
        self.lba = lba
        self.last = (lba & 15) if last is None else last
        self.expected = expected
        self.desired = desired
        self.next_offset = lba & 15

    def bits(self):
        return pack_request(self.op, self.ident, self.lba, self.last, self.expected, self.desired)


class Harness:
    """Drives the three clients and checks every result, record and valid-tracker operation
    against a flat reference map updated in acceptance order."""

    def __init__(self, dut, seed=1, read_latency=20):
        self.dut = dut
        self.rng = random.Random(seed)
        self.dram = MapDram(dut, read_latency=read_latency)
        self.ref = {}
        self.queues = [deque() for _ in range(CLIENTS)]
        self.current = [None] * CLIENTS
        self.taken = [deque() for _ in range(CLIENTS)]
        self.expected = {}
        self.ident = [0] * CLIENTS
        self.next_seq = 1
        self.seq_lba = {}
        self.last_seq_of = {}
        self.records = {}
        self.responses = {}
        self.unmatched_ops = deque()
        self.unmatched_valid_ops = deque()
        self.accepts = []
        self.accept_ops = []
        self.errors = []
        self.record_ready = 1.0
        self.valid_op_ready = 1.0
        self.cycle = 0
        self.counts = {"writeback_fail": 0, "ecc_corrected": 0, "ecc_double": 0,
                       "clean_done": 0, "records": 0, "responses": 0, "rejects": 0, "squashes": 0}
        self.results = []
        self.running = None
        self.in_reset = False
        self.kinds = {}
        self.response_events = None
        self.stats = {"hits": 0, "misses": 0, "relocations": 0, "cas_failed": 0, "poisoned": 0,
                      "ecc_poisoned": 0}
        self.clear_stat_due()

    # setup
    def preload(self, lines, rng=None):
        rng = rng or self.rng
        for line in lines:
            for offset in range(LINE_ENTRIES):
                value = rng.randrange(1, 1 << 31) if rng.random() < 0.8 else 0
                self.dram.set_entry(lba_of(line, offset), value)
                self.ref[lba_of(line, offset)] = value

    def fail(self, message):
        self.errors.append(message)
        raise AssertionError(message)

    async def reset(self, cycles=4):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        dut.req_valid.value = 0
        dut.req.value = 0
        dut.map_page.value = MAP_PAGE
        dut.record_ready.value = 0
        dut.valid_op_ready.value = 0
        dut.seq_load.value = 0
        dut.seq_start.value = 0
        dut.drain_flip.value = 0
        dut.clean_start.value = 0

        # checked from the first reset cycle on, before its closing edge
        await ReadOnly()
        for cycle in range(cycles + 1):
            for name in RESET_LOW:
                if int(getattr(dut, name).value) != 0:
                    self.fail(f"{name} high in reset cycle {cycle}")
            if cycle < cycles:
                await RisingEdge(dut.clk)
                await ReadOnly()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.current = [None] * CLIENTS
        self.taken = [deque() for _ in range(CLIENTS)]
        self.in_reset = False

    async def load_seq(self, value):
        await FallingEdge(self.dut.clk)
        self.dut.seq_load.value = 1
        self.dut.seq_start.value = value
        await FallingEdge(self.dut.clk)
        self.dut.seq_load.value = 0
        self.next_seq = value

    def start(self):
        self.dram.start()
        self.running = cocotb.start_soon(self._run())

    # requests
    def new_ident(self, client):
        self.ident[client] = (self.ident[client] + 1) & 0xFFFF
        return self.ident[client]

    def issue(self, client, op, lba, last=None, expected=0, desired=0):
        request = Request(op, self.new_ident(client), lba, last, expected, desired)
        self.queues[client].append(request)
        return request

    def pending(self):
        return (any(self.queues) or any(item is not None for item in self.current)
                or any(self.taken) or any(self.expected.values()))

    async def wait_idle(self, limit=200000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.pending() and int(self.dut.idle.value) == 1:
                await ClockCycles(self.dut.clk, 2)
                self.check_matched()
                return
        self.fail(f"map cache did not go idle: {self.state_dump()}")

    def state_dump(self):
        cache = self.dut.u_cache
        try:
            return (f"queues {[len(q) for q in self.queues]} current {[c is not None for c in self.current]} "
                    f"taken {[len(q) for q in self.taken]} "
                    f"expected {sum(len(q) for q in self.expected.values())} "
                    f"mshr {cache.u_mshr.state_r.value} slots {cache.u_writeback.state_r.value} "
                    f"fill {cache.u_mshr.fill_valid_r.value} ar {cache.u_mshr.ar_valid_r.value} "
                    f"sending {cache.u_writeback.sending_r.value} opfree {cache.op_free.value} "
                    f"aw {cache.u_writeback.aw_done_r.value}{cache.u_writeback.w_done_r.value}"
                    f"{cache.u_writeback.w_beat_r.value} awv {self.dut.axi_awvalid.value} "
                    f"awr {self.dut.axi_awready.value} wv {self.dut.axi_wvalid.value} "
                    f"wr {self.dut.axi_wready.value} writes {self.dram.writes} "
                    f"pending {self.dram.pending_writes}")
        except AttributeError as error:
            return str(error)

    # reference
    def accept(self, client):
        """Applies the next entry of the oldest request that the arbiter took from the client."""
        if not self.taken[client]:
            self.fail(f"acceptance for client {client} with no request taken")
        request = self.taken[client][0]
        offset = request.next_offset
        lba = (request.lba & ~15) | offset
        old = self.ref.get(lba, 0)
        new = old
        if request.op == UPDATE:
            changed = True
            new = request.desired
        elif request.op == CAS:
            changed = old == request.expected
            if changed:
                new = request.desired
        elif request.op == TRIM:
            changed = old != 0
            new = 0
        else:
            changed = False
        self.ref[lba] = new
        self.expected.setdefault((client, request.ident), deque()).append((lba, old, changed, new))
        self.kinds.setdefault((client, request.ident), deque()).append(request.op)
        self.accepts.append(self.cycle)
        self.accept_ops.append((self.cycle, client, request.ident))
        request.next_offset += 1
        if request.op != TRIM or offset >= request.last:
            self.taken[client].popleft()

    def check_response(self, response):
        key = (response["client"], response["id"])
        queue = self.expected.get(key)
        if not queue:
            self.fail(f"unexpected result {response}")
        lba, old, changed, new = queue.popleft()
        kind = self.kinds[key].popleft()
        self.response_events = {
            "relocation": int(kind == CAS and changed and key[0] == CLIENT_ALLOC),
            "cas_failed": int(kind == CAS and not changed),
            "poisoned": int(changed and bool(new & POISON) and not old & POISON),
        }
        self.results.append((key, lba, response["previous"], response["changed"]))
        if response["previous"] != old or response["changed"] != int(changed):
            self.fail(f"lba {lba:#x}: result {response}, expected previous {old:#x} changed {int(changed)}")
        if changed:
            seq = response["seq"]
            if lba in self.last_seq_of and seq <= self.last_seq_of[lba]:
                self.fail(f"lba {lba:#x}: sequence {seq} after {self.last_seq_of[lba]}")
            self.last_seq_of[lba] = seq
            self.responses[seq] = (lba, old, new)
            self.match(seq)
        self.counts["responses"] += 1

    def check_record(self, record):
        if record["control"]:
            self.fail("control bit set in a map record")
        if record["seq"] != self.next_seq:
            self.fail(f"record sequence {record['seq']}, expected {self.next_seq}")
        self.next_seq = (self.next_seq + 1) & 0xFFFFFFFF
        self.records[record["seq"]] = (record["lba"], record["previous"], record["new"])
        if mapped(record["previous"]) or mapped(record["new"]):
            self.unmatched_ops.append(record)
        self.counts["records"] += 1
        self.match(record["seq"])
        self.pair_valid_ops()

    def check_valid_op(self, operation):
        self.unmatched_valid_ops.append(operation)
        self.pair_valid_ops()

    def pair_valid_ops(self):
        while self.unmatched_ops and self.unmatched_valid_ops:
            self.compare_valid_op(self.unmatched_ops.popleft(), self.unmatched_valid_ops.popleft())

    def compare_valid_op(self, record, operation):
        expected = {
            "clear": int(mapped(record["previous"])),
            "clear_ppa": record["previous"] & PPA_MASK,
            "set": int(mapped(record["new"])),
            "set_ppa": record["new"] & PPA_MASK,
        }
        for field in ("clear", "set"):
            if operation[field] != expected[field]:
                self.fail(f"valid op {operation} for record {record}")
        if operation["clear"] and operation["clear_ppa"] != expected["clear_ppa"]:
            self.fail(f"valid op {operation} for record {record}")
        if operation["set"] and operation["set_ppa"] != expected["set_ppa"]:
            self.fail(f"valid op {operation} for record {record}")

    def match(self, seq):
        if seq in self.records and seq in self.responses:
            if self.records.pop(seq) != self.responses.pop(seq):
                self.fail(f"record {seq} is not the change its result reported")

    def check_matched(self):
        if self.records or self.responses:
            self.fail(f"records without results {sorted(self.records)[:4]} or results without "
                      f"records {sorted(self.responses)[:4]}")
        if self.unmatched_ops or self.unmatched_valid_ops:
            self.fail("records and valid-tracker operations do not pair up")

    # statistics
    def clear_stat_due(self):
        self.accepted_before = 0
        self.error_beats_before = 0
        self.double_before = 0

    def check_stats(self):
        """Statistics outputs: a hit or a miss the cycle after each acceptance, compare-and-swap
        and poison counts with the result of their operation, four poisoned entries the cycle
        after each failing fill beat, and one more only after a double-bit error."""
        dut = self.dut
        hit, miss = int(dut.stat_hit.value), int(dut.stat_miss.value)
        if hit + miss != self.accepted_before:
            self.fail(f"cycle {self.cycle}: hit {hit} miss {miss} after {self.accepted_before} accepts")
        events = self.response_events or {"relocation": 0, "cas_failed": 0, "poisoned": 0}
        self.response_events = None
        for name, port in (("relocation", dut.stat_relocation), ("cas_failed", dut.stat_cas_failed)):
            if int(port.value) != events[name]:
                self.fail(f"cycle {self.cycle}: {name} is {int(port.value)}, expected {events[name]}")
        poisoned = int(dut.stat_poisoned.value)
        extra = poisoned - events["poisoned"] - 4 * self.error_beats_before
        if extra not in ((0, 1) if self.double_before else (0,)):
            self.fail(f"cycle {self.cycle}: {poisoned} entries poisoned, expected "
                      f"{events['poisoned']} from results and {4 * self.error_beats_before} from fills")
        self.stats["hits"] += hit
        self.stats["misses"] += miss
        self.stats["relocations"] += events["relocation"]
        self.stats["cas_failed"] += events["cas_failed"]
        self.stats["poisoned"] += poisoned
        self.stats["ecc_poisoned"] += extra

    # per-cycle driver and monitor
    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset or int(dut.rst_n.value) == 0:
                self.clear_stat_due()
                self.response_events = None
                continue
            bits = 0
            valid = 0
            for client in range(CLIENTS):
                if self.current[client] is None and self.queues[client]:
                    self.current[client] = self.queues[client].popleft()
                if self.current[client] is not None:
                    valid |= 1 << client
                    bits |= self.current[client].bits() << (REQ_BITS * client)
            dut.req.value = bits
            dut.req_valid.value = valid
            dut.record_ready.value = int(self.rng.random() < self.record_ready)
            dut.valid_op_ready.value = int(self.rng.random() < self.valid_op_ready)

            await FallingEdge(dut.clk)
            await ReadOnly()
            ready = int(dut.req_ready.value)
            if int(dut.accept_valid.value):
                self.accept(int(dut.accept_client.value))
            if int(dut.reject_valid.value):
                self.counts["rejects"] += 1
            if int(dut.u_cache.squash.value):
                self.counts["squashes"] += 1
            for client in range(CLIENTS):
                if (ready >> client) & 1 and (valid >> client) & 1:
                    self.taken[client].append(self.current[client])
                    self.current[client] = None
                if len(self.taken[client]) > ARBITER_DEPTH:
                    self.fail(f"arbiter holds {len(self.taken[client])} requests of client {client}")
            if int(dut.resp_valid.value):
                self.check_response(unpack_response(int(dut.resp.value)))
            if int(dut.record_valid.value) and int(dut.record_ready.value):
                self.check_record(unpack_record(int(dut.record.value)))
            if int(dut.valid_op_valid.value) and int(dut.valid_op_ready.value):
                self.check_valid_op(unpack_valid_op(int(dut.valid_op.value)))
            for name in ("writeback_fail", "ecc_corrected", "ecc_double", "clean_done"):
                if int(getattr(dut, name).value):
                    self.counts[name] += 1
            if int(dut.design_rst_n.value):
                self.check_stats()
            self.accepted_before = int(dut.accept_valid.value)
            self.error_beats_before = int(dut.axi_rvalid.value and dut.axi_rready.value
                                          and int(dut.axi_rresp.value) != 0)
            self.double_before = int(dut.ecc_double.value)
            if self.dram.failures:
                self.fail(self.dram.failures[0])

    # clean and DRAM check
    async def clean(self, limit=100000):
        dut = self.dut
        before = self.counts["clean_done"]
        await RisingEdge(dut.clk)
        dut.clean_start.value = 1
        await RisingEdge(dut.clk)
        dut.clean_start.value = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if self.counts["clean_done"] > before:
                await self.wait_idle()
                return
        self.fail("clean did not finish")

    def check_dram(self, lbas=None):
        bad = []
        for lba in sorted(self.ref if lbas is None else lbas):
            if self.dram.entry(lba) != self.ref.get(lba, 0):
                bad.append((lba, self.dram.entry(lba), self.ref.get(lba, 0)))
        if bad:
            self.fail(f"{len(bad)} DRAM entries differ from the reference after clean, first {bad[:3]}")

    # random operations on a set of lines
    def random_op(self, client, lines, kinds=(LOOKUP, UPDATE, CAS, TRIM)):
        rng = self.rng
        line = rng.choice(lines)
        offset = rng.randrange(LINE_ENTRIES)
        lba = lba_of(line, offset)
        op = rng.choice(kinds)
        desired = rng.randrange(1, 1 << 31)
        if op == CAS:
            expected = self.ref.get(lba, 0) if rng.random() < 0.5 else rng.randrange(1 << 31)
            return self.issue(client, CAS, lba, expected=expected, desired=desired)
        if op == TRIM:
            last = min(LINE_ENTRIES - 1, offset + rng.randrange(4))
            return self.issue(client, TRIM, lba, last=last)
        return self.issue(client, op, lba, desired=desired)

    # RAM model access for error injection
    def tag_word(self, set_index):
        return int(self.dut.u_cache.u_tags.g_flops.mem[set_index].value)

    def way_of(self, line):
        word = self.tag_word(set_of(line << 4))
        for way in range(WAYS):
            field = (word >> (21 * way)) & ((1 << 21) - 1)
            if (field >> 1) & 1 and (field >> 2) == (line >> 8):
                return way, bool(field & 1)
        return None, None

    def flip_data(self, lba, bits):
        way, _ = self.way_of(line_of(lba))
        if way is None:
            self.fail(f"line of lba {lba:#x} is not in the cache")
        cell = self.dut.u_cache.g_data[lba & 15].u_ram.g_flops.mem[(way << 8) | set_of(lba)]
        value = int(cell.value)
        for bit in bits:
            value ^= 1 << bit
        cell.value = value
