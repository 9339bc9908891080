import re
from pathlib import Path

import pytest
import cocotb

from tb.env import Environment
from tb.formats import (
    DIE_ERASE,
    DIE_ERASE_FAIL,
    DIE_OK,
    DIE_PROGRAM,
    DIE_PROGRAM_FAIL,
    DIE_READ,
    DIE_UNCORRECTABLE,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    SOURCE_DRAM,
    SOURCE_HANDLE,
    SOURCE_PAD,
    STATUS_NOT_READY,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    STATUS_UNWRITTEN,
    UNIT_ALLOC,
    UNIT_CKPT,
    UNIT_GC,
    Ppa,
)
from tb.model import Geometry, stream_order
from tb.regs import CONTROL_MOUNT, status_bit, stream_fields
from tb.runner import cocotb_cases, run_top

GEOMETRY = Geometry(dies=4, planes=2, sbs=32, wls=6, lbas=8192)
HEADER = Path(__file__).resolve().parents[2] / "include" / "dcf_regs.h"
ROOT_SBS = 2
LINE = 16
WAIT = 200_000
MOUNT_WAIT = 400_000
FATAL_NO_ROOT = 3

# more LBAs than one superblock holds, and the overwrites placed in each way against the walk
FILL_LBAS = 640
RACES = 8

STATISTICS = [
    "HOST_READS",
    "HOST_WRITES",
    "HOST_TRIMS",
    "HOST_FLUSHES",
    "HOST_READ_BLOCKS",
    "HOST_WRITE_BLOCKS",
    "SLOTS_DATA",
    "SLOTS_RELOCATION",
    "SLOTS_PADDING",
    "SLOTS_SUMMARY",
    "SLOTS_CHECKPOINT",
    "NAND_READS",
    "NAND_PROGRAMS",
    "NAND_ERASES",
    "RELOCATIONS",
    "CAS_FAILED",
    "POISONED",
    "MAP_HITS",
    "MAP_MISSES",
]
ERRORS = [
    "ERR_DRAM_READ",
    "ERR_DRAM_WRITE",
    "ERR_ECC_CORRECTED",
    "ERR_ECC_DOUBLE",
    "ERR_PROGRAM_FAIL",
    "ERR_ERASE_FAIL",
    "ERR_UNCORRECTABLE",
    "ERR_SUMMARY_LOST",
]


def read_header():
    """Offset, access, reset and mask of every register, and the INT_STATUS bits, from the C header."""
    defines = dict(re.findall(r"#define DCF_(\w+)\s+(.+)", HEADER.read_text()))
    access_codes = {"DCF_ACCESS_RO": "RO", "DCF_ACCESS_RW": "RW", "DCF_ACCESS_W1C": "W1C", "DCF_ACCESS_W1S": "W1S"}
    registers = {}
    for key, value in defines.items():
        if not key.endswith("_OFFSET"):
            continue
        name = key[: -len("_OFFSET")]
        reset = defines.get(f"{name}_RESET")
        registers[name] = {
            "offset": int(value.rstrip("u"), 16),
            "access": access_codes[defines[f"{name}_ACCESS"]],
            "reset": None if reset is None else int(reset.rstrip("u"), 16),
            "mask": int(defines[f"{name}_MASK"].rstrip("u"), 16),
        }
    bits = {}
    for key, value in defines.items():
        match = re.fullmatch(r"\(1u << (\d+)\)", value.strip())
        if key.startswith("INT_") and match:
            bits[key[len("INT_") :]] = 1 << int(match.group(1))
    return registers, bits


REGISTERS, INT_BITS = read_header()


def parameter_resets(geometry):
    """Registers that reset to the build parameters in their fields."""
    return {
        "GEOMETRY": (geometry.sbs << 16) | (geometry.planes << 8) | geometry.dies,
        "WORD_LINES": geometry.wls,
        "LBAS": geometry.lbas,
    }


async def read(env, name):
    value = await env.regs.read_offset(REGISTERS[name]["offset"])
    env.check()
    return value


async def write(env, name, value, strb=-1):
    await env.regs.host.write(REGISTERS[name]["offset"], value, strb=strb)
    env.check()


async def irq_after(env, cycles=3):
    """o_irq once a register change has had time to reach it (one cycle after the change)."""
    await env.cycles(cycles)
    return env.value("o_irq")


