import random
import re
import shutil
import subprocess
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from tb.runner import run_unit

REPO = Path(__file__).resolve().parents[3]
SEED = 11
HEADER = REPO / "include" / "dcf_regs.h"

NUM_DIES = 4
NUM_PLANES = 2
NUM_SBS = 32
NUM_WLS = 6
NUM_LBAS = 8192


@dataclass(frozen=True)
class Reg:
    name: str
    access: str
    reset: int
    fields: dict


# Error counters from 0x100, statistics from 0x200 as (register, event field, field width), and the
# INT_STATUS bits, all from the interface specification (Registers).
ERRORS = ("ERR_DRAM_READ", "ERR_DRAM_WRITE", "ERR_ECC_CORRECTED", "ERR_ECC_DOUBLE", "ERR_PROGRAM_FAIL",
          "ERR_ERASE_FAIL", "ERR_UNCORRECTABLE", "ERR_SUMMARY_LOST")
SLOTS_W = 6
STATS = (
    ("HOST_READS", "host_reads", 1),
    ("HOST_WRITES", "host_writes", 1),
    ("HOST_TRIMS", "host_trims", 1),
    ("HOST_FLUSHES", "host_flushes", 1),
    ("HOST_READ_BLOCKS", "host_read_blocks", 1),
    ("HOST_WRITE_BLOCKS", "host_write_blocks", 1),
    ("SLOTS_DATA", "slots_data", SLOTS_W),
    ("SLOTS_RELOCATION", "slots_relocation", SLOTS_W),
    ("SLOTS_PADDING", "slots_padding", SLOTS_W),
    ("SLOTS_SUMMARY", "slots_summary", SLOTS_W),
    ("SLOTS_CHECKPOINT", "slots_checkpoint", SLOTS_W),
    ("NAND_READS", "nand_reads", 1),
    ("NAND_PROGRAMS", "nand_programs", 1),
    ("NAND_ERASES", "nand_erases", 1),
    ("RELOCATIONS", "relocations", 1),
    ("CAS_FAILED", "cas_failed", 1),
    ("POISONED", "poisoned", 3),
    ("MAP_HITS", "map_hits", 1),
    ("MAP_MISSES", "map_misses", 1),
)
# error event inputs, MSB first, with the counter each one feeds
ERROR_EVENTS = (
    ("ecc_corrected", "ERR_ECC_CORRECTED"),
    ("ecc_double", "ERR_ECC_DOUBLE"),
    ("program_fail", "ERR_PROGRAM_FAIL"),
    ("erase_fail", "ERR_ERASE_FAIL"),
    ("uncorrectable", "ERR_UNCORRECTABLE"),
    ("summary_lost", "ERR_SUMMARY_LOST"),
)
INT_BITS = {
    "MOUNT_DONE": 0,
    "MOUNT_FAIL": 1,
    "CHECKPOINT_DONE": 2,
    "CHECKPOINT_FAIL": 3,
    "DRAM_ERROR": 4,
    "ECC_CORRECTED": 5,
    "ECC_DOUBLE": 6,
    "PROGRAM_FAIL": 7,
    "ERASE_FAIL": 8,
    "UNCORRECTABLE": 9,
    "POISONED": 10,
    "QUARANTINE": 11,
    "SUMMARY_LOST": 12,
    "FREE_LOW": 13,
    "FATAL": 14,
    "COMMAND_ERROR": 15,
}

# Register map of the interface specification (Registers), fields as (msb, lsb).
REGISTERS = {
    0x000: Reg("ID", "RO", 0x4443_4601, {"ID": (31, 0)}),
    0x004: Reg(
        "GEOMETRY",
        "RO",
        (NUM_SBS << 16) | (NUM_PLANES << 8) | NUM_DIES,
        {"NUM_SBS": (26, 16), "NUM_PLANES": (10, 8), "NUM_DIES": (6, 0)},
    ),
    0x008: Reg("WORD_LINES", "RO", NUM_WLS, {"NUM_WLS": (9, 0)}),
    0x00C: Reg("LBAS", "RO", NUM_LBAS, {"NUM_LBAS": (31, 0)}),
    0x010: Reg("CONTROL", "W1S", 0, {"PRECLEARED": (3, 3), "CHECKPOINT": (2, 2), "MOUNT": (1, 1), "FORMAT": (0, 0)}),
    0x014: Reg(
        "STATUS",
        "RO",
        0x100,
        {
            "ROOT_SB": (9, 9),
            "DIES_IDLE": (8, 8),
            "GC_ACTIVE": (7, 7),
            "THROTTLED": (6, 6),
            "STOPPED": (5, 5),
            "CHECKPOINT_PENDING": (4, 4),
            "CHECKPOINTING": (3, 3),
            "MOUNTING": (2, 2),
            "FORMATTING": (1, 1),
            "MOUNTED": (0, 0),
        },
    ),
    0x018: Reg("FREE_POOL", "RO", 0, {"count": (10, 0)}),
    0x01C: Reg("STREAM_HOT", "RO", 0, {"open": (31, 31), "wl": (19, 10), "sb": (9, 0)}),
    0x020: Reg("STREAM_COLD", "RO", 0, {"open": (31, 31), "wl": (19, 10), "sb": (9, 0)}),
    0x024: Reg("STREAM_GC", "RO", 0, {"open": (31, 31), "wl": (19, 10), "sb": (9, 0)}),
    0x028: Reg("CHECKPOINT_SEQ", "RO", 0, {"s0": (31, 0)}),
    0x02C: Reg("ROOT_SEQ", "RO", 0, {"root_seq": (31, 0)}),
    0x030: Reg("NEXT_SEQ", "RO", 0, {"seq": (31, 0)}),
    0x034: Reg("QUARANTINED", "RO", 0, {"count": (10, 0)}),
    0x038: Reg("FATAL_CAUSE", "RO", 0, {"cause": (3, 0)}),
    0x03C: Reg("SB_SELECT", "RW", 0, {"sb": (9, 0)}),
    0x040: Reg("MAP_BASE", "RW", 0, {"base": (21, 0)}),
    0x044: Reg("BITMAP_BASE", "RW", 0, {"base": (21, 0)}),
    0x048: Reg("BAD_BLOCK_BASE", "RW", 0, {"base": (21, 0)}),
    0x04C: Reg("READ_COUNT_BASE", "RW", 0, {"base": (21, 0)}),
    0x050: Reg("JOURNAL_BASE", "RW", 0, {"base": (21, 0)}),
    0x054: Reg("SORT_BASE", "RW", 0, {"base": (21, 0)}),
    0x058: Reg("SORT_SIZE", "RW", 0, {"size": (21, 0)}),
    0x05C: Reg("SCRATCH_BASE", "RW", 0, {"base": (21, 0)}),
    0x060: Reg("SB_INFO", "RO", 0, {"busy": (31, 31), "protected": (27, 27), "state": (26, 24), "count": (21, 0)}),
    0x080: Reg("GC_START", "RW", 8, {"count": (10, 0)}),
    0x084: Reg("GC_STOP", "RW", 12, {"count": (10, 0)}),
    0x088: Reg("RESERVE", "RW", 2, {"count": (10, 0)}),
    0x08C: Reg("ERASE_GATE_TIMEOUT", "RW", 333_333, {"cycles": (31, 0)}),
    0x090: Reg("READ_DISTURB", "RW", 50_000, {"count": (15, 0)}),
    0x094: Reg("CORRECTED_LIMIT", "RW", 96, {"corrected": (7, 0)}),
    0x098: Reg("EPOCH_CLOSES", "RW", 16, {"closes": (15, 0)}),
    0x09C: Reg("CHECKPOINT_OPENS", "RW", 64, {"opens": (15, 0)}),
    0x0A0: Reg("SEQ_SPAN_MARK", "RW", 0x0010_0000, {"span": (31, 0)}),
    0x120: Reg("ERR_DRAM_ADDR", "RO", 0, {"addr": (31, 0)}),
    0x124: Reg("ERR_DRAM_INFO", "RO", 0, {"write": (31, 31), "id": (13, 8), "addr": (1, 0)}),
    0x128: Reg("ERR_MEDIA_PPA", "RO", 0, {"ppa": (30, 0)}),
    0x12C: Reg("ERR_MEDIA_INFO", "RO", 0, {"unit": (6, 4), "result": (2, 0)}),
}

