import itertools
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from tb.runner import run_unit

PORTS = 8
# the GC engine and allocator ports (6 and 7) only read
WRITE_PORTS = 6
CMD_W = 47
WBEAT_W = 145


def cmd(tag, addr, length):
    return (tag << 42) | (addr << 8) | length


def wbeat(data, last):
    return (data << 17) | (0xFFFF << 1) | last


def expected_id(port, tag):
    return tag if port == 0 else 0x20 | ((port - 1) << 2) | tag


def random_tag(port):
    return random.randrange(32) if port == 0 else random.randrange(4)


class Bench:
    def __init__(self, dut, ram=True):
        self.dut = dut
        self.ram = None
        if ram:
            self.ram = AxiRam(
                AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, reset_active_level=False, mem=SparseMemory(2**34)
            )
            self.ram.write_if.log.setLevel("WARNING")
            self.ram.read_if.log.setLevel("WARNING")
        self.ar = [deque() for _ in range(PORTS)]
        self.aw = [deque() for _ in range(WRITE_PORTS)]
        self.w = [deque() for _ in range(WRITE_PORTS)]
        self.r_seen = [[] for _ in range(PORTS)]
        self.b_seen = [[] for _ in range(WRITE_PORTS)]
        self.ar_ids = []
        self.aw_ids = []
        self.errors = {False: [], True: []}
        self.response_ready = 0.7

    def latency(self, busy):
        def pauses():
            while True:
                yield random.random() < busy

        for channel in (
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
        ):
            channel.set_pause_generator(pauses())

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("ar_valid", "aw_valid", "w_valid", "r_ready", "b_ready", "ar", "aw", "w"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("ar_ready", "aw_ready", "w_ready", "r_valid", "b_valid", "axi_rready", "axi_bready"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            vectors = {}
            for name, queues, width in (("ar", self.ar, CMD_W), ("aw", self.aw, CMD_W), ("w", self.w, WBEAT_W)):
                valid = 0
                vector = 0
                for port in range(len(queues)):
                    if queues[port]:
                        valid |= 1 << port
                        vector |= queues[port][0] << (port * width)
                getattr(dut, f"{name}_valid").value = valid
                getattr(dut, name).value = vector
                vectors[name] = valid
            dut.r_ready.value = sum(1 << p for p in range(PORTS) if random.random() < self.response_ready)
            dut.b_ready.value = sum(1 << p for p in range(WRITE_PORTS) if random.random() < self.response_ready)

            await ReadOnly()
            taken = {name: int(getattr(dut, f"{name}_ready").value) for name in ("ar", "aw", "w")}
            for name in taken:
                assert taken[name] & ~vectors[name] == 0, f"{name} ready with no request"
            r_valid = int(dut.r_valid.value) & int(dut.r_ready.value)
            b_valid = int(dut.b_valid.value) & int(dut.b_ready.value)
            assert r_valid & (r_valid - 1) == 0 and b_valid & (b_valid - 1) == 0
            if r_valid:
                value = int(dut.r.value)
                self.r_seen[r_valid.bit_length() - 1].append(
                    (value >> 131, (value >> 3) & ((1 << 128) - 1), (value >> 1) & 3, value & 1)
                )
            if b_valid:
                value = int(dut.b.value)
                self.b_seen[b_valid.bit_length() - 1].append((value >> 2, value & 3))
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                self.ar_ids.append((int(dut.axi_arid.value), int(dut.axi_araddr.value)))
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.aw_ids.append((int(dut.axi_awid.value), int(dut.axi_awaddr.value)))
            for write, prefix in ((False, "read_error"), (True, "write_error")):
                if int(getattr(dut, f"{prefix}_valid").value):
                    self.errors[write].append(
                        (
                            int(getattr(dut, f"{prefix}_write").value),
                            int(getattr(dut, f"{prefix}_id").value),
                            int(getattr(dut, f"{prefix}_addr").value),
                        )
                    )

            await RisingEdge(dut.clk)
            for name, queues in (("ar", self.ar), ("aw", self.aw), ("w", self.w)):
                for port in range(len(queues)):
                    if (taken[name] >> port) & 1:
                        queues[port].popleft()

    async def wait_for(self, condition, limit=20000):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError("DRAM port traffic did not complete")


class Interconnect:
    """Pin-level AXI slave that holds responses back, interleaves read beats of different ids and
    reorders responses across ids, keeping order within an id, with random error responses."""

    def __init__(self, dut, error_rate=0.3, answer_rate=0.25):
        self.dut = dut
        self.error_rate = error_rate
        self.answer_rate = answer_rate
        self.reads = {}
        self.writes = {}
        self.write_order = deque()
        self.read_beat = None
        self.write_answer = None
        self.expected = {False: [], True: []}
        self.read_bursts = 0
        self.write_bursts = 0
        self.peak_same_id = 0
        self.data_beats = 0
        self.data_lengths = []
        for name in ("axi_arready", "axi_awready", "axi_wready", "axi_rvalid", "axi_bvalid"):
            getattr(dut, name).value = 0

    def outstanding(self):
        return sum(len(queue) for queue in self.reads.values()) + sum(len(queue) for queue in self.writes.values())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.axi_arready.value = int(random.random() < 0.8)
            dut.axi_awready.value = int(random.random() < 0.8)
            dut.axi_wready.value = int(random.random() < 0.8)

            # a read beat of any id with a burst outstanding
            if self.read_beat is None:
                ready = [axi_id for axi_id, queue in self.reads.items() if queue]
                if ready and random.random() < self.answer_rate:
                    axi_id = random.choice(ready)
                    burst = self.reads[axi_id][0]
                    resp = 2 if random.random() < self.error_rate else 0
                    self.read_beat = (axi_id, burst, resp, burst["sent"] == burst["len"])
            if self.read_beat is not None:
                axi_id, burst, resp, last = self.read_beat
                dut.axi_rid.value = axi_id
                dut.axi_rresp.value = resp
                dut.axi_rlast.value = int(last)
                dut.axi_rdata.value = burst["addr"] + burst["sent"]
            dut.axi_rvalid.value = int(self.read_beat is not None)

            # a write response for any id whose oldest burst has all its data
            if self.write_answer is None:
                ready = [
                    axi_id
                    for axi_id, queue in self.writes.items()
                    if queue and len(self.data_lengths) > queue[0]["order"]
                ]
                if ready and random.random() < self.answer_rate:
                    axi_id = random.choice(ready)
                    resp = random.choice((2, 3)) if random.random() < self.error_rate else 0
                    self.write_answer = (axi_id, self.writes[axi_id][0], resp)
            if self.write_answer is not None:
                axi_id, _, resp = self.write_answer
                dut.axi_bid.value = axi_id
                dut.axi_bresp.value = resp
            dut.axi_bvalid.value = int(self.write_answer is not None)

            await ReadOnly()
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                axi_id = int(dut.axi_arid.value)
                burst = {"addr": int(dut.axi_araddr.value), "len": int(dut.axi_arlen.value), "sent": 0}
                self.reads.setdefault(axi_id, deque()).append(burst)
                self.read_bursts += 1
                self.peak_same_id = max(self.peak_same_id, len(self.reads[axi_id]))
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                axi_id = int(dut.axi_awid.value)
                burst = {"addr": int(dut.axi_awaddr.value), "len": int(dut.axi_awlen.value), "order": self.write_bursts}
                self.writes.setdefault(axi_id, deque()).append(burst)
                self.write_order.append(burst)
                self.write_bursts += 1
                self.peak_same_id = max(self.peak_same_id, len(self.writes[axi_id]))
            # the port may send a burst's data before its address
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                self.data_beats += 1
                if int(dut.axi_wlast.value):
                    self.data_lengths.append(self.data_beats)
                    self.data_beats = 0
            while self.write_order and len(self.data_lengths) > self.write_order[0]["order"]:
                burst = self.write_order.popleft()
                beats = self.data_lengths[burst["order"]]
                assert beats == burst["len"] + 1, f"write of {burst['addr']:#x} carried {beats} beats"
            if self.read_beat is not None and int(dut.axi_rready.value):
                axi_id, burst, resp, last = self.read_beat
                if resp:
                    self.expected[False].append((0, axi_id, burst["addr"]))
                burst["sent"] += 1
                if last:
                    self.reads[axi_id].popleft()
                self.read_beat = None
            if self.write_answer is not None and int(dut.axi_bready.value):
                axi_id, burst, resp = self.write_answer
                if resp:
                    self.expected[True].append((1, axi_id, burst["addr"]))
                self.writes[axi_id].popleft()
                self.write_answer = None


async def start(dut, seed, busy=0.3, ram=True):
    random.seed(seed)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, ram)
    await bench.reset()
    if ram:
        bench.latency(busy)
    cocotb.start_soon(bench.drive())
    return bench


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reads_routed_by_id(dut):
    bench = await start(dut, 1)
    expected = [[] for _ in range(PORTS)]
    requests = {}
    for number in range(24):
        for port in range(PORTS):
            tag = random_tag(port)
            length = random.choice((0, 3)) if port == 0 else random.choice((0, 1))
            addr = (port << 24) | (number << 8)
            beats = [random.getrandbits(128) for _ in range(length + 1)]
            for index, data in enumerate(beats):
                bench.ram.write(addr + 16 * index, data.to_bytes(16, "little"))
                expected[port].append((tag, data, 0, int(index == length)))
            requests[addr] = expected_id(port, tag)
            bench.ar[port].append(cmd(tag, addr, length))
    total = sum(len(items) for items in expected)
    await bench.wait_for(lambda: sum(len(items) for items in bench.r_seen) == total)
    for port in range(PORTS):
        assert bench.r_seen[port] == expected[port], f"read data of port {port} misrouted or reordered"
    assert bench.errors == {False: [], True: []}, f"error reports with no error response: {bench.errors}"
    for axi_id, addr in bench.ar_ids:
        assert axi_id == requests[addr], f"read of {addr:#x} carried id {axi_id:#x}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def writes_follow_their_address(dut):
    bench = await start(dut, 2)
    expected = {}
    responses = [[] for _ in range(WRITE_PORTS)]
    requests = {}
    for number in range(16):
        for port in random.sample(range(WRITE_PORTS), WRITE_PORTS):
            tag = random_tag(port)
            length = random.randrange(4)
            addr = 0x1000_0000 | (port << 20) | (number << 8)
            for index in range(length + 1):
                data = random.getrandbits(128)
                expected[addr + 16 * index] = data
                bench.w[port].append(wbeat(data, int(index == length)))
            bench.aw[port].append(cmd(tag, addr, length))
            responses[port].append((tag, 0))
            requests[addr] = expected_id(port, tag)
    total = sum(len(items) for items in responses)
    await bench.wait_for(lambda: sum(len(items) for items in bench.b_seen) == total)
    for port in range(WRITE_PORTS):
        assert bench.b_seen[port] == responses[port], f"write responses of port {port}"
    assert bench.errors == {False: [], True: []}, f"error reports with no error response: {bench.errors}"
    for addr, data in expected.items():
        value = int.from_bytes(bench.ram.read(addr, 16), "little")
        assert value == data, f"DRAM word {addr:#x} holds {value:#x}, expected {data:#x}"
    for axi_id, addr in bench.aw_ids:
        assert axi_id == requests[addr], f"write of {addr:#x} carried id {axi_id:#x}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def round_robin_reads(dut):
    bench = await start(dut, 3, busy=0.0)
    bench.response_ready = 1.0
    for number in range(12):
        for port in range(PORTS):
            bench.ar[port].append(cmd(0, (port << 24) | (number << 4), 0))
    await bench.wait_for(lambda: len(bench.ar_ids) == 12 * PORTS)
    order = [addr >> 24 for _, addr in bench.ar_ids]
    for start_at in range(0, len(order) - PORTS + 1):
        window = order[start_at : start_at + PORTS]
        assert sorted(window) == list(range(PORTS)), f"grants {window} are not round robin"
    await ClockCycles(dut.clk, 50)


AXI_VALIDS = ("axi_arvalid", "axi_awvalid", "axi_wvalid")
RESET_LOW = AXI_VALIDS + ("axi_rready", "axi_bready", "ar_ready", "aw_ready", "w_ready", "r_valid", "b_valid")


def check_quiet(dut, when):
    for name in RESET_LOW:
        assert int(getattr(dut, name).value) == 0, f"{name} high {when}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = await start(dut, 4)
    bench.response_ready = 1.0

    # requests held on every AXI channel by a stalled interconnect
    for channel in (bench.ram.read_if.ar_channel, bench.ram.write_if.aw_channel, bench.ram.write_if.w_channel):
        channel.set_pause_generator(itertools.repeat(True))
    bench.ar[0].append(cmd(5, 0x4000, 0))
    bench.aw[3].append(cmd(1, 0x8000, 0))
    bench.w[3].append(wbeat(0x1234, 1))
    await bench.wait_for(lambda: all(int(getattr(dut, name).value) for name in AXI_VALIDS), limit=100)

    # every output low from the first cycle of reset on
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    check_quiet(dut, "in the first cycle of reset")
    for cycle in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        check_quiet(dut, f"after reset edge {cycle + 1}")
        await FallingEdge(dut.clk)
        await ReadOnly()
        check_quiet(dut, f"in reset cycle {cycle + 2}")
        for queues in (bench.ar, bench.aw, bench.w):
            for queue in queues:
                queue.clear()

    # a read and a write presented in the first cycle after reset
    await RisingEdge(dut.clk)
    bench.latency(0.0)
    read_data = random.getrandbits(128)
    write_data = random.getrandbits(128)
    bench.ram.write(0x2_0000, read_data.to_bytes(16, "little"))
    bench.ar[2].append(cmd(3, 0x2_0000, 0))
    bench.aw[5].append(cmd(2, 0x3_0000, 0))
    bench.w[5].append(wbeat(write_data, 1))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.ar_ready.value) == 1 << 2, "read not taken in the first cycle after reset"
    assert int(dut.aw_ready.value) == 1 << 5, "write not taken in the first cycle after reset"
    assert int(dut.axi_rready.value) and int(dut.axi_bready.value), "response ready low after reset"

    await bench.wait_for(lambda: bench.r_seen[2] and bench.b_seen[5], limit=200)
    await ClockCycles(dut.clk, 20)
    assert bench.r_seen[2] == [(3, read_data, 0, 1)], f"read after reset returned {bench.r_seen[2]}"
    assert bench.b_seen[5] == [(2, 0)], f"write after reset answered {bench.b_seen[5]}"
    value = int.from_bytes(bench.ram.read(0x3_0000, 16), "little")
    assert value == write_data, f"DRAM word after reset holds {value:#x}, expected {write_data:#x}"
    assert bench.ram.read(0x8000, 16) == bytes(16), "a write abandoned in reset reached DRAM"
    others = [port for port in range(PORTS) if port != 2 and bench.r_seen[port]]
    others += [port for port in range(WRITE_PORTS) if port != 5 and bench.b_seen[port]]
    assert not others, f"responses for requests abandoned in reset on ports {others}"
    assert [addr for _, addr in bench.ar_ids] == [0x2_0000], f"AXI reads {bench.ar_ids}"
    assert [addr for _, addr in bench.aw_ids] == [0x3_0000], f"AXI writes {bench.aw_ids}"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def error_responses_reported(dut):
    """Every error beat and write response gives one report with its id and the address of its
    burst, in the order the responses reach their clients, while bursts of one id are outstanding
    together and responses of different ids overtake each other."""
    slave = Interconnect(dut)
    bench = await start(dut, 5, ram=False)
    cocotb.start_soon(slave.run())
    expected_reads = 0
    expected_writes = 0
    for number in range(40):
        for port in range(PORTS):
            # few tags, so that several bursts share an id
            tag = random.randrange(2)
            bench.ar[port].append(cmd(tag, (port << 28) | (number << 12) | (random.randrange(16) << 4), random.choice((0, 1, 3))))
            expected_reads += 1
            if port < WRITE_PORTS:
                length = random.choice((0, 1, 3))
                bench.aw[port].append(cmd(tag, (1 << 33) | (port << 28) | (number << 12) | (random.randrange(16) << 4), length))
                for index in range(length + 1):
                    bench.w[port].append(wbeat(random.getrandbits(128), int(index == length)))
                expected_writes += 1
    peak = 0
    for _ in range(60000):
        await RisingEdge(dut.clk)
        peak = max(peak, slave.outstanding())
        done = slave.read_bursts == expected_reads and slave.write_bursts == expected_writes and not slave.outstanding()
        if done:
            break
    assert done, f"{slave.read_bursts} reads and {slave.write_bursts} writes issued, {slave.outstanding()} outstanding"
    await ClockCycles(dut.clk, 4)
    dut._log.info("peak outstanding %d, error reads %d, error writes %d", peak, len(slave.expected[False]), len(slave.expected[True]))
    assert slave.peak_same_id >= 2, "no two bursts of one id were outstanding together"
    for write in (False, True):
        kind = "write" if write else "read"
        assert slave.expected[write], f"no {kind} error was injected"
        assert bench.errors[write] == slave.expected[write], (
            f"{kind} error reports {[(hex(i), hex(a)) for _, i, a in bench.errors[write][:6]]}..., "
            f"expected {[(hex(i), hex(a)) for _, i, a in slave.expected[write][:6]]}..."
        )


SHELL = Path(__file__).with_name("tb_dram_port.sv")


def test_dram_port():
    run_unit("tb_dram_port", "test_dram_port", "unit_port/dram_port", ["port.f"], [SHELL], seed=3, expected=5)


def test_dram_port_small_tables():
    parameters = {"READS_TRACKED": 4, "WRITES_TRACKED": 3}
    run_unit("tb_dram_port", "test_dram_port", "unit_port/dram_port_small", ["port.f"], [SHELL], parameters, seed=3,
             expected=5)