async def expect_interrupt(env, name, enabled_before=0):
    """The event's INT_STATUS bit is set, o_irq follows INT_ENABLE, and a W1C clears both."""
    bit = INT_BITS[name]
    status = await read(env, "INT_STATUS")
    assert status & bit, f"INT_STATUS {status:#06x} lacks {name}"
    await write(env, "INT_ENABLE", enabled_before & ~bit)
    others = status & enabled_before & ~bit
    assert await irq_after(env) == int(bool(others)), f"o_irq wrong with {name} masked"
    await write(env, "INT_ENABLE", enabled_before | bit)
    assert await irq_after(env) == 1, f"o_irq low with {name} set and enabled"
    await write(env, "INT_STATUS", bit)
    status = await read(env, "INT_STATUS")
    assert not status & bit, f"W1C left {name} set in INT_STATUS {status:#06x}"
    assert await irq_after(env) == int(bool(status & (enabled_before | bit))), f"o_irq after clearing {name}"


class Tally:
    """Die commands and slots seen on the die command stream, and map fill error beats, since the last reset."""

    def __init__(self, env):
        self.env = env
        self.poisoned = 0
        env.dram.error_listeners.append(self._dram_error)

    def _dram_error(self, write, address, beats, axi_id):
        low = self.env.layout.MAP_BASE
        if not write and low <= address < low + 4 * self.env.geometry.lbas:
            self.poisoned += 4 * beats

    def commands(self):
        channels = self.env.channels
        return [command for command in channels.die_commands if command.epoch == channels.epoch]

    def statuses(self, result):
        epoch = self.env.channels.epoch
        return sum(1 for _, status in self.env.status_cycles if status.command.epoch == epoch and status.fields["result"] == result)

    def expected(self, gc_superblocks):
        """Counts by the register table: slots of stream programs by source, the GC stream's handle
        slots as relocations, every slot of a checkpoint program, and roots as programs only."""
        counts = dict.fromkeys(["SLOTS_DATA", "SLOTS_RELOCATION", "SLOTS_PADDING", "SLOTS_SUMMARY", "SLOTS_CHECKPOINT"], 0)
        counts["NAND_READS"] = counts["NAND_PROGRAMS"] = counts["NAND_ERASES"] = 0
        for command in self.commands():
            counts[{DIE_READ: "NAND_READS", DIE_PROGRAM: "NAND_PROGRAMS", DIE_ERASE: "NAND_ERASES"}[command.kind]] += 1
            if command.kind != DIE_PROGRAM:
                continue
            header = command.header
            sources = [beat["source"] for beat in command.beats]
            if header["unit"] == UNIT_ALLOC:
                handles = "SLOTS_RELOCATION" if header["block"] in gc_superblocks else "SLOTS_DATA"
                counts[handles] += sources.count(SOURCE_HANDLE)
                counts["SLOTS_PADDING"] += sources.count(SOURCE_PAD)
                counts["SLOTS_SUMMARY"] += sources.count(SOURCE_DRAM)
            elif header["unit"] == UNIT_CKPT and header["block"] >= ROOT_SBS:
                counts["SLOTS_CHECKPOINT"] += len(sources)
        return counts


async def read_all(env, names):
    return {name: await read(env, name) for name in names}


async def gc_superblock(env):
    return stream_fields(await read(env, "STREAM_GC"))["sb"]


async def formatted(dut, precleared=None):
    env = Environment(dut)
    await env.start()
    await env.reset()
    tally = Tally(env)
    await env.format(precleared=precleared)
    return env, tally


async def complete(env, command, timeout=WAIT):
    await env.wait_until(lambda: command.completed is not None, timeout, command.describe(), step=4)
    return command