for offset, name in enumerate(ERRORS):
    REGISTERS[0x100 + 4 * offset] = Reg(name, "RO", 0, {"count": (31, 0)})
for offset, (name, _, _) in enumerate(STATS):
    REGISTERS[0x200 + 4 * offset] = Reg(name, "RO", 0, {"count": (31, 0)})
REGISTERS[0x300] = Reg("INT_STATUS", "W1C", 0, {name: (bit, bit) for name, bit in INT_BITS.items()})
REGISTERS[0x304] = Reg("INT_ENABLE", "RW", 0, {name: (bit, bit) for name, bit in INT_BITS.items()})
REGISTERS[0x308] = Reg("INT_SET", "W1S", 0, {name: (bit, bit) for name, bit in INT_BITS.items()})

# configuration outputs of the RW registers
CONFIG_PORTS = {
    "MAP_BASE": "map_base",
    "BITMAP_BASE": "bitmap_base",
    "BAD_BLOCK_BASE": "bad_block_base",
    "READ_COUNT_BASE": "read_count_base",
    "JOURNAL_BASE": "journal_base",
    "SORT_BASE": "sort_base",
    "SORT_SIZE": "sort_size",
    "SCRATCH_BASE": "scratch_base",
    "GC_START": "gc_start",
    "GC_STOP": "gc_stop",
    "RESERVE": "reserve",
    "ERASE_GATE_TIMEOUT": "erase_gate_timeout",
    "READ_DISTURB": "read_disturb",
    "CORRECTED_LIMIT": "corrected_limit",
    "EPOCH_CLOSES": "epoch_closes",
    "CHECKPOINT_OPENS": "checkpoint_opens",
    "SEQ_SPAN_MARK": "seq_span_mark",
}

LAYOUT = {"MAP_BASE", "BITMAP_BASE", "BAD_BLOCK_BASE", "READ_COUNT_BASE", "JOURNAL_BASE", "SORT_BASE",
          "SORT_SIZE", "SCRATCH_BASE"}

FORMAT, MOUNT, CHECKPOINT, PRECLEARED = 1, 2, 4, 8
MOUNTED, FORMATTING, MOUNTING, CHECKPOINTING, CHECKPOINT_PENDING, STOPPED = 1, 2, 4, 8, 16, 32

INPUTS = (
    "root_sb dies_idle gc_active throttled checkpointing free_pool quarantined stream_open hot_wl hot_sb "
    "cold_wl cold_sb gc_wl gc_sb checkpoint_seq root_seq next_seq tables_ready format_done format_fail "
    "format_cause mount_done mount_fail mount_cause stop_valid stop_cause dram_read_error_valid "
    "dram_read_error_id dram_read_error_addr dram_write_error_valid dram_write_error_id dram_write_error_addr "
    "media_error_valid media_error_unit media_error_result media_error_ppa "
    "checkpoint_done checkpoint_fail stat_events error_events"
).split()

PULSES = ("format_start", "mount_start", "checkpoint_start", "command_error")

REPORT = ("report_sb", "report_count", "report_state", "report_protected", "report_generation", "report_epoch")


def offset_of(name):
    return next(offset for offset, reg in REGISTERS.items() if reg.name == name)


def field_mask(reg):
    mask = 0
    for msb, lsb in reg.fields.values():
        mask |= ((1 << (msb - lsb + 1)) - 1) << lsb
    return mask


def place(reg, **values):
    word = 0
    for name, value in values.items():
        msb, lsb = reg.fields[name]
        assert value < (1 << (msb - lsb + 1)), f"{name} value too wide"
        word |= value << lsb
    return word


