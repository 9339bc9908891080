import logging
import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge

from .buffers import BufferManager
from .dram import DramModel
from .formats import (
    DIE_ERASE,
    DIE_OK,
    DIE_PROGRAM,
    DIE_READ,
    ENTRY_POISON,
    OOB_NONE,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    SOURCE_HANDLE,
    STATUS_OK,
    STATUS_UNWRITTEN,
    UNIT_ALLOC,
    UNIT_CKPT,
    UNIT_FRONTEND,
    UNIT_GC,
    UNIT_MOUNT,
    Ppa,
)
from .host import NvmeHost
from .model import Geometry, ReferenceModel, expected_mount_reads
from .nand import CHANNELS, SCALED, ChannelControllers, NandArray
from .regs import (
    CONTROL_CHECKPOINT,
    CONTROL_FORMAT,
    CONTROL_MOUNT,
    CONTROL_PRECLEARED,
    LAYOUT_REGISTERS,
    Registers,
    status_bit,
    stream_fields,
)
from .roots import newest_root, read_roots

CLOCK_NS = 3
MIB = 1 << 20
KIB = 1 << 10

SB_TABLE_COUNT_LOW = 20
SB_TABLE_COUNT_WIDTH = 22

SB_INFO_COUNT_WIDTH = 22
SB_INFO_STATE_LOW = 24
SB_INFO_PROTECTED = 27
SB_INFO_BUSY = 31
SB_INFO_POLLS = 64
SB_STATES = ["FREE", "OPEN", "CLOSED", "COLLECTING", "GATED", "CHECKPOINT", "ROOT", "QUARANTINE"]

BITMAP_QUIET = 2_000
# cycles with no GC, checkpoint or die command before the end reads, and the bound on that wait
QUIET_CYCLES = 4_096
QUIET_TIMEOUT = 200_000
# end read passes before a block whose GC keeps walking during them is reported
END_READ_PASSES = 3

EXCHANGE_INPUTS = (
    "i_cmd_valid",
    "i_cmd",
    "i_handle_valid",
    "i_handle",
    "i_result_ready",
    "i_cpl_ready",
    "i_buffer_ready",
    "i_die_ready",
    "i_die_idle",
    "i_status_valid",
    "i_status",
)

# hang watchdog
FULL_DIES_PER_CHANNEL = 64 // CHANNELS
FULL_DWL_SLOTS = 48
# offset of the failed mount pad list in the scratch region (interface specification, DRAM layout)
FAILED_PAD_LIST = 0x1F_7000


def progress_limit(timing, queue_limit):
    """Cycles that work may stay outstanding with no completion, die status or DRAM response.

    The slowest status is that of an erase queued behind a full die queue of erases, each
    suspended once by a priority read, after a program's slot transfers on a channel shared by
    four dies. With the channel model's queue of 4 commands per die this is 19,136 cycles at the
    scaled timings and 6,030,638 at the nominal ones.
    """
    longest = max(timing.erase, timing.program) + timing.suspend
    transfers = FULL_DIES_PER_CHANNEL * FULL_DWL_SLOTS * timing.transfer
    return (queue_limit + 1) * longest + transfers


# Mount bound per page and per record that the mount may read, on top of a case's own bound. The
# scan reads one summary slot at a time, twice, and the scan and replay spend a few DRAM round trips
# on each record, so a mount grows with the records since the last committed S0.
MOUNT_PAGE_CYCLES = 1_000
MOUNT_RECORD_CYCLES = 400