async def compare_statistics(env, tally, gc_superblocks, map_floor):
    """Every statistic against the testbench's own counts. Map hits and misses depend on the cache
    contents, which the ports do not show, so only their sum is bounded from below."""
    seen = await read_all(env, STATISTICS + ERRORS)
    succeed, fail, either = env.model.relocation_outcomes()
    expected = {
        "HOST_READS": env.host.tally["reads"],
        "HOST_WRITES": env.host.tally["writes"],
        "HOST_TRIMS": env.host.tally["trims"],
        "HOST_FLUSHES": env.host.tally["flushes"],
        "HOST_READ_BLOCKS": env.host.tally["read_blocks"],
        "HOST_WRITE_BLOCKS": env.host.tally["write_blocks"],
        "POISONED": tally.poisoned,
        "ERR_PROGRAM_FAIL": tally.statuses(DIE_PROGRAM_FAIL),
        "ERR_ERASE_FAIL": tally.statuses(DIE_ERASE_FAIL),
        "ERR_UNCORRECTABLE": tally.statuses(DIE_UNCORRECTABLE),
        "ERR_DRAM_READ": sum(1 for kind, *_ in env.dram.error_log if kind == "read"),
        "ERR_DRAM_WRITE": sum(1 for kind, *_ in env.dram.error_log if kind == "write"),
        "ERR_SUMMARY_LOST": 0,
    }
    expected.update(tally.expected(gc_superblocks))
    problems = [f"{name} reads {seen[name]}, the testbench counted {value}" for name, value in expected.items() if seen[name] != value]

    # a relocation that raced a host change may land on either side
    relocations, failed = seen["RELOCATIONS"], seen["CAS_FAILED"]
    if relocations + failed != succeed + fail + either or not succeed <= relocations <= succeed + either:
        problems.append(
            f"RELOCATIONS reads {relocations} and CAS_FAILED {failed}, the model counts {succeed} relocations that "
            f"must succeed, {fail} that must fail and {either} that may do either"
        )
    assert not problems, "; ".join(problems)
    map_floor += succeed + fail + either
    assert seen["MAP_HITS"] + seen["MAP_MISSES"] >= map_floor, f"{seen['MAP_HITS']} hits and {seen['MAP_MISSES']} misses, fewer than {map_floor} map operations"
    return seen


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def register_resets_and_access(dut):
    """Reset value of every register in the header, then the access type of each: RW by byte lanes,
    RO ignoring writes without an error, W1S, W1C, and unmapped or misaligned offsets."""
    env = Environment(dut)
    await env.start()
    await env.reset()
    parameters = parameter_resets(env.geometry)
    problems = []
    for name, register in REGISTERS.items():
        value = await read(env, name)
        reset = register["reset"] if register["reset"] is not None else parameters[name]
        if value != reset:
            problems.append(f"{name} reads {value:#010x} after reset, the header gives {reset:#010x}")
    assert env.value("o_irq") == 0

    for name, register in REGISTERS.items():
        mask, offset, access = register["mask"], register["offset"], register["access"]
        before = await read(env, name)
        if access == "RO":
            await env.regs.write_offset(offset, ~before & 0xFFFF_FFFF)
            assert await read(env, name) == before, f"a write changed RO register {name}"
        elif access == "RW":
            pattern = env.rng.getrandbits(32) & mask
            await write(env, name, pattern)
            assert await read(env, name) == pattern, f"{name} did not keep {pattern:#010x}"
            await write(env, name, ~pattern & 0xFFFF_FFFF, strb=0b0101)
            lanes = 0x00FF_00FF
            want = ((~pattern & lanes) | (pattern & ~lanes)) & mask
            assert await read(env, name) == want, f"{name} byte lanes: expected {want:#010x}"
            await write(env, name, before)
        elif name == "INT_SET":
            await write(env, name, mask)
            assert await read(env, name) == 0, "INT_SET reads other than 0"
            status = await read(env, "INT_STATUS")
            assert status == REGISTERS["INT_STATUS"]["mask"], f"INT_SET left INT_STATUS {status:#06x}"
            await write(env, "INT_STATUS", 0x5555)
            assert await read(env, "INT_STATUS") == 0xAAAA, "W1C cleared other bits than written"
            await write(env, "INT_STATUS", 0xFFFF, strb=0b0010)
            assert await read(env, "INT_STATUS") == 0x00AA, "W1C acted outside the enabled lane"
            await write(env, "INT_STATUS", 0xFFFF)
            assert await read(env, "INT_STATUS") == 0

    # a CHECKPOINT request while unmounted is refused and raises COMMAND_ERROR
    await write(env, "CONTROL", REGISTERS["CONTROL"]["mask"] & (1 << 2))
    assert await read(env, "CONTROL") == 0, "a refused CONTROL request stayed set"
    await expect_interrupt(env, "COMMAND_ERROR")

    for offset in (0x0A4, 0x0FC, 0x130, 0x24C, 0x2FC, 0x30C, 0xFFC, 0x001, 0x202):
        value = await env.regs.read_offset(offset, error_expected=True)
        assert value == 0, f"unmapped offset {offset:#05x} read {value:#x}"
        await env.regs.write_offset(offset, 0xFFFF_FFFF, error_expected=True)
    for name, register in REGISTERS.items():
        # SB_INFO answers the superblock last written to SB_SELECT
        if register["access"] in ("RO", "W1C", "W1S") and register["reset"] is not None and name != "SB_INFO":
            value = await read(env, name)
            if value != register["reset"]:
                problems.append(f"{name} reads {value:#010x} at the end, the header gives {register['reset']:#010x}")
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def statistics_after_traffic(dut):
    """Traffic with backpressure, error completions and thresholds changed in mid-traffic, then every
    statistic read over APB and compared with what the testbench saw at the ports."""
    env, tally = await formatted(dut)
    gc_before = await gc_superblock(env)
    env.set_backpressure(host=0.7, dies=0.7, dram=0.8, interleave=True)
    host = env.host

    # MOUNT_DONE from format, held until cleared
    await expect_interrupt(env, "MOUNT_DONE")

    # reads and writes only, one lookup per read block and one update per write block
    start = await read_all(env, STATISTICS)
    for _ in range(60):
        op = env.rng.choice((OP_READ, OP_WRITE, OP_WRITE))
        count = env.rng.randint(1, 8)
        host.submit(op, env.rng.randrange(0, 2048 - count), count, cold=env.rng.random() < 0.3)
    await env.drain()
    middle = await read_all(env, STATISTICS)
    blocks = (middle["HOST_READ_BLOCKS"] - start["HOST_READ_BLOCKS"]) + (middle["HOST_WRITE_BLOCKS"] - start["HOST_WRITE_BLOCKS"])
    operations = (middle["MAP_HITS"] - start["MAP_HITS"]) + (middle["MAP_MISSES"] - start["MAP_MISSES"])
    assert operations == blocks, f"{operations} map operations for {blocks} read and write blocks"
    assert middle["HOST_READ_BLOCKS"] == host.tally["read_blocks"] and middle["HOST_WRITE_BLOCKS"] == host.tally["write_blocks"]

    # error completions, which are not executed commands
    for op, lba, nlb in ((OP_READ, 0, 0), (OP_WRITE, GEOMETRY.lbas - 1, 2), (OP_TRIM, GEOMETRY.lbas, 1)):
        host.submit(op, lba, nlb)

    # mixed traffic; RESERVE raised to the free pool and lowered again while it runs
    traffic = cocotb.start_soon(env.random_traffic(400, lbas=4096, mix=(4, 4, 1, 1)))
    await env.cycles(3000)
    await write(env, "INT_STATUS", 0xFFFF)
    free = await read(env, "FREE_POOL")
    reserve = await read(env, "RESERVE")
    await write(env, "RESERVE", free)
    assert await read(env, "RESERVE") == free
    await expect_interrupt(env, "FREE_LOW")
    status = await read(env, "INT_STATUS")
    assert not status & INT_BITS["FREE_LOW"], "FREE_LOW set again while the condition lasts"
    await write(env, "RESERVE", reserve)
    await write(env, "GC_START", 6)
    await write(env, "GC_STOP", 10)
    assert (await read(env, "GC_START"), await read(env, "GC_STOP")) == (6, 10)
    free = await read(env, "FREE_POOL")
    await write(env, "RESERVE", free)
    await env.cycles(4)
    status = await read(env, "INT_STATUS")
    pool = await read(env, "FREE_POOL")
    assert status & INT_BITS["FREE_LOW"], (
        f"FREE_LOW not raised when the condition began again (RESERVE {free}, free pool {pool}, INT_STATUS {status:#06x})"
    )
    await write(env, "RESERVE", reserve)
    await write(env, "INT_STATUS", INT_BITS["FREE_LOW"])

    # statistics only grow while traffic runs
    previous = await read_all(env, STATISTICS)
    while not traffic.done():
        await env.cycles(2000)
        now = await read_all(env, STATISTICS)
        shrunk = [name for name in STATISTICS if now[name] < previous[name]]
        assert not shrunk, f"statistics went down in mid-traffic: {shrunk}"
        previous = now
    await env.drain()
    await env.flush()
    await env.settle()
    await env.cycles(64)

    gc_after = await gc_superblock(env)
    floor = host.tally["read_blocks"] + host.tally["write_blocks"]
    seen = await compare_statistics(env, tally, {gc_before, gc_after}, floor)
    assert seen["MAP_HITS"] >= previous["MAP_HITS"] and seen["MAP_MISSES"] >= previous["MAP_MISSES"]
    assert seen["MAP_HITS"] > 0 and seen["MAP_MISSES"] > 0, "traffic made no map hits or no misses"
    for name in ("HOST_READS", "HOST_WRITES", "HOST_TRIMS", "HOST_FLUSHES", "SLOTS_DATA", "NAND_PROGRAMS", "NAND_READS", "NAND_ERASES"):
        assert seen[name] > 0, f"traffic produced no {name}"
    env.log.info("statistics after traffic: %s", seen)
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def error_events_and_interrupts(dut):
    """Each event the top level can cause, counted and raised: a map fill error response (DRAM_ERROR,
    POISONED), an uncorrectable host read, a program failure and an erase failure. The other
    events are raised through INT_SET."""
    env, tally = await formatted(dut, precleared=True)
    host = env.host
    await write(env, "INT_STATUS", 0xFFFF)
    gc_sb = await gc_superblock(env)

    # error response on one beat of a map fill, on a line no command has touched
    # The model learns the poison when the fill fails, after this read has taken its expected
    # outcomes, so the testbench marks the entries of the failing beat beforehand.
    base = 0x600
    low = env.layout.MAP_BASE + 4 * base
    env.dram.inject_error(False, low, low + 4 * LINE, beats=1 << 2)
    env.model.dram_poison(range(base + 8, base + 12))
    poisoned_read = await complete(env, host.submit(OP_READ, base, LINE))
    statuses = [poisoned_read.results[offset][0] for offset in range(LINE)]
    expected = [STATUS_POISONED if 8 <= offset < 12 else STATUS_UNWRITTEN for offset in range(LINE)]
    assert statuses == expected, f"{poisoned_read.describe()} read {statuses}"
    assert tally.poisoned == 4, f"{tally.poisoned} entries poisoned by the injected error"
    assert await read(env, "ERR_DRAM_READ") == 1
    assert await read(env, "POISONED") == 4
    assert await read(env, "ERR_DRAM_ADDR") == low & 0xFFFF_FFFF, "ERR_DRAM_ADDR is not the failing fill's address"
    await expect_interrupt(env, "DRAM_ERROR")
    await expect_interrupt(env, "POISONED")

    # uncorrectable read of a confirmed slot
    write_command = await complete(env, host.submit(OP_WRITE, 0x100, 1))
    await env.flush()
    await env.settle()
    env.learned = {}
    first = await complete(env, host.submit(OP_READ, 0x100, 1))
    assert first.results[0] == (STATUS_OK, write_command.data_tags[0])
    status, ppa, _ = env.learned[0x100]
    assert ppa is not None, "the read was not served by the die"
    env.learned = None
    env.nand.inject_uncorrectable(ppa)
    second = await complete(env, host.submit(OP_READ, 0x100, 1))
    assert second.results[0][0] == STATUS_UNCORRECTABLE, f"{second.describe()} read {second.results}"
    # the health manager poisons the LBA by compare-and-swap, one more change to a poisoned entry
    tally.poisoned += 1
    await env.cycles(16)
    assert await read(env, "ERR_UNCORRECTABLE") == tally.statuses(DIE_UNCORRECTABLE) == 1
    await expect_interrupt(env, "UNCORRECTABLE")

    # the other events through the set register
    for name in ("MOUNT_FAIL", "CHECKPOINT_DONE", "CHECKPOINT_FAIL", "ECC_CORRECTED", "ECC_DOUBLE", "QUARANTINE", "SUMMARY_LOST", "FATAL"):
        await write(env, "INT_SET", INT_BITS[name])
        await expect_interrupt(env, name)

    # counters of the run so far, with every command done and every die idle
    await env.drain()
    await env.flush()
    await env.settle()
    await env.cycles(64)
    await compare_statistics(env, tally, {gc_sb}, host.tally["read_blocks"] + host.tally["write_blocks"])

    # An erase failure when the hot stream opens a superblock. An opener may erase a successor
    # ahead of time, so the failing erase can come a superblock later.
    planes = (1 << env.geometry.planes) - 1
    env.nand.fail_erase(env.rng.randrange(env.geometry.dies), planes)
    hot = stream_fields(await read(env, "STREAM_HOT"))["sb"]
    switches = 0
    lba = 0x800
    while tally.statuses(DIE_ERASE_FAIL) == 0:
        current = stream_fields(await read(env, "STREAM_HOT"))["sb"]
        if current != hot:
            hot = current
            switches += 1
        assert switches <= 3, f"no failed erase after {switches} superblocks of the hot stream"
        for _ in range(4):
            host.submit(OP_WRITE, lba, 8)
            lba = (lba + 8) % env.geometry.lbas
        await env.wait_until(
            lambda: len(host.in_flight) + len(host.queue) < 8 or tally.statuses(DIE_ERASE_FAIL), WAIT, "writes to drain", step=16
        )
    await env.cycles(16)
    assert await read(env, "ERR_ERASE_FAIL") == tally.statuses(DIE_ERASE_FAIL) == 1
    await expect_interrupt(env, "ERASE_FAIL")

    # a program failure, forced out by a flush
    env.nand.fail_program(env.rng.randrange(env.geometry.dies), planes)
    for _ in range(4):
        host.submit(OP_WRITE, lba, 8)
        lba = (lba + 8) % env.geometry.lbas
    host.submit(OP_FLUSH, 0, 1)
    await env.wait_until(lambda: tally.statuses(DIE_PROGRAM_FAIL) > 0, WAIT, "a failed program", step=16)
    await env.cycles(16)
    assert await read(env, "ERR_PROGRAM_FAIL") == tally.statuses(DIE_PROGRAM_FAIL) == 1
    await expect_interrupt(env, "PROGRAM_FAIL")
    expected = tally.expected({gc_sb})
    assert await read(env, "NAND_ERASES") == expected["NAND_ERASES"]