def lanes(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        for name in INPUTS + ["sb_read_ready", "sb_report_valid", *REPORT]:
            getattr(dut, name).value = 0
        dut.dies_idle.value = 1
        dut.tables_ready.value = 1
        dut.rst_n.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start(start_high=False))
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.pulses = {name: 0 for name in PULSES}
        self.wait_states = 0
        self.reset_ready = 0
        self.superblocks = {
            sb: {
                "count": random.getrandbits(22),
                "state": random.randrange(8),
                "protected": random.getrandbits(1),
                "generation": random.getrandbits(8),
                "epoch": random.getrandbits(8),
            }
            for sb in range(NUM_SBS)
        }
        self.sb_requests = []
        self.read_ready_probability = 0.5
        self.answer_latency = (1, 4)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.tracker())

    async def monitor(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                if int(dut.apb_pready.value):
                    self.reset_ready += 1
                assert int(dut.irq.value) == 0, "o_irq high in reset"
                for name in PULSES:
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
                continue
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and not int(dut.apb_pready.value):
                self.wait_states += 1
            for name in PULSES:
                self.pulses[name] += int(getattr(dut, name).value)

    async def tracker(self):
        """The valid tracker's read port: takes a read at random and answers it some cycles later."""
        dut = self.dut
        answers = {}
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            dut.sb_report_valid.value = 0
            if not int(dut.rst_n.value):
                answers.clear()
                dut.sb_read_ready.value = 0
                continue
            if cycle in answers:
                info = self.superblocks[answers.pop(cycle)]
                dut.sb_report_valid.value = 1
                dut.report_sb.value = self.sb_requests[-1]
                dut.report_count.value = info["count"]
                dut.report_state.value = info["state"]
                dut.report_protected.value = info["protected"]
                dut.report_generation.value = info["generation"]
                dut.report_epoch.value = info["epoch"]
            ready = int(random.random() < self.read_ready_probability)
            dut.sb_read_ready.value = ready
            if ready and int(dut.sb_read_valid.value):
                sb = int(dut.sb_read_sb.value)
                assert sb < NUM_SBS, f"read of superblock {sb}"
                assert not answers, "a second read before the first was answered"
                self.sb_requests.append(sb)
                answers[cycle + random.randint(*self.answer_latency)] = sb

    async def sb_info(self, limit=200):
        for _ in range(limit):
            word = await self.read(offset_of("SB_INFO"))
            if not word >> 31:
                return word
        raise AssertionError("SB_INFO stayed busy")

    def info_word(self, sb):
        info = self.superblocks[sb]
        reg = REGISTERS[offset_of("SB_INFO")]
        return place(reg, count=info["count"], state=info["state"], protected=info["protected"])

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles, rising=False)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    async def read(self, offset, error=False):
        return await self.apb.read(offset, error_expected=error)

    async def write(self, offset, value, strb=0xF, error=False):
        await self.apb.write(offset, value, strb=strb, error_expected=error)

    async def pulse(self, name, **payload):
        await FallingEdge(self.dut.clk)
        for key, value in payload.items():
            getattr(self.dut, key).value = value
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def expect(self, name, value):
        reg = REGISTERS[offset_of(name)]
        got = await self.read(offset_of(name))
        assert got == value, f"{reg.name} reads {got:#x}, expected {value:#x}"

    async def check_pulses(self, **expected):
        await ClockCycles(self.dut.clk, 3, rising=False)
        for name in PULSES:
            assert self.pulses[name] == expected.get(name, 0), (
                f"{name} pulsed {self.pulses[name]} times, expected {expected.get(name, 0)}"
            )

    def finish(self):
        assert self.wait_states == 0, f"{self.wait_states} wait states"
        assert self.reset_ready == 0, f"PREADY high in {self.reset_ready} reset cycles"


async def start(dut):
    random.seed(SEED)
    bench = Bench(dut)
    await bench.reset(cycles=5)
    return bench