def round_up(value, unit):
    return -(-value // unit) * unit


@dataclass
class Layout:
    MAP_BASE: int
    BITMAP_BASE: int
    BAD_BLOCK_BASE: int
    READ_COUNT_BASE: int
    JOURNAL_BASE: int
    SORT_BASE: int
    SCRATCH_BASE: int
    SORT_SIZE: int


def plan_layout(geometry, sort_size=512):
    sizes = [
        ("MAP_BASE", round_up(4 * geometry.lbas, 4 * KIB)),
        ("BITMAP_BASE", geometry.sbs * 256 * KIB),
        ("BAD_BLOCK_BASE", round_up(geometry.sbs * 32, 4 * KIB)),
        ("READ_COUNT_BASE", round_up(geometry.sbs * 512, 4 * KIB)),
        ("JOURNAL_BASE", geometry.dies * geometry.planes * 288 * KIB),
        ("SORT_BASE", sort_size * 4 * KIB),
        ("SCRATCH_BASE", 2 * MIB),
    ]
    bases = {}
    address = MIB
    for name, size in sizes:
        bases[name] = address
        address = round_up(address + size + MIB, MIB)
    if address > 1 << 34:
        raise ValueError("DRAM layout does not fit 34-bit addresses")
    return Layout(SORT_SIZE=sort_size, **bases)


def geometry_from_environment():
    text = os.environ.get("DCF_GEOMETRY")
    if not text:
        raise RuntimeError("DCF_GEOMETRY is not set by the test runner")
    return Geometry(*[int(value) for value in text.split(",")])


class Environment:
    def __init__(self, dut, geometry=None, seed=None, timing=SCALED, read_latency=20):
        self.dut = dut
        self.geometry = geometry or geometry_from_environment()
        self.seed = int(os.environ.get("DCF_SEED", "1")) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.model = ReferenceModel(self.geometry)
        self.buffers = BufferManager()
        self.dram = DramModel(dut, dut.i_clk, dut.i_rst_n, read_latency=read_latency, rng=random.Random(self.seed + 1))
        self.nand = NandArray(self.geometry.dies, self.geometry.planes, self.geometry.sbs, self.geometry.wls)
        self.channels = ChannelControllers(self.geometry, self.nand, self.buffers, self.dram, timing, random.Random(self.seed + 2))
        self.host = NvmeHost(self.geometry, self.model, self.buffers, random.Random(self.seed + 3))
        self.regs = Registers(dut, dut.i_clk)
        self.layout = plan_layout(self.geometry)
        self.cycle = 0
        self.rst_driven = 0
        self.reset_edges = 0
        self.failure = None
        self.driven = {}
        self.exchange_driven = None
        self.handles = {}
        self.readers = {}
        self.clock_edge = RisingEdge(dut.i_clk)
        self.limit_settings = None
        self.limit = 0
        self.since_reset = {"reads": 0, "programs": 0, "erases": 0, "slots": 0}
        self.status_cycles = []
        self.format_cycle = 0
        self.format_bad = set()
        self.root_committed = False
        # superblocks that a case expects GC may quarantine
        self.quarantine_allowed = set()
        self.root_seq_seen = 0
        self.host_read_slots = {}
        self.learned = None
        self.last_bitmap_write = 0
        self.waiting = []
        self.quiet_cycles = 0
        self.powered_up = False
        self.first_cycle = None
        self.cuts = 0
        self.mount_reads = []
        self.mount_tallies = []
        self.nand.loss_listeners.append(self._media_loss)
        self.dram.error_listeners.append(self._dram_error)
        self.dram.write_listeners.append(self._dram_write)
        self.channels.listeners["command"].append(self._die_command)
        self.channels.listeners["status"].append(self._die_status)
        self.host.result_listeners.append(self._host_result)

    # hooks between models
    def _media_loss(self, ppa, data, oob_lba, sticky):
        if data is not None and data.tag is not None and oob_lba != OOB_NONE:
            self.model.media_loss(oob_lba, data.tag, sticky)

    def _dram_error(self, write, address, beats, axi_id):
        base = self.layout.MAP_BASE
        end = base + 4 * self.geometry.lbas
        if write or not base <= address < end:
            return
        first = (address - base) // 4
        self.model.dram_poison(range(first, first + 4 * beats))

    def _die_command(self, command, cycle):
        kind = {DIE_READ: "reads", DIE_PROGRAM: "programs", DIE_ERASE: "erases"}[command.kind]
        self.since_reset[kind] += 1
        if command.kind != DIE_PROGRAM:
            return
        if command.header["unit"] in (UNIT_ALLOC, UNIT_CKPT):
            self.since_reset["slots"] += len(command.beats)
        for beat in command.beats:
            if beat["source"] == SOURCE_HANDLE and command.header["unit"] == UNIT_ALLOC:
                self.model.relocation_copy(beat["handle"])
            if beat["source"] == SOURCE_HANDLE and beat["oob_lba"] != OOB_NONE:
                data = self.buffers.fetch(beat["handle"])
                self.model.observe_data_slot(beat["oob_lba"], data.tag, beat["oob_seq"])

    def _die_status(self, status, cycle):
        self.status_cycles.append((cycle, status))
        fields = status.fields
        if fields["unit"] == UNIT_FRONTEND and fields["result"] == DIE_OK and fields["handle"]:
            header = status.command.header
            ppa = Ppa(status.command.die, status.command.plane, header["block"], header["page"], fields["slot"])
            self.host_read_slots[fields["handle"]] = ppa
        if fields["unit"] == UNIT_GC and fields["result"] == DIE_OK and fields["handle"]:
            header = status.command.header
            ppa = Ppa(status.command.die, status.command.plane, header["block"], header["page"], fields["slot"])
            content = self.nand.slot(ppa)
            if content is not None and content[0] is not None and content[1] < self.geometry.lbas:
                self.model.relocation_read(content[1], content[0].tag, fields["handle"], cycle)

    def _host_result(self, command, result, cycle):
        ppa = self.host_read_slots.pop(result.handle, None) if result.status == STATUS_OK else None
        if self.learned is not None:
            self.learned[command.lba + result.offset] = (result.status, ppa, result.handle)

    def _dram_write(self, address, beats):
        base = self.layout.BITMAP_BASE
        if base <= address < base + self.geometry.sbs * 256 * KIB:
            self.last_bitmap_write = self.cycle

    # clock and per-cycle exchange
    async def start(self):
        self.drive("i_rst_n", 0)
        for name in ("i_cmd_valid", "i_handle_valid", "i_status_valid", "i_result_ready", "i_cpl_ready", "i_buffer_ready"):
            self.drive(name, 0)
        for name in ("i_cmd", "i_handle", "i_status", "i_die_ready", "i_die_idle", "i_pool_watch", "i_pool_reserve"):
            self.drive(name, 0)
        # A first edge at time 0 would come before the reset write is applied. The clock is written at
        # once, because a deposited clock takes effect only after the simulator has evaluated the
        # unchanged inputs once more, which doubled the evaluations.
        Clock(self.dut.i_clk, CLOCK_NS, unit="ns", set_action=Immediate).start(start_high=False)
        self.dram.start()
        cocotb.start_soon(self._run())

    def keep_log(self, path="progress.log"):
        """Copies the log to a file in the run directory, so that a long run can be followed."""
        handler = logging.FileHandler(path)
        handler.setFormatter(logging.Formatter("%(message)s"))
        self.log.addHandler(handler)

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.handle(name).value = value
            self.driven[name] = value
            self.exchange_driven = None

    def value(self, name):
        # Verilator holds two states only, so the bit string converts straight to an integer. Going
        # through the handle's value builds a Logic or LogicArray for every read, which took about a
        # fifth of the testbench's Python time.
        try:
            return int(self.readers[name](), 2)
        except KeyError:
            read = self.readers[name] = self.handle(name)._handle.get_signal_val_binstr
            return int(read(), 2)

    async def _run(self):
        while True:
            await self.clock_edge
            self.cycle += 1
            self.host.cycle = self.cycle
            try:
                self._exchange()
            except AssertionError as error:
                self.failure = error
                self.log.error(str(error))
                raise

    def _exchange(self):
        value = self.value
        host = self.host
        channels = self.channels

        # i_rst_n as sampled at this edge, whichever coroutine drives it next
        in_reset = value("i_rst_n") == 0
        channels.advance(self.cycle)
        if in_reset:
            self.reset_edges += 1
            self.quiet_cycles = 0
            # outputs at the first power-up edge still show the random initial state
            if self.powered_up or self.reset_edges > 1:
                self._check_reset_outputs()
        else:
            if self.reset_edges:
                self.first_cycle = self._first_cycle_ports()
            self.reset_edges = 0
            self.powered_up = True
            cpl_valid = value("o_cpl_valid")
            progress = bool(cpl_valid and host.cpl_ready)
            host.sample_completion(cpl_valid, value("o_cpl") if cpl_valid else 0)
            result_valid = value("o_result_valid")
            host.sample_result(result_valid, value("o_result") if result_valid else 0)
            buffer_valid = value("o_buffer_valid")
            host.sample_buffer(buffer_valid, value("o_buffer") if buffer_valid else 0)
            if channels.presenting is not None:
                status_ready = value("o_status_ready")
                progress = progress or bool(status_ready)
                channels.sample_status(status_ready)
            if value("o_die_valid"):
                channels.sample_beat(
                    1,
                    value("o_die_id"),
                    value("o_die_first"),
                    value("o_die_last"),
                    value("o_die_beat"),
                )
            if host.presenting is not None:
                host.sample_command(value("o_cmd_ready"))
            if host.handle_presenting is not None:
                host.sample_handle(value("o_handle_ready"))
            self._watch(progress)

        # in this order, because each model draws from its random stream
        values = (
            *host.drive_command(),
            *host.drive_handle(),
            host.drive_result_ready(),
            host.drive_cpl_ready(),
            host.drive_buffer_ready(),
            *channels.drive_die_inputs(),
            *channels.status_word(self.driven["i_rst_n"] == 0),
        )

        # most cycles drive what the last one did
        if values != self.exchange_driven:
            for name, port_value in zip(EXCHANGE_INPUTS, values):
                self.drive(name, port_value)
            self.exchange_driven = values

    def _first_cycle_ports(self):
        names = ["i_cmd_valid", "i_handle_valid", "i_status_valid", "apb_psel", "apb_penable", "apb_pwrite"]
        names += ["o_cmd_ready", "o_handle_ready", "o_status_ready", "o_die_valid", "apb_pready"]
        return {name: self.value(name) for name in names}

    def _watch(self, progress):
        """Fails the test when work stays outstanding for the progress limit with nothing transferring."""
        if not self._outstanding():
            self.quiet_cycles = 0
            return
        if progress or self._dram_response():
            self.quiet_cycles = 0
            return
        self.quiet_cycles += 1
        settings = (self.channels.timing, self.channels.queue_limit)
        if settings != self.limit_settings:
            self.limit_settings = settings
            self.limit = progress_limit(*settings)
        limit = self.limit
        if self.quiet_cycles >= limit:
            raise AssertionError(
                f"hang: no completion, die status or DRAM response for {limit} cycles with "
                f"{', '.join(self._outstanding_work())} outstanding"
            )

    def _outstanding(self):
        all_dies = (1 << self.geometry.dies) - 1
        return bool(
            self.waiting
            or self.host.busy()
            or self.channels.idle_driven != all_dies
            or self.channels.presenting is not None
            or self.dram.busy()
        )

    def _outstanding_work(self):
        work = []
        if self.host.busy():
            work.append(f"{len(self.host.in_flight)} host commands in flight and {len(self.host.queue)} queued")
        busy_dies = [die for die in range(self.geometry.dies) if not self.channels.die_idle(die)]
        if busy_dies:
            work.append(f"dies {busy_dies} not idle")
        if self.dram.busy():
            work.append(f"DRAM bursts ({self.dram.describe_open()})")
        work += [f"a wait for {what}" for what in self.waiting]
        return work

    def _dram_response(self):
        return bool(
            (self.value("axi_rvalid") and self.value("axi_rready"))
            or (self.value("axi_bvalid") and self.value("axi_bready"))
        )

    def _check_reset_outputs(self):
        outputs = [
            "o_cmd_ready",
            "o_handle_ready",
            "o_result_valid",
            "o_cpl_valid",
            "o_buffer_valid",
            "o_die_valid",
            "o_status_ready",
            "o_irq",
            "axi_awvalid",
            "axi_wvalid",
            "axi_arvalid",
            "axi_bready",
            "axi_rready",
            "apb_pready",
        ]
        high = [name for name in outputs if self.value(name)]
        if high:
            raise AssertionError(f"outputs high during reset: {', '.join(high)}")

    def check(self):
        if self.failure is not None:
            raise self.failure
        for source in (self.model, self.buffers, self.channels, self.host, self.dram):
            if source.errors:
                raise AssertionError(source.errors[0])

    async def cycles(self, count):
        edge = self.clock_edge
        for _ in range(count):
            await edge
        self.check()

    async def wait_until(self, condition, timeout, what, step=1):
        """Waits for condition, failing after timeout cycles if one is given; the watchdog ends a hang either way."""
        waited = 0
        self.waiting.append(what)
        try:
            while not condition():
                await self.cycles(step)
                waited += step
                if timeout is not None and waited >= timeout:
                    raise AssertionError(f"timed out after {timeout} cycles waiting for {what}")
        finally:
            self.waiting.remove(what)

    # reset
    async def reset(self, cycles=8, before_release=None, power_loss=False):
        self.drive("i_rst_n", 0)
        self.drive("i_status_valid", 0)
        await self.clock_edge
        if power_loss:
            self.channels.power_cut()
        else:
            self.channels.reset()
        self.buffers.forfeit()
        self.host_read_slots.clear()
        self.host.reset()
        self.model.power_cut()
        self.dram.reset()
        if power_loss:
            self.dram.clear()
        self.since_reset = {"reads": 0, "programs": 0, "erases": 0, "slots": 0}
        self.host.tally = {key: 0 for key in self.host.tally}
        for _ in range(cycles - 2):
            await self.clock_edge
        if before_release is not None:
            before_release()
        await self.clock_edge
        self.drive("i_rst_n", 1)
        self.check()

    async def power_cut(self, cycles=8):
        """Power loss at this edge: unconfirmed programs and erases are torn, DRAM and every queue are lost,
        and the block starts again from reset."""
        self.cuts += 1
        self.log.info(f"power cut {self.cuts} at cycle {self.cycle}")
        await self.reset(cycles, power_loss=True)

    # firmware
    def clear_regions(self):
        layout = self.layout
        regions = [
            (layout.MAP_BASE, round_up(4 * self.geometry.lbas, 4 * KIB)),
            (layout.BITMAP_BASE, self.geometry.sbs * 256 * KIB),
            (layout.READ_COUNT_BASE, round_up(self.geometry.sbs * 512, 4 * KIB)),
        ]
        for page in list(self.dram.mem.segs):
            if any(base <= page < base + size for base, size in regions):
                del self.dram.mem.segs[page]

    def garble_regions(self):
        """Fills what format must clear with noise, so that a missed clear shows up in the end checks."""
        geometry = self.geometry
        layout = self.layout
        self.dram.write(layout.MAP_BASE, self.rng.randbytes(4 * geometry.lbas))
        configured = 0
        for die in range(geometry.dies):
            for plane in range(geometry.planes):
                configured |= 0xF << (die * 16 + plane * 4)
        words = -(-geometry.dies * 16 // 128)
        for sb in range(geometry.sbs):
            for page in range(3 * geometry.wls):
                address = layout.BITMAP_BASE + sb * 256 * KIB + page * 128
                noise = self.rng.getrandbits(128 * words) & configured
                self.dram.write(address, noise.to_bytes(16 * words, "little"))
        for sb in range(geometry.sbs):
            for die in range(geometry.dies):
                for plane in range(geometry.planes):
                    index = sb * 256 + die * 4 + plane
                    self.dram.write(layout.READ_COUNT_BASE + 2 * index, self.rng.randbytes(2))

    def write_bad_blocks(self):
        self.format_bad = set(self.nand.factory_bad)
        table = bytearray(round_up(self.geometry.sbs * 32, 4 * KIB))
        for die, plane, block in self.nand.factory_bad:
            index = block * 256 + die * 4 + plane
            table[index // 8] |= 1 << (index % 8)
        self.dram.write(self.layout.BAD_BLOCK_BASE, table)

    async def program_layout(self, thresholds=None):
        for name in LAYOUT_REGISTERS:
            await self.regs.write(name, getattr(self.layout, name) >> 12)
        await self.regs.write("SORT_SIZE", self.layout.SORT_SIZE)
        await self.regs.write("SEQ_SPAN_MARK", 32768)
        for name, value in (thresholds or {}).items():
            await self.regs.write(name, value)

    async def wait_register(self, name, condition, timeout, what, step=64):
        waited = 0
        self.waiting.append(what)
        try:
            while True:
                value = await self.regs.read(name)
                self.check()
                if condition(value):
                    return value
                if timeout is not None and waited >= timeout:
                    raise AssertionError(f"timed out after {timeout} cycles waiting for {what}")
                await self.cycles(step)
                waited += step
        finally:
            self.waiting.remove(what)

    async def start_drive(self, control, thresholds=None, timeout=None):
        """Format or mount, then wait for MOUNTED."""
        if control & CONTROL_FORMAT:
            if control & CONTROL_PRECLEARED:
                self.clear_regions()
            else:
                self.garble_regions()
            self.write_bad_blocks()
            # an empty failed-pad list, so that no list of an earlier drive matches the new checkpoint
            self.dram.write(self.layout.SCRATCH_BASE + FAILED_PAD_LIST, bytes(16))
        await self.program_layout(thresholds)
        await self.regs.write("CONTROL", control)
        reads = len(self.channels.page_reads)

        # STATUS and CONTROL rather than INT_STATUS, so that a build without the interrupt registers runs too.
        # CONTROL is read before STATUS. MOUNTED is set in the cycle the request bit clears, so a format that
        # ends between the two reads is then seen as mounted rather than as a failure.
        requested = control & (CONTROL_FORMAT | CONTROL_MOUNT)
        waited = 0
        self.waiting.append("MOUNTED")
        try:
            while True:
                running = await self.regs.read("CONTROL") & requested
                if await self.regs.read("STATUS") & status_bit("MOUNTED"):
                    break
                self.check()
                if not running:
                    cause = await self.regs.read("FATAL_CAUSE")
                    raise AssertionError(f"format or mount ended unmounted with FATAL_CAUSE {cause}")
                if timeout is not None and waited >= timeout:
                    status = await self.regs.read("STATUS")
                    cause = await self.regs.read("FATAL_CAUSE")
                    last = self.channels.die_commands[-1] if self.channels.die_commands else None
                    raise AssertionError(
                        f"timed out after {timeout} cycles waiting for MOUNTED (STATUS {status:#x}, FATAL_CAUSE {cause}, "
                        f"{len(self.channels.page_reads) - reads} page reads since the request, last die command "
                        f"{dict(last.header) if last else None} at cycle {last.arrival if last else None})"
                    )
                await self.cycles(64)
                waited += 64
        finally:
            self.waiting.remove("MOUNTED")
        self.host.mounted = True

    async def format(self, thresholds=None, timeout=None, precleared=None):
        """Format a new drive. A full-size map is far too large to clear in simulation, so that case is precleared."""
        if precleared is None:
            precleared = self.geometry.lbas > 1 << 20
        self.model = ReferenceModel(self.geometry)
        self.host.model = self.model
        self.format_cycle = self.cycle
        await self.start_drive(CONTROL_FORMAT | (CONTROL_PRECLEARED if precleared else 0), thresholds, timeout)
        self.root_seq_seen = await self.regs.read("ROOT_SEQ")
        self.root_committed = self.root_seq_seen != 0

    async def restart(self, thresholds=None):
        """Brings the drive back after a reset: mount when a root has committed, else format again."""
        if self.root_committed:
            await self.mount(thresholds)
        else:
            await self.format(thresholds)

    async def mount(self, thresholds=None, timeout=None):
        await self.start_drive(CONTROL_MOUNT, thresholds, timeout)

    async def mount_checked(self, thresholds=None, timeout=None, scaled=True):
        """Mount with every page read of it checked against the reads that the media as it stands allows.

        Returns the problems found; the counts are logged beside the mount-read target."""
        roots = read_roots(self.nand, self.geometry)
        if not roots:
            raise AssertionError(f"no readable root on the media to mount from (ROOT_SEQ read {self.root_seq_seen} after the last format or mount)")
        expected = expected_mount_reads(self.geometry, self.nand.peek)
        if timeout is not None and scaled:
            pages = len(expected.summaries) + expected.tail_pages
            timeout += MOUNT_PAGE_CYCLES * pages + MOUNT_RECORD_CYCLES * expected.records
        first = len(self.channels.page_reads)
        start = self.cycle
        await self.mount(thresholds, timeout)
        reads = self.channels.page_reads[first:]
        problems = expected.check(reads)
        newest = newest_root(roots)
        root_seq = await self.regs.read("ROOT_SEQ")
        if root_seq != newest.root_seq + 1:
            problems.append(f"mount from {newest.describe()} reports ROOT_SEQ {root_seq}, so its own root is not the next one")
        self.root_seq_seen = root_seq
        self.mount_reads.append(len(reads))
        tally = expected.tally(reads)
        self.mount_tallies.append(tally)
        self.log.info(
            f"mount {len(self.mount_reads)} from {newest.describe()} took {self.cycle - start} cycles and read {len(reads)} pages: "
            f"{tally['probes']} root probes, {tally['image']} image, {tally['summary']} summary, {tally['tail']} tail-check, "
            f"{tally['other']} other ({expected.checkpoint_reads} image reads, {len(expected.summaries)} summary pages and "
            f"{expected.tail_pages} tail-check pages allowed, {expected.records} records in the summaries), {len(problems)} problems"
        )
        return problems

    async def checkpoint(self, timeout=None):
        before = await self.regs.read("ROOT_SEQ")
        await self.regs.write("CONTROL", CONTROL_CHECKPOINT)
        await self.wait_register("CONTROL", lambda value: not value & CONTROL_CHECKPOINT, timeout, "checkpoint")
        if await self.regs.read("ROOT_SEQ") == before:
            raise AssertionError("checkpoint ended without committing a root")

    # traffic
    def set_backpressure(self, host=1.0, dies=1.0, dram=1.0, interleave=False):
        self.host.command_probability = host
        self.host.handle_probability = host
        self.host.result_probability = host
        self.host.completion_probability = host
        self.host.buffer_probability = host
        self.host.interleave = interleave
        self.channels.ready_probability = dies
        self.channels.status_probability = dies
        self.dram.set_backpressure(dram, dram)

    async def random_traffic(self, commands, lbas=None, max_blocks=8, outstanding=48, mix=(4, 4, 1, 1)):
        lbas = lbas or self.geometry.lbas
        ops = [OP_READ] * mix[0] + [OP_WRITE] * mix[1] + [OP_TRIM] * mix[2] + [OP_FLUSH] * mix[3]
        for _ in range(commands):
            while len(self.host.in_flight) + len(self.host.queue) >= outstanding:
                await self.cycles(1)
            op = self.rng.choice(ops)
            count = self.rng.randint(1, max_blocks)
            lba = self.rng.randrange(0, lbas - count + 1)
            self.host.submit(op, lba, count, cold=self.rng.random() < 0.25)
            if self.rng.random() < 0.3:
                await self.cycles(self.rng.randint(1, 20))

    async def read_all(self, lbas=None, chunk=8):
        lbas = self.geometry.lbas if lbas is None else lbas
        for lba in range(0, lbas, chunk):
            while len(self.host.in_flight) + len(self.host.queue) >= 64:
                await self.cycles(1)
            self.host.submit(OP_READ, lba, min(chunk, lbas - lba))
        await self.drain()

    async def drain(self, timeout=None):
        await self.wait_until(lambda: not self.host.busy(), timeout, "host commands to complete", step=16)

    async def flush(self, timeout=None):
        command = self.host.submit(OP_FLUSH, 0, 1)
        await self.wait_until(lambda: command.completed is not None, timeout, "flush", step=16)
        return command

    # end of test
    async def finish(self, lbas=None, method=None, counters=False):
        """Flushes, lets the block go idle and checks the map, bitmap, counts, data and buffers.

        method "reads" learns each LBA's slot by reading it through the host port, "checkpoint" also
        checks DRAM after a checkpoint. The default is "checkpoint" once format has committed a root,
        except at full size.
        """
        if method not in (None, "reads", "checkpoint"):
            raise ValueError(f"unknown end check {method}")
        await self.drain()
        await self.flush()
        problems = await self.settle()
        # A checkpoint at full size programs the whole 7.5 GB map, which no simulation reaches, so
        # the full-size cases check by reads alone.
        full_size = self.geometry.lbas > 1 << 20
        method = method or ("checkpoint" if self.root_committed and not full_size else "reads")
        if method == "checkpoint" and not self.root_committed:
            raise AssertionError("the checkpoint end check needs a checkpoint unit, and format committed no root (ROOT_SEQ 0)")
        problems += await self.check_by_reads(lbas)
        if method == "checkpoint":
            problems += await self.check_by_checkpoint(lbas)

        # statistics counters are compared with the testbench tallies here, once the register block has them
        if counters:
            problems += await self.check_counters()
        for problem in problems:
            self.log.error(problem)
        if problems:
            raise AssertionError(f"{len(problems)} end-of-test problems, first: {problems[0]}")

    async def settle(self, timeout=None, release_wait=20_000):
        await self.wait_until(self.channels.all_idle, timeout, "every die idle", step=64)
        waited = 0
        while self.buffers.block_held() and waited < release_wait:
            await self.cycles(64)
            waited += 64
        problems = []
        held = self.buffers.block_held()
        if held:
            problems.append(f"block still holds {len(held)} buffer references with every die idle, e.g. handle {min(held):#06x}")
        stray = [handle for handle, buffer in self.buffers.live.items() if buffer.channel_refs]
        if stray:
            problems.append(f"{len(stray)} buffers filled by die reads were never passed on, e.g. handle {stray[0]:#06x}")
        return problems

    def end_lbas(self, lbas):
        if lbas is not None:
            return sorted(lbas)
        if self.geometry.lbas > 1 << 20:
            return sorted(self.model.history)
        return list(range(self.geometry.lbas))

    async def read_back(self, lbas, chunk=8):
        runs = []
        for lba in lbas:
            if runs and runs[-1][0] + runs[-1][1] == lba and runs[-1][1] < chunk:
                runs[-1][1] += 1
            else:
                runs.append([lba, 1])
        for lba, count in runs:
            while len(self.host.in_flight) + len(self.host.queue) >= 64:
                await self.cycles(1)
            self.host.submit(OP_READ, lba, count)
        await self.drain()

    async def quiet(self, timeout=QUIET_TIMEOUT):
        """Waits until GC and checkpoints have stopped and the dies have had no command for a while.

        GC_ACTIVE drops between victims and while GC waits for a checkpoint, so the block counts as
        quiet only after QUIET_CYCLES with that bit clear, no checkpoint running or waiting and no
        die command. The span is kept below the progress limit, which the wait itself would trip.
        """
        span = min(QUIET_CYCLES, progress_limit(self.channels.timing, self.channels.queue_limit) // 2)
        busy = status_bit("GC_ACTIVE") | status_bit("CHECKPOINTING") | status_bit("CHECKPOINT_PENDING")
        quiet_since = self.cycle
        commands = len(self.channels.die_commands)
        waited = 0
        status = 0
        self.waiting.append("GC and checkpoints to stop")
        try:
            while self.cycle - quiet_since < span:
                if waited >= timeout:
                    raise AssertionError(f"GC or a checkpoint still running after {timeout} cycles (STATUS {status:#x})")
                await self.cycles(64)
                waited += 64
                status = await self.regs.read("STATUS")
                if status & busy or len(self.channels.die_commands) != commands or not self.channels.all_idle():
                    quiet_since = self.cycle
                    commands = len(self.channels.die_commands)
        finally:
            self.waiting.remove("GC and checkpoints to stop")

    async def check_by_reads(self, lbas=None):
        """Every slot is confirmed now, so each mapped LBA must be read from its die, which names its slot.

        Relocations during the end reads would move an LBA after its slot was learned, so the reads
        start once the block is quiet. The reads themselves can start a refresh (a read status with
        corrected bits above CORRECTED_LIMIT), whose walk then relocates in mid-pass. A pass during
        which GC read a victim page is therefore repeated once the block is quiet again.
        """
        lbas = self.end_lbas(lbas)
        await self.quiet()
        for _ in range(END_READ_PASSES):
            first = len(self.channels.page_reads)
            retained = self.buffers.retained
            self.learned = {}
            try:
                await self.read_back(lbas)
            finally:
                learned, self.learned = self.learned, None
            await self.quiet()
            if not any(read.unit == UNIT_GC for read in self.channels.page_reads[first:]):
                break
            self.log.info("GC read victim pages during the end reads, which are read again")
        else:
            raise AssertionError(f"GC read victim pages during each of {END_READ_PASSES} end read passes")
        problems = []
        if self.buffers.retained != retained:
            problems.append(f"{self.buffers.retained - retained} retains during the end reads, with no slot left unconfirmed")

        entries = {}
        for lba in lbas:
            if lba not in learned:
                problems.append(f"LBA {lba:#x} gave no result in the end reads")
                continue
            status, ppa, handle = learned[lba]
            if status == STATUS_UNWRITTEN:
                entries[lba] = 0
            elif status != STATUS_OK:
                entries[lba] = ENTRY_POISON
            elif ppa is None:
                problems.append(f"LBA {lba:#x} read OK from handle {handle:#06x}, which no die read returned, after every slot was confirmed")
            else:
                entries[lba] = ppa.pack()

        await self.bitmap_settled(problems)
        superblocks = self.data_superblocks(entries)
        bitmap = self.read_bitmap(superblocks)
        infos = await self.read_sb_info()
        counts = {sb: info["count"] for sb, info in infos.items()}
        problems += self.model.check_invariants(entries, bitmap, self.nand.slot, counts, sorted(entries))
        problems += await self.check_sb_states(infos)
        return problems

    def data_superblocks(self, entries):
        if self.geometry.sbs * 3 * self.geometry.wls <= 1 << 16:
            return list(range(2, self.geometry.sbs))
        superblocks = {program.block for program in self.channels.programs}
        for entry in entries.values():
            if entry and not entry & ENTRY_POISON:
                superblocks.add(Ppa.unpack(entry).block)
        return sorted(superblocks)

    async def bitmap_settled(self, problems, timeout=100_000):
        """The tracker has no idle flag, so wait for bitmap writes to stop and check that the words then hold still."""
        waited = 0
        while self.cycle - self.last_bitmap_write < BITMAP_QUIET:
            if waited >= timeout:
                problems.append(f"bitmap writes kept coming for {timeout} cycles after the block went idle")
                return
            await self.cycles(256)
            waited += 256
        superblocks = self.data_superblocks({})
        before = self.read_bitmap(superblocks)
        await self.cycles(BITMAP_QUIET)
        after = self.read_bitmap(superblocks)
        if before != after:
            changed = sorted(before ^ after)
            problems.append(f"bitmap changed while the block was idle, e.g. the bit of {Ppa.from_bitmap_index(changed[0])}")

    async def read_sb_info(self):
        infos = {}
        for sb in range(self.geometry.sbs):
            await self.regs.write("SB_SELECT", sb)
            for _ in range(SB_INFO_POLLS):
                value = await self.regs.read("SB_INFO")
                if not value >> SB_INFO_BUSY & 1:
                    break
            else:
                raise AssertionError(f"SB_INFO stayed busy for {SB_INFO_POLLS} reads after SB_SELECT {sb}")
            infos[sb] = {
                "count": value & ((1 << SB_INFO_COUNT_WIDTH) - 1),
                "state": SB_STATES[value >> SB_INFO_STATE_LOW & 7],
                "protected": value >> SB_INFO_PROTECTED & 1,
            }
        return infos

    async def check_sb_states(self, infos):
        """States and protection of every superblock against the opens and programs seen since format."""
        problems = []
        geometry = self.geometry
        # a superblock may have been opened several times, so only programs after its last open count
        last_open = {}
        image_erased = {}
        for cycle, die, planes, block, unit, failed in self.channels.erases:
            if cycle < self.format_cycle:
                continue
            if unit in (UNIT_ALLOC, UNIT_MOUNT):
                last_open[block] = max(cycle, last_open.get(block, cycle))
            elif unit == UNIT_CKPT:
                image_erased[block] = max(cycle, image_erased.get(block, cycle))
        opened = {sb for sb, cycle in last_open.items() if cycle >= image_erased.get(sb, -1)}
        planes = [(die, plane) for die in range(geometry.dies) for plane in range(geometry.planes)]
        left_out = {sb for sb in range(2, geometry.sbs) if all((die, plane, sb) in self.format_bad for die, plane in planes)}
        newest = newest_root(read_roots(self.nand, geometry))
        current_image = {position.sb for position in newest.checkpoint} if newest is not None else set()
        fully_assigned = {
            program.block
            for program in self.channels.programs
            if program.unit == UNIT_ALLOC and program.cycle >= last_open.get(program.block, self.format_cycle)
            and program.wl == geometry.wls - 1 and program.die == geometry.dies - 1
        }
        for sb, info in infos.items():
            state = info["state"]
            where = f"superblock {sb} (state {state}, count {info['count']}, protected {info['protected']})"
            if sb < 2:
                if state != "ROOT":
                    problems.append(f"{where}: root superblocks hold state ROOT")
            elif sb in left_out:
                if state != "QUARANTINE" or info["count"] or info["protected"]:
                    problems.append(f"{where}: every block was bad when format ran, so it must be QUARANTINE, empty and unprotected")
                if sb in last_open or sb in image_erased:
                    problems.append(f"{where}: left out of the pool by format, yet erased for an open")
            elif sb in current_image and sb not in opened:
                if state != "CHECKPOINT" or info["count"]:
                    problems.append(f"{where}: holds the image of the newest root, so it must be CHECKPOINT and empty")
            elif sb in image_erased and sb not in opened:
                if state not in ("GATED", "FREE") or info["count"] or info["protected"]:
                    problems.append(f"{where}: held an older checkpoint image, so it must be GATED or FREE, empty and unprotected")
            elif sb not in opened:
                if state != "FREE" or info["count"] or info["protected"]:
                    problems.append(f"{where}: never opened since format, so it must be FREE, empty and unprotected")
            elif state == "FREE":
                if info["count"] or info["protected"]:
                    problems.append(f"{where}: back in the free pool through the erase gate, so empty and unprotected")
            else:
                # GC may still be walking a superblock at the end of a run
                if state == "QUARANTINE" and sb in self.quarantine_allowed:
                    continue
                if state not in ("OPEN", "CLOSED", "COLLECTING", "GATED"):
                    problems.append(f"{where}: opened by a stream, so it must be OPEN, CLOSED, COLLECTING, GATED or FREE")
                if state == "CLOSED" and not info["count"]:
                    problems.append(f"{where}: a closed superblock whose count is zero enters the erase gate")
                if state == "GATED" and info["count"]:
                    problems.append(f"{where}: a gated superblock has count zero")
                if state == "OPEN" and sb in fully_assigned:
                    problems.append(f"{where}: its last die word line was programmed, so it has closed")
                # Without a committed root nothing may be protected, because only a commit ends protection.
                if info["protected"] and not self.root_committed:
                    problems.append(f"{where}: protected, though no unit protects a superblock yet")
        free = sum(info["state"] == "FREE" for info in infos.values())
        pool = await self.regs.read("FREE_POOL")
        if pool != free:
            problems.append(f"FREE_POOL reads {pool}, {free} superblocks are FREE")
        for name in ("STREAM_HOT", "STREAM_COLD", "STREAM_GC"):
            stream = stream_fields(await self.regs.read(name))
            if stream["open"] and infos.get(stream["sb"], {}).get("state") != "OPEN":
                problems.append(f"{name} names superblock {stream['sb']}, whose state is not OPEN")
        return problems

    async def check_by_checkpoint(self, lbas=None, settle_tries=8):
        """DRAM holds every change up to S0 after a checkpoint, so the map, bitmap and table are exact when nothing followed it."""
        for _ in range(settle_tries):
            await self.checkpoint()
            await self.wait_until(self.channels.all_idle, None, "every die idle", step=64)
            following = await self.regs.read("NEXT_SEQ")
            if following == await self.regs.read("CHECKPOINT_SEQ"):
                break
        else:
            return ["map kept changing after the host went quiet, so DRAM never matched a checkpoint"]
        await self.cycles(256)
        return self.check_dram(lbas)

    def read_map(self, lbas):
        base = self.layout.MAP_BASE
        entries = {}
        if lbas is None:
            raw = self.dram.read(base, 4 * self.geometry.lbas)
            for lba in range(self.geometry.lbas):
                entries[lba] = int.from_bytes(raw[4 * lba : 4 * lba + 4], "little")
        else:
            for lba in lbas:
                entries[lba] = int.from_bytes(self.dram.read(base + 4 * lba, 4), "little")
        return entries

    def read_bitmap(self, superblocks):
        bits = set()
        size = 3 * self.geometry.wls * 128
        for sb in superblocks:
            raw = self.dram.read(self.layout.BITMAP_BASE + sb * 256 * KIB, size)
            value = int.from_bytes(raw, "little")
            while value:
                low = value & -value
                bits.add((sb << 21) | (low.bit_length() - 1))
                value ^= low
        return bits

    def read_counts(self):
        counts = {}
        for sb in range(self.geometry.sbs):
            entry = int.from_bytes(self.dram.read(self.layout.SCRATCH_BASE + 8 * sb, 8), "little")
            counts[sb] = entry >> SB_TABLE_COUNT_LOW & ((1 << SB_TABLE_COUNT_WIDTH) - 1)
        return counts

    def check_dram(self, lbas=None):
        if lbas is None and self.geometry.lbas > 1 << 20:
            lbas = sorted(self.model.history)
        entries = self.read_map(lbas)
        superblocks = {program.block for program in self.channels.programs}
        for entry in entries.values():
            if entry and not entry >> 31:
                superblocks.add(Ppa.unpack(entry).block)
        if self.geometry.lbas <= 1 << 20:
            superblocks = set(range(2, self.geometry.sbs))
        bitmap = self.read_bitmap(sorted(superblocks))
        counts = self.read_counts()
        return self.model.check_invariants(entries, bitmap, self.nand.slot, counts, lbas)

    async def check_counters(self):
        expected = {
            "HOST_READS": self.host.tally["reads"],
            "HOST_WRITES": self.host.tally["writes"],
            "HOST_TRIMS": self.host.tally["trims"],
            "HOST_FLUSHES": self.host.tally["flushes"],
            "HOST_READ_BLOCKS": self.host.tally["read_blocks"],
            "HOST_WRITE_BLOCKS": self.host.tally["write_blocks"],
            "NAND_READS": self.since_reset["reads"],
            "NAND_ERASES": self.since_reset["erases"],
        }
        problems = []
        for name, value in expected.items():
            got = await self.regs.read(name)
            if got != value & 0xFFFF_FFFF:
                problems.append(f"{name} reads {got}, the testbench counted {value}")
        programs = await self.regs.read("NAND_PROGRAMS")
        if programs != self.since_reset["programs"]:
            problems.append(f"NAND_PROGRAMS reads {programs}, the testbench counted {self.since_reset['programs']}")
        slots = 0
        for name in ("SLOTS_DATA", "SLOTS_RELOCATION", "SLOTS_PADDING", "SLOTS_SUMMARY", "SLOTS_CHECKPOINT"):
            slots += await self.regs.read(name)
        if slots != self.since_reset["slots"]:
            problems.append(f"slot counters sum to {slots}, the testbench saw {self.since_reset['slots']} stream and checkpoint slots")
        return problems

    def block_read_latency(self, command):
        """Cycles the block itself adds to a host read served by the die: command to die beat, status to result."""
        die_reads = [c for c in self.channels.die_commands if c.kind == DIE_READ and c.header["unit"] == 0 and c.arrival >= command.accepted]
        if not die_reads:
            raise AssertionError(f"{command.describe()}: no die read followed it")
        die_read = die_reads[0]
        statuses = [cycle for cycle, status in self.status_cycles if status.command is die_read]
        if not statuses or not command.result_cycles:
            raise AssertionError(f"{command.describe()}: die status or result missing")
        return (die_read.arrival - command.accepted) + (command.result_cycles[0] - statuses[-1])