@cocotb.test(timeout_time=60_000, timeout_unit="us")
async def relocation_statistics(dut):
    """A closed superblock refreshed for read disturb while some of its LBAs are overwritten: some
    before GC reaches their slots, so their compare-and-swaps fail, and some as GC reads them.
    RELOCATIONS and CAS_FAILED are compared with the model's count of each outcome."""
    env, tally = await formatted(dut)
    host = env.host
    threshold = 64
    await write(env, "READ_DISTURB", threshold)
    gc_superblocks = {await gc_superblock(env)}

    # more than one superblock of writes, so the first closes
    for lba in range(0, FILL_LBAS, 8):
        while len(host.in_flight) + len(host.queue) >= 32:
            await env.cycles(8)
        host.submit(OP_WRITE, lba, 8)
    await env.drain()
    await env.flush()
    await env.settle()
    env.learned = {}
    await complete(env, host.submit(OP_READ, 0, 1))
    victim = env.learned[0][1].block
    env.learned = None
    open_superblocks = {stream_fields(await read(env, name))["sb"] for name in ("STREAM_HOT", "STREAM_COLD", "STREAM_GC")}
    assert victim not in open_superblocks, f"superblock {victim} of LBA 0 is still open"

    # live slots of the victim in bitmap order
    live = []
    for (die, plane, block, page), content in env.nand.pages.items():
        if block != victim:
            continue
        for slot, stored in enumerate(content.slots):
            if stored is None or stored[0] is None or not 0 < stored[1] < GEOMETRY.lbas:
                continue
            if env.model.current(stored[1]).tag == stored[0].tag:
                live.append((Ppa(die, plane, block, page, slot).bitmap_index, stored[1]))
    late = [lba for _, lba in sorted(live)[-RACES:]]
    raced = set()

    def on_command(command, cycle):
        header = command.header
        if command.kind == DIE_READ and header["unit"] == UNIT_GC and header["block"] == victim and not raced:
            raced.update(late)
            for lba in late:
                host.submit(OP_WRITE, lba, 1)
        copies = [beat["handle"] for beat in command.beats if beat["source"] == SOURCE_HANDLE] if command.kind == DIE_PROGRAM else []
        if any(handle in read_handles for handle in copies):
            gc_superblocks.add(header["block"])
            read_handles.difference_update(copies)

    def on_status(status, cycle):
        fields = status.fields
        if fields["unit"] != UNIT_GC or fields["result"] != DIE_OK or status.command.kind != DIE_READ:
            return
        read_handles.add(fields["handle"])
        header = status.command.header
        content = env.nand.slot(Ppa(status.command.die, status.command.plane, header["block"], header["page"], fields["slot"]))
        if content is None or content[0] is None or content[1] >= GEOMETRY.lbas or content[1] in raced:
            return
        if len(raced) < 2 * RACES:
            raced.add(content[1])
            host.submit(OP_WRITE, content[1], 1)

    read_handles = set()
    env.channels.listeners["command"].append(on_command)
    env.channels.listeners["status"].append(on_status)

    # LBA 0 alone takes its block past READ_DISTURB
    for _ in range(threshold + 8):
        while len(host.in_flight) + len(host.queue) >= 32:
            await env.cycles(4)
        host.submit(OP_READ, 0, 1)
    await env.drain()
    await env.wait_until(lambda: raced, WAIT, f"GC reads of superblock {victim}", step=64)
    await env.wait_register("STATUS", lambda value: not value & status_bit("GC_ACTIVE"), 400_000, "GC idle")
    await write(env, "READ_DISTURB", 0)
    await env.drain()
    await env.flush()
    await env.settle()
    await env.cycles(64)

    succeed, fail, either = env.model.relocation_outcomes()
    env.log.info(f"relocations of superblock {victim}: {succeed} must succeed, {fail} must fail, {either} raced")
    assert succeed > 0, "GC relocated no slot"
    assert fail > 0, f"no overwrite of {late} completed before GC read its slot"
    floor = host.tally["read_blocks"] + host.tally["write_blocks"]
    seen = await compare_statistics(env, tally, gc_superblocks, floor)
    env.log.info(f"RELOCATIONS {seen['RELOCATIONS']}, CAS_FAILED {seen['CAS_FAILED']}")
    await env.finish()