@cocotb.test(timeout_time=500, timeout_unit="us")
async def reset_values(dut):
    bench = await start(dut)
    for offset, reg in REGISTERS.items():
        await bench.expect(reg.name, reg.reset)
    for name, port in CONFIG_PORTS.items():
        got = int(getattr(dut, port).value)
        assert got == REGISTERS[offset_of(name)].reset, f"{port} is {got:#x} after reset"
    await bench.check_pulses()
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def rw_registers(dut):
    bench = await start(dut)
    model = {reg.name: reg.reset for reg in REGISTERS.values() if reg.access == "RW"}
    rw = [offset for offset, reg in REGISTERS.items() if reg.access == "RW"]
    for _ in range(12):
        for offset in rw:
            reg = REGISTERS[offset]
            value = random.getrandbits(32)
            strb = random.choice([0xF, 0x0, random.randrange(16)])
            await bench.write(offset, value, strb=strb)
            old = model[reg.name]
            model[reg.name] = ((old & ~lanes(strb)) | (value & lanes(strb))) & field_mask(reg)
            await bench.expect(reg.name, model[reg.name])

    # nothing written through another offset
    for offset in rw:
        name = REGISTERS[offset].name
        await bench.expect(name, model[name])
        if name not in CONFIG_PORTS:
            continue
        got = int(getattr(dut, CONFIG_PORTS[name]).value)
        assert got == model[name], f"{CONFIG_PORTS[name]} output {got:#x}, register {model[name]:#x}"
    await bench.check_pulses()
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def ro_registers(dut):
    bench = await start(dut)

    # writes to RO registers are ignored without an error
    for offset, reg in REGISTERS.items():
        if reg.access == "RO":
            await bench.write(offset, random.getrandbits(32))
            await bench.expect(reg.name, reg.reset)

    # values from the units
    for _ in range(8):
        values = {
            "root_sb": random.getrandbits(1),
            "dies_idle": random.getrandbits(1),
            "gc_active": random.getrandbits(1),
            "throttled": random.getrandbits(1),
            "checkpointing": random.getrandbits(1),
            "free_pool": random.getrandbits(11),
            "quarantined": random.getrandbits(11),
            "stream_open": random.getrandbits(3),
            "hot_wl": random.getrandbits(10),
            "hot_sb": random.getrandbits(10),
            "cold_wl": random.getrandbits(10),
            "cold_sb": random.getrandbits(10),
            "gc_wl": random.getrandbits(10),
            "gc_sb": random.getrandbits(10),
            "checkpoint_seq": random.getrandbits(32),
            "root_seq": random.getrandbits(32),
            "next_seq": random.getrandbits(32),
        }
        for name, value in values.items():
            getattr(dut, name).value = value
        status = REGISTERS[offset_of("STATUS")]
        hot, cold, gc = (REGISTERS[offset_of(name)] for name in ("STREAM_HOT", "STREAM_COLD", "STREAM_GC"))
        await bench.expect(
            "STATUS",
            place(
                status,
                ROOT_SB=values["root_sb"],
                DIES_IDLE=values["dies_idle"],
                GC_ACTIVE=values["gc_active"],
                THROTTLED=values["throttled"],
                CHECKPOINTING=values["checkpointing"],
            ),
        )
        await bench.expect("FREE_POOL", values["free_pool"])
        await bench.expect("QUARANTINED", values["quarantined"])
        for index, (name, reg) in enumerate((("hot", hot), ("cold", cold), ("gc", gc))):
            word = place(reg, open=values["stream_open"] >> index & 1, wl=values[f"{name}_wl"], sb=values[f"{name}_sb"])
            await bench.expect(reg.name, word)
        await bench.expect("CHECKPOINT_SEQ", values["checkpoint_seq"])
        await bench.expect("ROOT_SEQ", values["root_seq"])
        await bench.expect("NEXT_SEQ", values["next_seq"])

    # error details hold the last report
    dram_info = REGISTERS[offset_of("ERR_DRAM_INFO")]
    media_info = REGISTERS[offset_of("ERR_MEDIA_INFO")]
    for number in range(6):
        write, ident, addr = number % 2, random.getrandbits(6), random.getrandbits(34)
        prefix = "dram_write_error" if write else "dram_read_error"
        await bench.pulse(f"{prefix}_valid", **{f"{prefix}_id": ident, f"{prefix}_addr": addr})
        getattr(dut, f"{prefix}_addr").value = random.getrandbits(34)
        await bench.expect("ERR_DRAM_ADDR", addr & 0xFFFF_FFFF)
        await bench.expect("ERR_DRAM_INFO", place(dram_info, write=write, id=ident, addr=addr >> 32))

        unit, result, ppa = random.randrange(7), random.randrange(5), random.getrandbits(31)
        await bench.pulse("media_error_valid", media_error_unit=unit, media_error_result=result, media_error_ppa=ppa)
        dut.media_error_ppa.value = random.getrandbits(31)
        await bench.expect("ERR_MEDIA_PPA", ppa)
        await bench.expect("ERR_MEDIA_INFO", place(media_info, unit=unit, result=result))

    # a read and a write error in one cycle: the write's details are kept
    ident, addr = random.getrandbits(6), random.getrandbits(34)
    dut.dram_read_error_id.value = random.getrandbits(6)
    dut.dram_read_error_addr.value = random.getrandbits(34)
    await bench.pulse("dram_read_error_valid", dram_write_error_valid=1, dram_write_error_id=ident, dram_write_error_addr=addr)
    dut.dram_write_error_valid.value = 0
    await bench.expect("ERR_DRAM_ADDR", addr & 0xFFFF_FFFF)
    await bench.expect("ERR_DRAM_INFO", place(dram_info, write=1, id=ident, addr=addr >> 32))
    await bench.check_pulses()
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def unmapped_offsets(dut):
    bench = await start(dut)
    rw = {offset: random.getrandbits(32) & field_mask(reg) for offset, reg in REGISTERS.items() if reg.access == "RW"}
    for offset, value in rw.items():
        await bench.write(offset, value)

    for offset in range(0, 0x1000, 4):
        if offset in REGISTERS:
            continue
        got = await bench.read(offset, error=True)
        assert got == 0, f"unmapped offset {offset:#05x} reads {got:#x}"
        await bench.write(offset, 0xFFFF_FFFF, error=True)

    # misaligned addresses next to registers
    for offset in sorted(REGISTERS):
        for low in (1, 2, 3):
            got = await bench.read(offset + low, error=True)
            assert got == 0, f"misaligned {offset + low:#05x} reads {got:#x}"
            await bench.write(offset + low, 0xFFFF_FFFF, error=True)

    for offset, value in rw.items():
        await bench.expect(REGISTERS[offset].name, value)
    await bench.expect("CONTROL", 0)
    await bench.expect("STATUS", REGISTERS[offset_of("STATUS")].reset)
    await bench.check_pulses()
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def format_control(dut):
    bench = await start(dut)
    control = offset_of("CONTROL")

    # a request while tables clear waits for them
    dut.tables_ready.value = 0
    await bench.write(control, FORMAT | PRECLEARED)
    await bench.expect("CONTROL", FORMAT | PRECLEARED)
    await bench.expect("STATUS", 0x100 | FORMATTING)
    await bench.check_pulses()
    dut.tables_ready.value = 1
    await bench.check_pulses(format_start=1)
    assert int(dut.format_precleared.value) == 1

    # refused while format runs, and layout writes ignored
    await bench.write(control, FORMAT)
    await bench.check_pulses(format_start=1, command_error=1)
    await bench.write(control, MOUNT)
    await bench.check_pulses(format_start=1, command_error=2)
    await bench.write(control, CHECKPOINT)
    await bench.check_pulses(format_start=1, command_error=3)
    await bench.write(offset_of("MAP_BASE"), 0x1234)
    await bench.expect("MAP_BASE", 0)
    await bench.write(offset_of("GC_START"), 20)
    await bench.expect("GC_START", 20)

    # format done mounts the block
    await bench.pulse("format_done")
    await bench.expect("STATUS", 0x100 | MOUNTED)
    await bench.expect("CONTROL", 0)
    assert int(dut.mounted.value) == 1
    await bench.write(offset_of("SCRATCH_BASE"), 0x55)
    await bench.expect("SCRATCH_BASE", 0)

    # mounted: format and mount refused, checkpoint accepted
    await bench.write(control, FORMAT)
    await bench.write(control, MOUNT)
    await bench.check_pulses(format_start=1, command_error=5)
    await bench.write(control, CHECKPOINT)
    await bench.check_pulses(format_start=1, command_error=5, checkpoint_start=1)

    # one request held while a checkpoint runs
    dut.checkpointing.value = 1
    await bench.write(control, CHECKPOINT)
    await bench.write(control, CHECKPOINT)
    await bench.expect("CONTROL", CHECKPOINT)
    await bench.expect("STATUS", 0x100 | MOUNTED | CHECKPOINTING | CHECKPOINT_PENDING)
    await bench.check_pulses(format_start=1, command_error=5, checkpoint_start=1)
    dut.checkpointing.value = 0
    await bench.check_pulses(format_start=1, command_error=5, checkpoint_start=2)
    await bench.expect("CONTROL", 0)

    # byte lane 0 disabled: no request and no error
    await bench.write(control, CHECKPOINT, strb=0xE)
    await bench.check_pulses(format_start=1, command_error=5, checkpoint_start=2)

    # a stream stop
    await bench.pulse("stop_valid", stop_cause=2)
    await bench.expect("FATAL_CAUSE", 2)
    await bench.expect("STATUS", 0x100 | MOUNTED | STOPPED)
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mount_control(dut):
    bench = await start(dut)
    control = offset_of("CONTROL")

    # both in one write, and PRECLEARED alone, change nothing
    await bench.write(control, FORMAT | MOUNT)
    await bench.check_pulses(command_error=1)
    await bench.write(control, PRECLEARED)
    await bench.expect("CONTROL", 0)
    await bench.check_pulses(command_error=1)
    await bench.write(control, CHECKPOINT)
    await bench.check_pulses(command_error=2)

    # a failed mount leaves the block unmounted with its cause
    await bench.write(control, MOUNT)
    await bench.check_pulses(command_error=2, mount_start=1)
    await bench.expect("STATUS", 0x100 | MOUNTING)
    await bench.expect("CONTROL", MOUNT)
    await bench.pulse("mount_fail", mount_cause=3)
    await bench.expect("FATAL_CAUSE", 3)
    await bench.expect("STATUS", 0x100)
    assert int(dut.mounted.value) == 0

    # a failed format likewise
    await bench.write(control, FORMAT)
    await bench.check_pulses(command_error=2, mount_start=1, format_start=1)
    assert int(dut.format_precleared.value) == 0
    await bench.pulse("format_fail", format_cause=7)
    await bench.expect("FATAL_CAUSE", 7)
    await bench.expect("STATUS", 0x100)

    # mount again, with a cause on the port that means nothing without a failure
    dut.mount_cause.value = 5
    await bench.write(control, MOUNT)
    await bench.check_pulses(command_error=2, mount_start=2, format_start=1)
    await bench.expect("FATAL_CAUSE", 7)
    await bench.pulse("mount_done")
    await bench.expect("STATUS", 0x100 | MOUNTED)
    await bench.expect("FATAL_CAUSE", 7)
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def first_cycle_after_reset(dut):
    bench = await start(dut)
    gc_start = offset_of("GC_START")
    await bench.write(gc_start, 99)
    await bench.write(offset_of("MAP_BASE"), 0x777)
    await bench.write(offset_of("CONTROL"), FORMAT)
    await bench.check_pulses(format_start=1)

    # setup phase in the cycle whose closing edge first sees reset released
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    read = cocotb.start_soon(bench.read(gc_start))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    assert await read == REGISTERS[gc_start].reset
    await bench.expect("MAP_BASE", 0)
    await bench.expect("STATUS", 0x100)

    # a write whose access phase is the first cycle after reset
    await bench.write(gc_start, 55)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    write = cocotb.start_soon(bench.write(gc_start, 77))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.apb_psel.value) and not int(dut.apb_penable.value), "setup phase not in the last reset cycle"
    await write
    await bench.expect("GC_START", 77)

    # setup phase in the cycle after that edge, a write then a read back
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1
    await bench.write(gc_start, 42)
    await bench.expect("GC_START", 42)

    # the same for a request, which runs once the tables are ready
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1
    await bench.write(offset_of("CONTROL"), MOUNT)
    await bench.check_pulses(format_start=1, mount_start=1)
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def superblock_info(dut):
    bench = await start(dut)
    select = offset_of("SB_SELECT")

    # each selection is read from the tracker and shown once the answer is in
    for sb in random.sample(range(NUM_SBS), 12) + [0, NUM_SBS - 1]:
        await bench.write(select, sb)
        await bench.expect("SB_SELECT", sb)
        assert await bench.sb_info() == bench.info_word(sb), f"SB_INFO of superblock {sb}"
        assert bench.sb_requests[-1] == sb, f"tracker read {bench.sb_requests[-1]}, selected {sb}"

    # busy while a slow answer is on its way, the previous answer kept meanwhile
    bench.answer_latency = (40, 40)
    previous = bench.info_word(NUM_SBS - 1)
    await bench.write(select, 7)
    word = await bench.read(offset_of("SB_INFO"))
    assert word == previous | 1 << 31, f"SB_INFO {word:#x} while busy"
    assert await bench.sb_info() == bench.info_word(7)

    # a newer selection makes the slow answer stale
    await bench.write(select, 9)
    await bench.write(select, 12)
    assert await bench.sb_info() == bench.info_word(12)
    assert bench.sb_requests[-2:] == [9, 12], bench.sb_requests[-2:]
    await ClockCycles(dut.clk, 50, rising=False)
    await bench.expect("SB_INFO", bench.info_word(12))

    # a newer selection while the tracker holds off the read of the older one
    bench.answer_latency = (1, 4)
    bench.read_ready_probability = 0.0
    await bench.write(select, 3)
    await ClockCycles(dut.clk, 4, rising=False)
    await bench.write(select, 4)
    await ClockCycles(dut.clk, 4, rising=False)
    bench.read_ready_probability = 0.5
    assert await bench.sb_info() == bench.info_word(4)
    assert bench.sb_requests[-2:] == [3, 4], bench.sb_requests[-2:]
    bench.answer_latency = (40, 40)
    requests = len(bench.sb_requests)

    # a number past the last superblock reads 0 at once, also over a stale answer
    await bench.write(select, 20)
    await bench.write(select, NUM_SBS + 8)
    await bench.expect("SB_SELECT", NUM_SBS + 8)
    await bench.expect("SB_INFO", 0)
    await ClockCycles(dut.clk, 50, rising=False)
    await bench.expect("SB_INFO", 0)
    assert len(bench.sb_requests) == requests + 1, "a read past the last superblock reached the tracker"

    # reset forgets the selection
    bench.answer_latency = (1, 4)
    await bench.write(select, 5)
    await bench.sb_info()
    await bench.reset()
    await bench.expect("SB_SELECT", 0)
    await bench.expect("SB_INFO", 0)
    await ClockCycles(dut.clk, 10, rising=False)
    assert len(bench.sb_requests) == requests + 2, "a read issued after reset"
    await bench.check_pulses()
    bench.finish()


