import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from .buffers import BufferManager
from .dram import DramModel
from .formats import DIE_ERASE, DIE_PROGRAM, DIE_READ, OOB_NONE, OP_FLUSH, OP_READ, OP_TRIM, OP_WRITE, SOURCE_HANDLE, UNIT_ALLOC, UNIT_CKPT, Ppa
from .host import NvmeHost
from .model import Geometry, ReferenceModel
from .nand import SCALED, ChannelControllers, NandArray
from .regs import (
    CONTROL_CHECKPOINT,
    CONTROL_FORMAT,
    CONTROL_MOUNT,
    CONTROL_PRECLEARED,
    LAYOUT_REGISTERS,
    Registers,
    int_bit,
    status_bit,
)

CLOCK_NS = 3
MIB = 1 << 20
KIB = 1 << 10

SB_TABLE_COUNT_LOW = 20
SB_TABLE_COUNT_WIDTH = 22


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


def plan_layout(geometry, sort_size=8192):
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
        self.handles = {}
        self.since_reset = {"reads": 0, "programs": 0, "erases": 0, "slots": 0}
        self.status_cycles = []
        self.nand.loss_listeners.append(self._media_loss)
        self.dram.error_listeners.append(self._dram_error)
        self.channels.listeners["command"].append(self._die_command)
        self.channels.listeners["status"].append(self._die_status)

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
            if beat["source"] == SOURCE_HANDLE and beat["oob_lba"] != OOB_NONE:
                data = self.buffers.fetch(beat["handle"])
                self.model.observe_data_slot(beat["oob_lba"], data.tag, beat["oob_seq"])

    def _die_status(self, status, cycle):
        self.status_cycles.append((cycle, status))

    # clock and per-cycle exchange
    async def start(self):
        self.drive("i_rst_n", 0)
        for name in ("i_cmd_valid", "i_handle_valid", "i_status_valid", "i_result_ready", "i_cpl_ready", "i_buffer_ready"):
            self.drive(name, 0)
        for name in ("i_cmd", "i_handle", "i_status", "i_die_ready", "i_die_idle"):
            self.drive(name, 0)
        Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start()
        self.dram.start()
        cocotb.start_soon(self._run())

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.handle(name).value = value
            self.driven[name] = value

    def value(self, name):
        return int(self.handle(name).value)

    def payload(self, valid_name, payload_name):
        valid = self.value(valid_name)
        return valid, self.value(payload_name) if valid else 0

    async def _run(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1
            self.host.cycle = self.cycle
            try:
                self._exchange()
            except AssertionError as error:
                self.failure = error
                self.log.error(str(error))
                raise

    def _exchange(self):
        in_reset = self.driven["i_rst_n"] == 0
        self.channels.advance(self.cycle)
        if in_reset:
            self.reset_edges += 1
            if self.reset_edges > 1:
                self._check_reset_outputs()
        else:
            self.reset_edges = 0
            self.host.sample_completion(*self.payload("o_cpl_valid", "o_cpl"))
            self.host.sample_result(*self.payload("o_result_valid", "o_result"))
            self.host.sample_buffer(*self.payload("o_buffer_valid", "o_buffer"))
            if self.channels.presenting is not None:
                self.channels.sample_status(self.value("o_status_ready"))
            if self.value("o_die_valid"):
                self.channels.sample_beat(
                    1,
                    self.value("o_die_id"),
                    self.value("o_die_first"),
                    self.value("o_die_last"),
                    self.value("o_die_beat"),
                )
            if self.host.presenting is not None:
                self.host.sample_command(self.value("o_cmd_ready"))
            if self.host.handle_presenting is not None:
                self.host.sample_handle(self.value("o_handle_ready"))

        valid, word = self.host.drive_command()
        self.drive("i_cmd_valid", valid)
        self.drive("i_cmd", word)
        valid, word = self.host.drive_handle()
        self.drive("i_handle_valid", valid)
        self.drive("i_handle", word)
        self.drive("i_result_ready", self.host.drive_result_ready())
        self.drive("i_cpl_ready", self.host.drive_cpl_ready())
        self.drive("i_buffer_ready", self.host.drive_buffer_ready())
        ready, idle = self.channels.drive_die_inputs()
        self.drive("i_die_ready", ready)
        self.drive("i_die_idle", idle)
        valid, word = self.channels.status_word(in_reset)
        self.drive("i_status_valid", valid)
        self.drive("i_status", word)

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
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)
        self.check()

    async def wait_until(self, condition, timeout, what, step=1):
        waited = 0
        while not condition():
            await self.cycles(step)
            waited += step
            if waited >= timeout:
                raise AssertionError(f"timed out after {timeout} cycles waiting for {what}")

    # reset
    async def reset(self, cycles=8, before_release=None):
        self.drive("i_rst_n", 0)
        await RisingEdge(self.dut.i_clk)
        self.channels.reset()
        self.buffers.forfeit()
        self.host.reset()
        self.model.power_cut()
        self.dram.reset()
        self.since_reset = {"reads": 0, "programs": 0, "erases": 0, "slots": 0}
        self.host.tally = {key: 0 for key in self.host.tally}
        for _ in range(cycles - 2):
            await RisingEdge(self.dut.i_clk)
        if before_release is not None:
            before_release()
        await RisingEdge(self.dut.i_clk)
        self.drive("i_rst_n", 1)
        self.check()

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
        table = bytearray(round_up(self.geometry.sbs * 32, 4 * KIB))
        for die, plane, block in self.nand.factory_bad:
            index = block * 256 + die * 4 + plane
            table[index // 8] |= 1 << (index % 8)
        self.dram.write(self.layout.BAD_BLOCK_BASE, table)

    async def program_layout(self, thresholds=None):
        for name in LAYOUT_REGISTERS:
            await self.regs.write(name, getattr(self.layout, name) >> 12)
        await self.regs.write("SORT_SIZE", self.layout.SORT_SIZE)
        for name, value in (thresholds or {}).items():
            await self.regs.write(name, value)
        await self.regs.write("INT_ENABLE", 0xFFFF)

    async def wait_register(self, name, condition, timeout, what, step=64):
        waited = 0
        while True:
            value = await self.regs.read(name)
            self.check()
            if condition(value):
                return value
            if waited >= timeout:
                raise AssertionError(f"timed out after {timeout} cycles waiting for {what}")
            await self.cycles(step)
            waited += step

    async def start_drive(self, control, thresholds=None, timeout=2_000_000):
        """Format or mount, then wait for MOUNTED."""
        if control & CONTROL_FORMAT:
            if control & CONTROL_PRECLEARED:
                self.clear_regions()
            else:
                self.garble_regions()
            self.write_bad_blocks()
        await self.program_layout(thresholds)
        await self.regs.write("CONTROL", control)
        done = int_bit("MOUNT_DONE") | int_bit("MOUNT_FAIL")
        status = await self.wait_register("INT_STATUS", lambda value: value & done, timeout, "format or mount")
        if status & int_bit("MOUNT_FAIL"):
            cause = await self.regs.read("FATAL_CAUSE")
            raise AssertionError(f"format or mount failed with FATAL_CAUSE {cause}")
        await self.regs.write("INT_STATUS", int_bit("MOUNT_DONE"))
        if not await self.regs.read("STATUS") & status_bit("MOUNTED"):
            raise AssertionError("MOUNT_DONE raised but STATUS.MOUNTED is clear")
        self.host.mounted = True

    async def format(self, thresholds=None, timeout=2_000_000, precleared=None):
        """Format. A full-size map is far too large to clear in simulation, so that case is precleared."""
        if precleared is None:
            precleared = self.geometry.lbas > 1 << 20
        await self.start_drive(CONTROL_FORMAT | (CONTROL_PRECLEARED if precleared else 0), thresholds, timeout)

    async def mount(self, thresholds=None, timeout=4_000_000):
        await self.start_drive(CONTROL_MOUNT, thresholds, timeout)

    async def checkpoint(self, timeout=2_000_000):
        await self.regs.write("INT_STATUS", int_bit("CHECKPOINT_DONE") | int_bit("CHECKPOINT_FAIL"))
        await self.regs.write("CONTROL", CONTROL_CHECKPOINT)
        done = int_bit("CHECKPOINT_DONE") | int_bit("CHECKPOINT_FAIL")
        status = await self.wait_register("INT_STATUS", lambda value: value & done, timeout, "checkpoint")
        if status & int_bit("CHECKPOINT_FAIL"):
            raise AssertionError("checkpoint failed")
        await self.regs.write("INT_STATUS", done)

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

    async def drain(self, timeout=2_000_000):
        await self.wait_until(lambda: not self.host.busy(), timeout, "host commands to complete", step=16)

    async def flush(self, timeout=2_000_000):
        command = self.host.submit(OP_FLUSH, 0, 1)
        await self.wait_until(lambda: command.completed is not None, timeout, "flush", step=16)
        return command

    # end of test
    async def finish(self, lbas=None, settle_tries=8):
        await self.drain()
        await self.flush()
        for _ in range(settle_tries):
            await self.checkpoint()
            await self.wait_until(self.channels.all_idle, 2_000_000, "every die idle", step=64)
            # S0 is the next sequence number at the checkpoint, so DRAM is exact when nothing followed it
            following = await self.regs.read("NEXT_SEQ")
            if following == await self.regs.read("CHECKPOINT_SEQ"):
                break
        else:
            raise AssertionError("map kept changing after the host went quiet, so DRAM never matched a checkpoint")
        await self.cycles(256)
        problems = self.check_dram(lbas)
        held = self.buffers.block_held()
        if held:
            problems.append(f"block still holds {len(held)} buffer references after every program completed")
        problems += await self.check_counters()
        for problem in problems:
            self.log.error(problem)
        if problems:
            raise AssertionError(f"{len(problems)} end-of-test problems, first: {problems[0]}")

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