async def mount_with_interrupts(env, enabled):
    """Sets MOUNT and polls INT_STATUS, then STATUS, until mount ends. A MOUNT_DONE seen in INT_STATUS
    must be followed by MOUNTED in the later STATUS read, and an o_irq seen high by an enabled bit in
    the later INT_STATUS read. Returns INT_STATUS and STATUS at the end."""
    await env.program_layout()
    await write(env, "CONTROL", CONTROL_MOUNT)
    waited = 0
    env.waiting.append("mount to end")
    try:
        while True:
            irq = env.value("o_irq")
            interrupts = await read(env, "INT_STATUS")
            running = await read(env, "CONTROL") & CONTROL_MOUNT
            status = await read(env, "STATUS")
            if irq:
                assert interrupts & enabled, f"o_irq high before INT_STATUS {interrupts:#06x} held an enabled bit"
            if interrupts & INT_BITS["MOUNT_DONE"]:
                assert status & status_bit("MOUNTED"), f"MOUNT_DONE set with STATUS {status:#x} not yet mounted"
            if not running:
                return interrupts, status
            assert waited < MOUNT_WAIT, f"mount still running after {MOUNT_WAIT} cycles (STATUS {status:#x})"
            await env.cycles(64)
            waited += 64
    finally:
        env.waiting.remove("mount to end")


