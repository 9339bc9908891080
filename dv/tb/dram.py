import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBurstType, AxiBus, AxiResp
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.sparse_memory import SparseMemory

ADDRESS_SPACE = 1 << 34
BEAT_BYTES = 16
BEAT_SIZE = 4

# AXI ID {1, client} of the GC engine's reads (DRAM client 5) and of the mount sequencer (client 4)
GC_READ_ID_PREFIX = 0b1101
MOUNT_ID_PREFIX = 0b1100


class DramError(AssertionError):
    pass


@dataclass
class ErrorRule:
    write: bool
    low: int
    high: int
    resp: int
    count: int
    beats: int | None = None
    noise: bool = False


@dataclass
class ReadBurst:
    arid: int
    address: int
    beats: int
    due: int


class DramModel:
    """AXI4 DRAM on a SparseMemory with a pipelined read latency and injected error responses.

    Built on cocotbext-axi's channel sinks and sources, because the stock slave serves one burst at a
    time and cannot overlap a fixed latency across outstanding reads.
    """

    def __init__(self, dut, clock, reset, prefix="axi", read_latency=20, write_latency=4, outstanding=64, rng=None):
        bus = AxiBus.from_prefix(dut, prefix)
        self.clock = clock
        self.mem = SparseMemory(ADDRESS_SPACE)
        self.rng = rng or random.Random(2)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        for channel in (self.aw, self.w, self.ar):
            channel.queue_occupancy_limit = outstanding
        self.b.queue_occupancy_limit = outstanding
        self.r.queue_occupancy_limit = 4
        self.rules = []
        self.errors = []
        self.error_log = []
        self.pending_writes = deque()
        self.read_queue = deque()
        self.period_ns = 3
        self.arrived = Event()
        self.reads = 0
        self.writes = 0
        self.read_beats = 0
        self.write_beats = 0
        self.tasks = []
        self.epoch = 0
        self.error_listeners = []
        self.write_listeners = []
        self.read_listeners = []
        # write_hold(address, beats) gives extra cycles before a write's response
        self.write_hold = None
        self.response_due = {}

    def fail(self, message):
        self.errors.append(message)
        raise DramError(message)

    # direct access
    def read(self, address, length):
        return self.mem.read(address, length)

    def write(self, address, data):
        self.mem.write(address, bytes(data))

    def read_word(self, address, width=16):
        return int.from_bytes(self.mem.read(address, width), "little")

    def write_word(self, address, value, width=16):
        self.mem.write(address, int(value).to_bytes(width, "little"))

    def clear(self):
        self.mem = SparseMemory(ADDRESS_SPACE)

    # injection
    def inject_error(self, write, low, high, resp=AxiResp.SLVERR, count=1, beats=None, noise=False):
        """The next count bursts touching [low, high) get resp on every beat (reads) or the response (writes).

        beats, a mask of beat numbers within the burst, limits a read error to those beats. With noise
        the failing read beats carry random data instead of the memory's.
        """
        if write and (beats is not None or noise):
            raise ValueError("a write burst has one response and no read data, so a beat mask and noise apply to reads only")
        self.rules.append(ErrorRule(write, low, high, int(resp), count, beats, noise))

    def _error_for(self, write, low, high):
        return self._rule_for(write, low, high)[0]

    def _rule_for(self, write, low, high):
        for rule in self.rules:
            if rule.write == write and rule.count and rule.low < high and low < rule.high:
                rule.count -= 1
                return rule.resp, rule.beats, rule.noise
        return int(AxiResp.OKAY), None, False

    def set_backpressure(self, ready_probability, valid_probability):
        def gate(probability):
            while True:
                yield self.rng.random() >= probability

        # clearing a pause generator leaves the channel's last pause value in place
        for channel in (self.aw, self.w, self.ar):
            if ready_probability >= 1.0:
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(gate(ready_probability))
        for channel in (self.b, self.r):
            if valid_probability >= 1.0:
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(gate(valid_probability))

    # processes
    def start(self):
        self.tasks = [
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._serve_reads()),
            cocotb.start_soon(self._serve_writes()),
        ]

    def busy(self):
        """A read or write burst has been taken and its last response has not yet been sent."""
        return bool(self.read_queue or self.pending_writes or self.r.count() or self.b.count() or self.ar.count() or self.aw.count())

    def describe_open(self):
        return (
            f"{len(self.read_queue)} reads waiting, {self.r.count()} read beats queued, "
            f"{len(self.pending_writes)} writes without a response, {self.b.count()} responses queued, "
            f"{self.ar.count()} AR and {self.aw.count()} AW taken"
        )

    def reset(self):
        """The interconnect resets with the block and abandons every outstanding transaction."""
        for task in self.tasks:
            task.cancel()
        self.epoch += 1
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.clear()
        self.read_queue.clear()
        self.pending_writes.clear()
        self.response_due.clear()
        self.start()

    @property
    def cycle(self):
        return int(get_sim_time(unit="ns")) // self.period_ns

    def _check_burst(self, kind, address, length, size, burst):
        beats = length + 1
        if burst != AxiBurstType.INCR:
            self.fail(f"{kind} burst at {address:#x} is not INCR")
        if size != BEAT_SIZE:
            self.fail(f"{kind} burst at {address:#x} has size {size}, not 16-byte beats")
        if address % BEAT_BYTES:
            self.fail(f"{kind} burst at {address:#x} does not start on a 16-byte boundary")
        if (address & 0xFFF) + beats * BEAT_BYTES > 0x1000:
            self.fail(f"{kind} burst at {address:#x} of {beats} beats crosses a 4 KiB boundary")
        return beats

    async def _accept_reads(self):
        while True:
            ar = await self.ar.recv()
            address = int(ar.araddr)
            beats = self._check_burst("read", address, int(ar.arlen), int(ar.arsize), int(ar.arburst))
            end = address + beats * BEAT_BYTES
            # The GC engine reads victim bitmaps straight from DRAM and may meet a bitmap write in
            # flight (design specification, Victim walk), so its reads may see either word.
            racing_allowed = int(ar.arid) >> 2 == GC_READ_ID_PREFIX
            for write_low, write_high, write_id in self.pending_writes:
                if write_low < end and address < write_high and not racing_allowed:
                    self.fail(
                        f"read at {address:#x} id {int(ar.arid):#x} overlaps a write at {write_low:#x} "
                        f"id {write_id:#x} that has not had its response"
                    )
            self.reads += 1
            for listener in self.read_listeners:
                listener(address, beats, int(ar.arid))
            self.read_queue.append(ReadBurst(int(ar.arid), address, beats, self.cycle + self.read_latency))
            self.arrived.set()

    async def _serve_reads(self):
        while True:
            if not self.read_queue:
                self.arrived.clear()
                await self.arrived.wait()
                continue
            wait = self.read_queue[0].due - self.cycle
            if wait > 0:
                await ClockCycles(self.clock, wait)
                continue
            burst = self.read_queue.popleft()
            resp, mask, noise = self._rule_for(False, burst.address, burst.address + burst.beats * BEAT_BYTES)
            failing = []
            if resp != AxiResp.OKAY:
                failing = [beat for beat in range(burst.beats) if mask is None or mask >> beat & 1]
            spans = [(burst.address, burst.beats)] if mask is None else [(burst.address + BEAT_BYTES * beat, 1) for beat in failing]
            for address, beats in spans if failing else ():
                self.error_log.append(("read", address, beats, burst.arid, resp))
                for listener in self.error_listeners:
                    listener(False, address, beats, burst.arid)
            for beat in range(burst.beats):
                r = self.r._transaction_obj()
                r.rid = burst.arid
                r.rresp = resp if beat in failing else int(AxiResp.OKAY)
                r.rlast = int(beat == burst.beats - 1)
                if noise and beat in failing:
                    r.rdata = self.rng.getrandbits(8 * BEAT_BYTES)
                else:
                    r.rdata = self.read_word(burst.address + BEAT_BYTES * beat)
                self.read_beats += 1
                await self.r.send(r)

    async def _serve_writes(self):
        while True:
            aw = await self.aw.recv()
            address = int(aw.awaddr)
            beats = self._check_burst("write", address, int(aw.awlen), int(aw.awsize), int(aw.awburst))
            entry = (address, address + beats * BEAT_BYTES, int(aw.awid))
            self.pending_writes.append(entry)
            resp = self._error_for(True, address, address + beats * BEAT_BYTES)
            for beat in range(beats):
                w = await self.w.recv()
                if int(w.wstrb) != 0xFFFF:
                    self.fail(f"write beat at {address + BEAT_BYTES * beat:#x} has strobes {int(w.wstrb):#06x}")
                if int(w.wlast) != int(beat == beats - 1):
                    self.fail(f"write burst at {address:#x}: wlast on beat {beat} of {beats}")
                if resp == AxiResp.OKAY:
                    self.write_word(address + BEAT_BYTES * beat, int(w.wdata))
                self.write_beats += 1
            self.writes += 1
            for listener in self.write_listeners:
                listener(address, beats)
            if resp != AxiResp.OKAY:
                self.error_log.append(("write", address, beats, int(aw.awid), resp))
                for listener in self.error_listeners:
                    listener(True, address, beats, int(aw.awid))
            extra = self.write_hold(address, beats) if self.write_hold is not None else 0
            cocotb.start_soon(self._respond(entry, resp, self.epoch, extra))

    async def _respond(self, entry, resp, epoch, extra=0):
        write_id = entry[2]
        if extra or write_id in self.response_due:
            # a held response also holds every later response of its ID, which must keep their order
            due = max(self.cycle + self.write_latency + extra, self.response_due.get(write_id, 0) + 1)
            self.response_due[write_id] = due
            while self.cycle < due:
                await RisingEdge(self.clock)
            if self.response_due.get(write_id) == due:
                del self.response_due[write_id]
        else:
            for _ in range(self.write_latency):
                await RisingEdge(self.clock)
        # a write taken before a reset gets no response after it
        if epoch != self.epoch:
            return
        b = self.b._transaction_obj()
        b.bid = entry[2]
        b.bresp = resp
        await self.b.send(b)
        if entry in self.pending_writes:
            self.pending_writes.remove(entry)