def pack_stats(values):
    word = 0
    for _, field, width in STATS:
        value = values.get(field, 0)
        assert value < (1 << width), f"{field} count {value} too wide"
        word = (word << width) | value
    return word


def pack_errors(values):
    word = 0
    for field, _ in ERROR_EVENTS:
        word = (word << 1) | values.get(field, 0)
    return word


def parse_header():
    """Registers of the C header: name to offset, access, reset (None for parameters), mask, fields."""
    text = HEADER.read_text()
    defines = dict(re.findall(r"^#define\s+(\w+)\s+(.+?)\s*$", text, re.MULTILINE))
    number = lambda value: int(value.rstrip("u"), 0)
    regs = {}
    for macro, value in defines.items():
        if not macro.endswith("_OFFSET"):
            continue
        name = macro[len("DCF_"):-len("_OFFSET")]
        prefix = f"DCF_{name}_"
        fields = {}
        for other, text_value in defines.items():
            if other.startswith(prefix) and other.endswith("_SHIFT"):
                field = other[len(prefix):-len("_SHIFT")]
                fields[field] = (number(text_value), number(defines[f"{prefix}{field}_MASK"]))
        regs[name] = {
            "offset": number(value),
            "access": defines[f"{prefix}ACCESS"].removeprefix("DCF_ACCESS_"),
            "reset": number(defines[f"{prefix}RESET"]) if f"{prefix}RESET" in defines else None,
            "mask": number(defines[f"{prefix}MASK"]),
            "fields": fields,
        }
    bits = {macro[len("DCF_INT_"):]: value for macro, value in defines.items()
            if re.fullmatch(r"DCF_INT_[A-Z_]+", macro) and value.startswith("(1u")}
    return regs, {name: int(re.search(r"<<\s*(\d+)", value).group(1)) for name, value in bits.items()}