@cocotb.test(timeout_time=60_000, timeout_unit="us")
async def mount_done_interrupt(dut):
    """Format, traffic and a flush, then a reset and a mount with MOUNT_DONE and MOUNT_FAIL enabled.
    MOUNT_DONE rises with MOUNTED and not before, MOUNT_FAIL stays clear, FATAL_CAUSE reads 0, o_irq
    follows INT_ENABLE and a W1C clears the bit. Every LBA then reads back against the model."""
    env, _ = await formatted(dut)
    await env.random_traffic(300, lbas=2048, mix=(3, 5, 1, 1))
    await env.drain()
    await env.flush()
    await env.settle()
    await env.reset()
    assert await read(env, "INT_STATUS") == 0, "INT_STATUS holds bits across reset"
    assert env.value("o_irq") == 0, "o_irq high after reset"

    enabled = INT_BITS["MOUNT_DONE"] | INT_BITS["MOUNT_FAIL"]
    await write(env, "INT_ENABLE", enabled)
    assert await irq_after(env) == 0, "o_irq high with nothing set"
    interrupts, status = await mount_with_interrupts(env, enabled)
    assert status & status_bit("MOUNTED"), f"mount ended unmounted (STATUS {status:#x}, INT_STATUS {interrupts:#06x})"
    env.host.mounted = True
    interrupts = await read(env, "INT_STATUS")
    assert interrupts & INT_BITS["MOUNT_DONE"], f"INT_STATUS {interrupts:#06x} lacks MOUNT_DONE after the mount"
    assert not interrupts & INT_BITS["MOUNT_FAIL"], f"INT_STATUS {interrupts:#06x} holds MOUNT_FAIL after a mount that ended mounted"
    assert await read(env, "FATAL_CAUSE") == 0, "FATAL_CAUSE set by a mount that ended mounted"
    assert await irq_after(env) == 1, "o_irq low with MOUNT_DONE set and enabled"
    await expect_interrupt(env, "MOUNT_DONE", enabled_before=enabled)
    assert await irq_after(env) == 0, "o_irq high after MOUNT_DONE was cleared"
    await write(env, "INT_ENABLE", 0)
    await env.finish()