PARAMETERS = {"NUM_DIES": NUM_DIES, "NUM_PLANES": NUM_PLANES, "NUM_SBS": NUM_SBS, "NUM_WLS": NUM_WLS,
              "NUM_LBAS": NUM_LBAS}


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def header_registers(dut):
    bench = await start(dut)
    regs, bits = parse_header()

    # the header against the register map typed from the specification
    assert {name: reg["offset"] for name, reg in regs.items()} == {
        reg.name: offset for offset, reg in REGISTERS.items()}, "header offsets differ from the register map"
    assert bits == INT_BITS, f"header interrupt bits {bits}"

    # reset values
    for name, reg in regs.items():
        expected = reg["reset"]
        if expected is None:
            assert reg["fields"] and set(reg["fields"]) <= set(PARAMETERS), f"{name} has no reset value"
            expected = sum(PARAMETERS[field] << shift for field, (shift, _) in reg["fields"].items())
        got = await bench.read(reg["offset"])
        assert got == expected, f"{name} at {reg['offset']:#05x} reads {got:#x} after reset, expected {expected:#x}"

    # every offset outside the header answers PSLVERR
    listed = {reg["offset"] for reg in regs.values()}
    for offset in range(0, 0x1000, 4):
        if offset not in listed:
            assert await bench.read(offset, error=True) == 0
            await bench.write(offset, random.getrandbits(32), error=True)

    # access types
    values = {name: await bench.read(reg["offset"]) for name, reg in regs.items()}
    for name, reg in regs.items():
        if reg["access"] == "RO":
            # SB_SELECT writes above start tracker reads, so SB_INFO is read once settled
            before = await bench.sb_info() if name == "SB_INFO" else await bench.read(reg["offset"])
            await bench.write(reg["offset"], ~before & 0xFFFF_FFFF, strb=random.choice([0xF, 0x5, 0xA]))
            got = await bench.read(reg["offset"])
            assert got == before, f"RO {name} changed from {before:#x} to {got:#x} by a write"
        elif reg["access"] == "RW":
            model = values[name]
            for _ in range(6):
                value, strb = random.getrandbits(32), random.randrange(16)
                await bench.write(reg["offset"], value, strb=strb)
                model = ((model & ~lanes(strb)) | (value & lanes(strb))) & reg["mask"]
                got = await bench.read(reg["offset"])
                assert got == model, f"RW {name} reads {got:#x} after a write, expected {model:#x}"
            await bench.write(reg["offset"], values[name])

    # W1S, each with the register that shows the set bits
    status = regs["INT_STATUS"]
    for name, reg in regs.items():
        if reg["access"] != "W1S":
            continue
        if name == "INT_SET":
            for strb in (0x0, 0x1, 0x2, 0x3):
                await bench.write(status["offset"], 0xFFFF)
                value = random.getrandbits(16) | 0x0101
                await bench.write(reg["offset"], value, strb=strb)
                expected = value & lanes(strb) & status["mask"]
                got = await bench.read(status["offset"])
                assert got == expected, f"INT_SET {value:#x} strobe {strb:#x} set INT_STATUS {got:#x}"
                assert await bench.read(reg["offset"]) == 0, "INT_SET does not read 0"
            await bench.write(status["offset"], 0xFFFF)
        elif name == "CONTROL":
            dut.tables_ready.value = 0
            bit = reg["fields"]["FORMAT"][1]
            await bench.write(reg["offset"], bit, strb=0xE)
            assert await bench.read(reg["offset"]) == 0, "CONTROL set through a disabled lane"
            await bench.write(reg["offset"], bit)
            assert await bench.read(reg["offset"]) == bit, "CONTROL FORMAT not set"
            await bench.write(reg["offset"], 0)
            assert await bench.read(reg["offset"]) == bit, "CONTROL bit cleared by writing 0"
            await bench.reset()
            dut.tables_ready.value = 1
        else:
            raise AssertionError(f"no check for the W1S register {name}")

    # W1C
    for name, reg in regs.items():
        if reg["access"] != "W1C":
            continue
        assert name == "INT_STATUS", f"no way to set the W1C register {name}"
        for _ in range(6):
            await bench.write(regs["INT_SET"]["offset"], 0xFFFF)
            value, strb = random.getrandbits(32), random.randrange(16)
            await bench.write(reg["offset"], value, strb=strb)
            expected = reg["mask"] & ~(value & lanes(strb))
            got = await bench.read(reg["offset"])
            assert got == expected, f"W1C {name} {value:#x} strobe {strb:#x} left {got:#x}, expected {expected:#x}"
        await bench.write(reg["offset"], 0xFFFF)
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def statistics(dut):
    bench = await start(dut)
    LAG = 8
    counts = {name: 0 for name in ERRORS + tuple(name for name, _, _ in STATS)}
    history = []
    stop = False

    async def drive():
        while not stop:
            await FallingEdge(dut.clk)
            stats = {}
            for _, field, width in STATS:
                if random.random() < 0.4:
                    stats[field] = random.randrange(1 << width)
            errors = {field: int(random.random() < 0.2) for field, _ in ERROR_EVENTS}
            dram_read = int(random.random() < 0.2)
            dram_write = int(random.random() < 0.2)
            dut.stat_events.value = pack_stats(stats)
            dut.error_events.value = pack_errors(errors)
            dut.dram_read_error_valid.value = dram_read
            dut.dram_write_error_valid.value = dram_write
            for name, field, _ in STATS:
                counts[name] = (counts[name] + stats.get(field, 0)) & 0xFFFF_FFFF
            for field, name in ERROR_EVENTS:
                counts[name] += errors[field]
            counts["ERR_DRAM_READ"] += dram_read
            counts["ERR_DRAM_WRITE"] += dram_write
            history.append(dict(counts))
        await FallingEdge(dut.clk)
        dut.stat_events.value = 0
        dut.error_events.value = 0
        dut.dram_read_error_valid.value = 0
        dut.dram_write_error_valid.value = 0

    # reads in mid-traffic give a count between the one before the read and the one after it
    driver = cocotb.start_soon(drive())
    for _ in range(120):
        name = random.choice(list(counts))
        # a few cycles of lag between an event and its count are allowed
        before = history[-LAG][name] if len(history) >= LAG else 0
        got = await bench.read(offset_of(name))
        after = history[-1][name]
        assert before <= got <= after, f"{name} reads {got} in traffic, model {before} to {after}"
    stop = True
    await driver
    await ClockCycles(dut.clk, 4, rising=False)
    for name, count in counts.items():
        await bench.expect(name, count)
    assert all(counts[name] for name in counts), "an event kind was never driven"

    # events held through a reset are not counted, and counting starts again after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.stat_events.value = pack_stats({field: (1 << width) - 1 for _, field, width in STATS})
    dut.error_events.value = pack_errors({field: 1 for field, _ in ERROR_EVENTS})
    dut.dram_read_error_valid.value = 1
    dut.dram_write_error_valid.value = 1
    await ClockCycles(dut.clk, 4, rising=False)
    dut.rst_n.value = 1
    dut.stat_events.value = 0
    dut.error_events.value = 0
    dut.dram_read_error_valid.value = 0
    dut.dram_write_error_valid.value = 0
    for name in counts:
        await bench.expect(name, 0)
        counts[name] = 0
    stop = False
    driver = cocotb.start_soon(drive())
    await ClockCycles(dut.clk, 300, rising=False)
    stop = True
    await driver
    await ClockCycles(dut.clk, 4, rising=False)
    for name, count in counts.items():
        await bench.expect(name, count)
    bench.finish()