@cocotb.test(timeout_time=40_000, timeout_unit="us")
async def mount_fail_interrupt(dut):
    """MOUNT on blank media after reset. Mount probes word line 0 of both root superblocks on every
    die, finds no readable root and gives up: MOUNT_FAIL and not MOUNT_DONE, FATAL_CAUSE 3 (no readable
    root), the block unmounted and host commands refused with NOT_READY. A later format mounts the
    drive and raises MOUNT_DONE."""
    env = Environment(dut)
    await env.start()
    await env.reset()
    geometry = env.geometry
    enabled = INT_BITS["MOUNT_DONE"] | INT_BITS["MOUNT_FAIL"]
    await write(env, "INT_ENABLE", enabled)
    first_command = len(env.channels.die_commands)
    first_read = len(env.channels.page_reads)
    interrupts, status = await mount_with_interrupts(env, enabled)

    # outcome
    assert not status & (status_bit("MOUNTED") | status_bit("MOUNTING")), f"STATUS {status:#x} after a mount of blank media"
    interrupts = await read(env, "INT_STATUS")
    assert interrupts & INT_BITS["MOUNT_FAIL"], f"INT_STATUS {interrupts:#06x} lacks MOUNT_FAIL after a mount of blank media"
    assert not interrupts & INT_BITS["MOUNT_DONE"], f"INT_STATUS {interrupts:#06x} holds MOUNT_DONE after a failed mount"
    cause = await read(env, "FATAL_CAUSE")
    assert cause == FATAL_NO_ROOT, f"FATAL_CAUSE reads {cause} after a mount of blank media, not {FATAL_NO_ROOT} (no readable root)"
    assert await irq_after(env) == 1, "o_irq low with MOUNT_FAIL set and enabled"

    # only the root probes at word line 0, one per die in each root superblock, and nothing else
    commands = env.channels.die_commands[first_command:]
    others = [command for command in commands if command.kind != DIE_READ]
    assert not others, f"mount of blank media sent {len(others)} programs or erases, e.g. {dict(others[0].header)}"
    probes = [(page.die, page.plane, page.block, page.page, page.slots) for page in env.channels.page_reads[first_read:]]
    expected = sorted((die, 0, block, 0, 1) for block in range(ROOT_SBS) for die in range(geometry.dies))
    assert sorted(probes) == expected, f"mount of blank media read {sorted(probes)}, the root search reads {expected}"

    await expect_interrupt(env, "MOUNT_FAIL", enabled_before=enabled)
    assert await irq_after(env) == 0, "o_irq high after MOUNT_FAIL was cleared"
    command = env.host.submit(OP_READ, 0, 1)
    await complete(env, command, WAIT)
    assert command.status == STATUS_NOT_READY, f"{command.describe()} after a failed mount"

    # format still works and ends with MOUNT_DONE
    await env.format()
    interrupts = await read(env, "INT_STATUS")
    assert interrupts & INT_BITS["MOUNT_DONE"] and not interrupts & INT_BITS["MOUNT_FAIL"], (
        f"INT_STATUS {interrupts:#06x} after the format that followed the failed mount"
    )
    await expect_interrupt(env, "MOUNT_DONE", enabled_before=enabled)
    await write(env, "INT_ENABLE", 0)
    await env.random_traffic(100, lbas=512)
    await env.finish()


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def stream_next_word_line(dut):
    env, _ = await formatted(dut)
    host = env.host
    members = {die: 1 for die in range(env.geometry.dies)}
    order = stream_order(members, env.geometry.wls)
    lba = 0

    # each round fills part of one die word line of the cold stream, and the flush pads it
    for round_index in range(env.geometry.dies + 2):
        for _ in range(6):
            host.submit(OP_WRITE, lba, 1, cold=True)
            lba += 1
        await env.drain()
        await env.flush()
        await env.wait_until(env.channels.all_idle, WAIT, "every die idle", step=64)

        fields = stream_fields(await read(env, "STREAM_COLD"))
        programmed = [
            order.index((program.wl, program.die))
            for program in env.channels.programs
            if program.unit == UNIT_ALLOC and program.block == fields["sb"]
        ]
        assert fields["open"] and programmed, f"round {round_index}: STREAM_COLD {fields} names no programmed superblock"
        newest = order[max(programmed)]
        expected = order[max(programmed) + 1][0]
        assert fields["wl"] == expected, (
            f"round {round_index}: STREAM_COLD next word line {fields['wl']} in superblock {fields['sb']}, expected "
            f"{expected} after the program of word line {newest[0]}, die {newest[1]}"
        )
    await env.finish(lbas=range(lba))


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_stats(case):
    run_top("test_top_stats", "stats", GEOMETRY, testcase=case)