@cocotb.test(timeout_time=2000, timeout_unit="us")
async def interrupts(dut):
    bench = await start(dut)
    status, enable, set_ = offset_of("INT_STATUS"), offset_of("INT_ENABLE"), offset_of("INT_SET")
    control = offset_of("CONTROL")

    async def check(expected, mask):
        await ClockCycles(dut.clk, 3, rising=False)
        got = await bench.read(status)
        assert got == expected, f"INT_STATUS {got:#06x}, expected {expected:#06x}"
        await ClockCycles(dut.clk, 2, rising=False)
        irq = int(dut.irq.value)
        assert irq == int(bool(expected & mask)), f"o_irq {irq} with status {expected:#06x} enable {mask:#06x}"

    async def pulse_events(stats=None, errors=None):
        await FallingEdge(dut.clk)
        dut.stat_events.value = pack_stats(stats or {})
        dut.error_events.value = pack_errors(errors or {})
        await FallingEdge(dut.clk)
        dut.stat_events.value = 0
        dut.error_events.value = 0

    async def mount():
        await bench.write(control, MOUNT)
        await ClockCycles(dut.clk, 3, rising=False)
        await bench.pulse("mount_done")

    # one way to raise each event, the block unmounted before each
    async def raise_event(name):
        if name == "MOUNT_DONE":
            await mount()
        elif name == "MOUNT_FAIL":
            await bench.write(control, FORMAT)
            await ClockCycles(dut.clk, 3, rising=False)
            await bench.pulse("format_fail", format_cause=6)
        elif name == "CHECKPOINT_DONE":
            await bench.pulse("checkpoint_done")
        elif name == "CHECKPOINT_FAIL":
            await bench.pulse("checkpoint_fail")
        elif name == "DRAM_ERROR":
            await bench.pulse(random.choice(("dram_read_error_valid", "dram_write_error_valid")))
        elif name in ("ECC_CORRECTED", "ECC_DOUBLE", "PROGRAM_FAIL", "ERASE_FAIL", "UNCORRECTABLE",
                      "SUMMARY_LOST"):
            await pulse_events(errors={name.lower(): 1})
        elif name == "POISONED":
            await pulse_events(stats={"poisoned": random.randint(1, 7)})
        elif name == "QUARANTINE":
            await mount()
            await ClockCycles(dut.clk, 3, rising=False)
            await bench.write(status, 0xFFFF)
            dut.quarantined.value = int(dut.quarantined.value) + 1
        elif name == "FREE_LOW":
            dut.free_pool.value = REGISTERS[offset_of("RESERVE")].reset + 1
            await mount()
            await ClockCycles(dut.clk, 3, rising=False)
            await bench.write(status, 0xFFFF)
            dut.free_pool.value = REGISTERS[offset_of("RESERVE")].reset
        elif name == "FATAL":
            await bench.pulse("stop_valid", stop_cause=2)
        elif name == "COMMAND_ERROR":
            await bench.write(control, CHECKPOINT)
        else:
            raise AssertionError(f"no way to raise {name}")

    for name, bit in INT_BITS.items():
        dut.quarantined.value = 0
        dut.free_pool.value = NUM_SBS - 2
        await bench.reset()
        mask = random.getrandbits(16) | (1 << bit) if random.random() < 0.7 else random.getrandbits(16) & ~(1 << bit)
        await bench.write(enable, mask)
        await check(0, mask)
        await raise_event(name)
        await check(1 << bit, mask)

        # masked and unmasked
        await bench.write(enable, mask ^ (1 << bit))
        await check(1 << bit, mask ^ (1 << bit))
        await bench.write(enable, mask)

        # a clear through a disabled lane, then a clear of another bit, then its own
        await bench.write(status, 1 << bit, strb=0xF & ~(1 << (bit // 8)))
        await check(1 << bit, mask)
        await bench.write(status, 0xFFFF & ~(1 << bit))
        await check(1 << bit, mask)
        await bench.write(status, 1 << bit)
        await check(0, mask)

    # a pool that stays low raises once, quarantines rebuilt before mount raise nothing, and neither
    # does a fall of the quarantined count
    dut.free_pool.value = 0
    dut.quarantined.value = 3
    await bench.reset()
    await ClockCycles(dut.clk, 3, rising=False)
    dut.quarantined.value = 5
    await mount()
    await check((1 << INT_BITS["MOUNT_DONE"]) | (1 << INT_BITS["FREE_LOW"]), 0)
    await bench.write(enable, 0xFFFF)
    await bench.write(status, 0xFFFF)
    dut.quarantined.value = 2
    await pulse_events(stats={"host_reads": 1, "slots_data": 9})
    await check(0, 0xFFFF)

    # an event in the same cycle as the clear leaves its bit set
    await FallingEdge(dut.clk)
    dut.checkpoint_done.value = 1
    await bench.write(status, 1 << INT_BITS["CHECKPOINT_DONE"])
    dut.checkpoint_done.value = 0
    await check(1 << INT_BITS["CHECKPOINT_DONE"], 0xFFFF)
    await bench.write(status, 0xFFFF)
    await check(0, 0xFFFF)

    # INT_SET sets any bit, enabled or not, and reset clears status and enable
    for _ in range(8):
        mask, value = random.getrandbits(16), random.getrandbits(16)
        await bench.write(enable, mask)
        await bench.write(set_, value)
        await check(value, mask)
        await bench.write(status, 0xFFFF)
    await bench.write(set_, 0xFFFF)
    await bench.write(enable, 0xFFFF)
    await check(0xFFFF, 0xFFFF)
    await bench.reset()
    await bench.expect("INT_ENABLE", 0)
    await check(0, 0)
    bench.finish()


def test_apb_regs():
    parameters = {
        "NUM_DIES": NUM_DIES,
        "NUM_PLANES": NUM_PLANES,
        "NUM_SBS": NUM_SBS,
        "NUM_WLS": NUM_WLS,
        "NUM_LBAS": NUM_LBAS,
    }
    shell = Path(__file__).with_name("tb_apb_regs.sv")
    run_unit("tb_apb_regs", "test_apb_regs", "unit_regs", ["regs.f"], [shell], parameters, seed=SEED, expected=11)


def test_header_current(tmp_path):
    generated = tmp_path / "dcf_regs.h"
    subprocess.run(["python3", str(REPO / "scripts" / "gen_regs_header.py"), "--output", str(generated)], check=True)
    assert generated.read_text() == HEADER.read_text(), "include/dcf_regs.h differs from the generator's output"
    compiler = shutil.which("cc")
    assert compiler, "no C compiler to check the header"
    subprocess.run([compiler, "-fsyntax-only", "-Wall", "-Werror", "-x", "c", str(HEADER)], check=True)
