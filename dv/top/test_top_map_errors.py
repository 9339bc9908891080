import pytest
import cocotb
from cocotbext.axi import AxiResp

from tb.env import Environment
from tb.formats import (
    ENTRY_POISON,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNWRITTEN,
    Ppa,
    entry_poisoned,
)
from tb.model import Geometry
from tb.orphans import OrphanModel
from tb.regs import int_bit
from tb.runner import cocotb_cases, run_top

# The cache holds 8 ways of 256 sets whatever the geometry, so a set needs more than 8 lines of map
# for a line to be evicted. Lines of one set lie 4,096 LBAs apart, and 65,536 LBAs give 16 per set.
GEOMETRY = Geometry(dies=4, planes=2, sbs=64, wls=12, lbas=65536)
LINE = 16
BEAT = 4
SET_STRIDE = 4096
LINES_PER_SET = GEOMETRY.lbas // SET_STRIDE
WAYS = 8
TAG_FIELD = 21
QUIET = 2_000
WAIT = 50_000
# a write-back takes a few hundred cycles, so the writes need far less than this once DRAM answers OKAY
REFUSED_WAIT = 15_000


def line_base(tag, set_index):
    return tag * SET_STRIDE + set_index * LINE


def set_of(lba):
    return lba // LINE % (SET_STRIDE // LINE)


class MapWatch:
    """Map-line fills and write-backs seen at the DRAM port, by line address."""

    def __init__(self, env):
        self.env = env
        self.low = env.layout.MAP_BASE
        self.high = self.low + 4 * env.geometry.lbas
        self.fill_log = []
        self.write_log = []
        env.dram.read_listeners.append(self._read)
        env.dram.write_listeners.append(self._write)

    def address(self, lba):
        return self.low + 4 * (lba - lba % LINE)

    def span(self, lba):
        return self.address(lba), self.address(lba) + 4 * LINE

    def _read(self, address, beats, axi_id):
        if self.low <= address < self.high and axi_id < 32:
            self.fill_log.append(address)

    def _write(self, address, beats):
        if self.low <= address < self.high:
            self.write_log.append(address)

    def fills(self, lba):
        return self.fill_log.count(self.address(lba))

    def write_backs(self, lba):
        return self.write_log.count(self.address(lba))

    def refused(self, lba):
        return sum(1 for kind, address, *_ in self.env.dram.error_log if kind == "write" and address == self.address(lba))

    def entries(self, lba):
        raw = self.env.dram.read(self.address(lba), 4 * LINE)
        return [int.from_bytes(raw[4 * offset : 4 * offset + 4], "little") for offset in range(LINE)]


async def formatted(dut):
    env = Environment(dut)
    await env.start()
    await env.reset()
    await env.format(precleared=True)
    env.model = env.host.model = OrphanModel(env.geometry)
    return env, MapWatch(env)


async def run(env, op, lba, nlb):
    command = env.host.submit(op, lba, nlb)
    await env.wait_until(lambda: command.completed is not None, None, command.describe(), step=4)
    return command


def results(command):
    return [command.results.get(offset) for offset in range(command.nlb)]


def good(tags):
    return [(STATUS_OK, tag) for tag in tags]


async def evict(env, lba):
    """Looks up every other line of the set of lba, one after another.

    At most 7 of those lines can share the set with lba's line, so at least 8 of the lookups miss with
    every way valid, and round-robin replacement then takes each way once.
    """
    for tag in range(LINES_PER_SET):
        other = line_base(tag, set_of(lba))
        if other != lba - lba % LINE:
            read = await run(env, OP_READ, other, 1)
            assert results(read) == [(STATUS_UNWRITTEN, None)], f"{read.describe()} read {results(read)}"


async def write_back(env, watch, lba):
    before = watch.write_backs(lba)
    await evict(env, lba)
    await env.wait_until(lambda: watch.write_backs(lba) > before, WAIT, f"write-back of the line of LBA {lba:#x}")


def expect_mapped(env, lba, entry, tag):
    assert entry and not entry_poisoned(entry), f"LBA {lba:#x}: DRAM map holds {entry:#010x}, expected a mapped entry"
    ppa = Ppa.unpack(entry)
    content = env.nand.slot(ppa)
    assert content is not None and content[0] is not None, f"LBA {lba:#x}: DRAM map names {ppa}, which holds no data"
    data, oob_lba, _ = content
    assert (oob_lba, data.tag) == (lba, tag), (
        f"LBA {lba:#x}: DRAM map names {ppa}, which holds LBA {oob_lba:#x} tag {data.tag}, expected tag {tag}"
    )


def expect_line(env, watch, base, tags, poisoned=()):
    for offset, entry in enumerate(watch.entries(base)):
        if offset in poisoned:
            assert entry == ENTRY_POISON, f"LBA {base + offset:#x}: DRAM map holds {entry:#010x}, expected poison with PPA 0"
        else:
            expect_mapped(env, base + offset, entry, tags[offset])


# RAM arrays of the map cache, named for injection only
def map_cache(env):
    return env.dut.u_top.u_map_cache


def cached_way(env, lba):
    word = int(map_cache(env).u_tags.g_flops.mem[set_of(lba)].value)
    for way in range(WAYS):
        field = word >> (TAG_FIELD * way) & ((1 << TAG_FIELD) - 1)
        if field >> 1 & 1 and field >> 2 == lba // SET_STRIDE:
            return way
    return None


def flip_entry(env, lba, bits):
    way = cached_way(env, lba)
    assert way is not None, f"the line of LBA {lba:#x} is not in the cache, so no error can be injected into it"
    cell = map_cache(env).g_data[lba % LINE].u_ram.g_flops.mem[way << 8 | set_of(lba)]
    value = int(cell.value)
    for bit in bits:
        value ^= 1 << bit
    cell.value = value


async def clean_line(env, watch, base):
    """Writes a line, makes it durable, writes it back and fills it again, so it sits clean in the cache."""
    write = await run(env, OP_WRITE, base, LINE)
    await env.flush()
    await write_back(env, watch, base)
    expect_line(env, watch, base, write.data_tags)
    fills = watch.fills(base)
    read = await run(env, OP_READ, base, LINE)
    assert results(read) == good(write.data_tags), f"{read.describe()} read {results(read)}"
    assert watch.fills(base) == fills + 1, f"the line of LBA {base:#x} was not fetched again after its eviction"
    return write.data_tags


async def finish(env, orphans):
    """The end checks over every LBA the test touched, then the orphans, which must number as the test
    made them and all still be set in the bitmap.

    Every LBA the host wrote or read is in the model's history, and reading back the rest of the 65,536
    would take most of the run.
    """
    await env.finish(lbas=sorted(env.model.history))
    slots = env.model.orphan_slots(env.nand)
    assert len(slots) == orphans, f"the model knows {len(slots)} orphans, the test made {orphans}"
    bitmap = env.read_bitmap(sorted({ppa.block for ppa in slots}))
    cleared = [ppa for ppa in slots if ppa.bitmap_index not in bitmap]
    assert not cleared, f"orphan {cleared[0]} was cleared with no GC to read it"


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def fill_error_poisons_beat(dut):
    env, watch = await formatted(dut)
    cases = [(line_base(2, 0x25), AxiResp.SLVERR, 2), (line_base(5, 0x26), AxiResp.DECERR, 0)]
    writes = {}
    for base, _, _ in cases:
        writes[base] = await run(env, OP_WRITE, base, LINE)
    await env.flush()

    for base, resp, beat in cases:
        tags = writes[base].data_tags
        await write_back(env, watch, base)
        expect_line(env, watch, base, tags)

        # error on one beat of the next fill
        env.dram.inject_error(False, *watch.span(base), resp=resp, beats=1 << beat)
        fills = watch.fills(base)
        read = await run(env, OP_READ, base, LINE)
        poisoned = range(BEAT * beat, BEAT * beat + BEAT)
        expected = [(STATUS_POISONED, None) if offset in poisoned else (STATUS_OK, tags[offset]) for offset in range(LINE)]
        assert results(read) == expected, f"{read.describe()} read {results(read)} after an error on beat {beat}"
        assert read.status == STATUS_POISONED, f"{read.describe()} completed with {read.status}"
        assert watch.fills(base) == fills + 1

        # a line filled with poison is dirty, so its eviction writes the poison back
        await write_back(env, watch, base)
        expect_line(env, watch, base, tags, poisoned)
        again = await run(env, OP_READ, base, LINE)
        assert results(again) == expected, f"{again.describe()} read {results(again)} from the written-back line"

    # a write replaces a poisoned entry, and the old slot stays an orphan
    base, _, beat = cases[0]
    first = base + BEAT * beat
    rewrite = await run(env, OP_WRITE, first, 1)
    read = await run(env, OP_READ, first, 2)
    assert results(read) == [(STATUS_OK, rewrite.data_tags[0]), (STATUS_POISONED, None)], f"{read.describe()} read {results(read)}"
    await finish(env, orphans=2 * BEAT)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def fill_error_under_update(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x2B)
    first = await run(env, OP_WRITE, base, LINE)
    await env.flush()
    await write_back(env, watch, base)

    # The update heads the miss and is replayed onto the poisoned entry, so its LBA ends mapped and
    # only its old slot is orphaned. The environment would take the update itself as the poisoned
    # entry, so the test tells the model instead.
    beat = 1
    poisoned = range(BEAT * beat, BEAT * beat + BEAT)
    target = BEAT * beat + 2
    env.dram.error_listeners.remove(env._dram_error)
    env.model.orphans.add((base + target, first.data_tags[target]))
    env.model.dram_poison([base + offset for offset in poisoned if offset != target])
    env.dram.inject_error(False, *watch.span(base), beats=1 << beat)
    fills = watch.fills(base)
    update = await run(env, OP_WRITE, base + target, 1)
    assert watch.fills(base) == fills + 1, "the update did not miss"

    tags = list(first.data_tags)
    tags[target] = update.data_tags[0]
    expected = [(STATUS_POISONED, None) if offset in poisoned and offset != target else (STATUS_OK, tags[offset]) for offset in range(LINE)]
    read = await run(env, OP_READ, base, LINE)
    assert results(read) == expected, f"{read.describe()} read {results(read)}"
    await env.flush()
    await write_back(env, watch, base)
    expect_line(env, watch, base, tags, [offset for offset in poisoned if offset != target])
    await finish(env, orphans=BEAT)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def trim_of_poisoned_entries(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x29)
    write = await run(env, OP_WRITE, base, LINE)
    await env.flush()
    await write_back(env, watch, base)
    env.dram.inject_error(False, *watch.span(base), beats=1 << 3)
    await run(env, OP_READ, base, LINE)

    # a trim of a poisoned entry changes it, so it takes a sequence number but clears no slot
    before = await env.regs.read("NEXT_SEQ")
    trim = await run(env, OP_TRIM, base + 11, 3)
    after = await env.regs.read("NEXT_SEQ")
    assert after - before == 3, f"a trim of three entries, two poisoned and one mapped, took {after - before} sequence numbers"
    read = await run(env, OP_READ, base + 10, 6)
    expected = [(STATUS_OK, write.data_tags[10])] + [(STATUS_UNWRITTEN, None)] * 3 + [(STATUS_POISONED, None)] * 2
    assert results(read) == expected, f"{read.describe()} after {trim.describe()} read {results(read)}"
    await finish(env, orphans=BEAT)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def write_back_error_retried(dut):
    env, watch = await formatted(dut)
    once, twice, kept = line_base(2, 0x31), line_base(2, 0x32), line_base(2, 0x33)
    writes = {}
    for base in (once, twice, kept):
        writes[base] = await run(env, OP_WRITE, base, LINE)
    await env.flush()

    # one refusal: the retry lands
    env.dram.inject_error(True, *watch.span(once))
    await evict(env, once)
    await env.wait_until(lambda: watch.write_backs(once) >= 2, WAIT, "retry of a refused write-back")
    await env.cycles(QUIET)
    assert (watch.write_backs(once), watch.refused(once)) == (2, 1), (
        f"{watch.write_backs(once)} write-backs of a line refused once, {watch.refused(once)} refused"
    )
    expect_line(env, watch, once, writes[once].data_tags)

    # two refusals: the slot keeps the line, and a miss on it before the first rewrite fills from the
    # slot and leaves the line dirty
    env.dram.inject_error(True, *watch.span(twice), count=2)
    await evict(env, twice)
    await env.wait_until(lambda: watch.write_backs(twice) >= 2, WAIT, "retry of a refused write-back")
    fills = watch.fills(twice)
    read = await run(env, OP_READ, twice, LINE)
    assert results(read) == good(writes[twice].data_tags), f"{read.describe()} read {results(read)}"
    assert watch.fills(twice) == fills, "the line kept after two refusals was fetched from DRAM"
    assert (watch.write_backs(twice), watch.refused(twice)) == (2, 2), (
        f"{watch.write_backs(twice)} write-backs of a line refused twice, {watch.refused(twice)} refused"
    )
    assert watch.entries(twice) == [0] * LINE, "DRAM took data from a refused write"
    await write_back(env, watch, twice)
    expect_line(env, watch, twice, writes[twice].data_tags)

    # two refusals and no miss: the kept line is written again once, with no checkpoint
    env.dram.inject_error(True, *watch.span(kept), count=2)
    await evict(env, kept)
    await env.wait_until(lambda: watch.refused(kept) >= 2, WAIT, "second refusal of a write-back")
    await env.wait_until(lambda: watch.write_backs(kept) >= 3, WAIT, "write of a kept line")
    await env.cycles(QUIET)
    assert (watch.write_backs(kept), watch.refused(kept)) == (3, 2), (
        f"{watch.write_backs(kept)} write-backs of a line refused twice and kept, {watch.refused(kept)} refused"
    )
    expect_line(env, watch, kept, writes[kept].data_tags)
    await finish(env, orphans=0)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def single_bit_corrected_and_scrubbed(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x41)
    tags = await clean_line(env, watch, base)
    stored = watch.entries(base)
    fills = watch.fills(base)

    for offset, bit in ((5, 3), (9, 36), (12, 30)):
        flip_entry(env, base + offset, [bit])
        read = await run(env, OP_READ, base + offset, 1)
        assert results(read) == [(STATUS_OK, tags[offset])], f"{read.describe()} read {results(read)} after a single-bit error"

    # a second bit of entry 5: a double-bit error unless the first was written back corrected
    flip_entry(env, base + 5, [17])
    read = await run(env, OP_READ, base, LINE)
    assert results(read) == good(tags), f"{read.describe()} read {results(read)}"
    assert watch.fills(base) == fills, "a single-bit error fetched the line again"

    # only reads touched the line, so its write-back shows that the correction marked it dirty
    await write_back(env, watch, base)
    assert watch.entries(base) == stored, "the line written back after corrections differs from the one stored"
    await finish(env, orphans=0)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def double_bit_clean_refetched(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x51)
    tags = await clean_line(env, watch, base)
    fills = watch.fills(base)

    # an update of the same line right behind the failing lookup
    flip_entry(env, base + 7, [2, 19])
    read = env.host.submit(OP_READ, base + 7, 1)
    write = env.host.submit(OP_WRITE, base + 3, 1)
    behind = env.host.submit(OP_READ, base + 3, 1)
    await env.drain()
    assert results(read) == [(STATUS_OK, tags[7])], f"{read.describe()} read {results(read)} after a double-bit error"
    assert results(behind) == [(STATUS_OK, write.data_tags[0])], f"{behind.describe()} read {results(behind)}"
    assert watch.fills(base) == fills + 1, f"{watch.fills(base) - fills} fills of a clean line with a double-bit error"

    line = await run(env, OP_READ, base, LINE)
    expected = good(tags)
    expected[3] = (STATUS_OK, write.data_tags[0])
    assert results(line) == expected, f"{line.describe()} read {results(line)}"
    await finish(env, orphans=0)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def double_bit_dirty_poisoned(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x61)
    write = await run(env, OP_WRITE, base, LINE)
    await env.flush()
    tags = write.data_tags
    fills = watch.fills(base)

    # the line holds its updates, so it is dirty and the entry cannot be fetched again
    env.model.dram_poison([base + 4])
    flip_entry(env, base + 4, [0, 9])
    read = await run(env, OP_READ, base + 4, 1)
    assert results(read) == [(STATUS_POISONED, None)], f"{read.describe()} read {results(read)} after a double-bit error"
    assert read.status == STATUS_POISONED
    expected = good(tags)
    expected[4] = (STATUS_POISONED, None)
    line = await run(env, OP_READ, base, LINE)
    assert results(line) == expected, f"{line.describe()} read {results(line)}"
    assert watch.fills(base) == fills, "a dirty line with a double-bit error was fetched again"

    await write_back(env, watch, base)
    expect_line(env, watch, base, tags, poisoned=[4])
    rewrite = await run(env, OP_WRITE, base + 4, 1)
    read = await run(env, OP_READ, base + 4, 1)
    assert results(read) == [(STATUS_OK, rewrite.data_tags[0])], f"{read.describe()} read {results(read)}"
    await finish(env, orphans=1)


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def double_bit_dirty_victim(dut):
    env, watch = await formatted(dut)
    base = line_base(2, 0x71)
    write = await run(env, OP_WRITE, base, LINE)
    await env.flush()
    tags = write.data_tags

    # no operation meets the error before the line is evicted
    env.model.dram_poison([base + 6])
    flip_entry(env, base + 6, [5, 33])
    await write_back(env, watch, base)
    expect_line(env, watch, base, tags, poisoned=[6])
    expected = good(tags)
    expected[6] = (STATUS_POISONED, None)
    line = await run(env, OP_READ, base, LINE)
    assert results(line) == expected, f"{line.describe()} read {results(line)}"
    await finish(env, orphans=1)


async def expect_reported(env, counters, interrupts):
    """Error counters as given, the interrupt bits set and o_irq high, then the bits cleared and o_irq low."""
    for name, value in counters.items():
        got = await env.regs.read(name)
        assert got == value, f"{name} reads {got}, expected {value}"
    status = await env.regs.read("INT_STATUS")
    missing = [name for name in interrupts if not status & int_bit(name)]
    assert not missing, f"INT_STATUS {status:#06x} lacks {', '.join(missing)}"
    assert env.value("o_irq") == 1, f"o_irq low with INT_STATUS {status:#06x} enabled"
    await env.regs.write("INT_STATUS", status)
    status = await env.regs.read("INT_STATUS")
    assert status == 0, f"INT_STATUS reads {status:#06x} after its bits were written back"
    await env.cycles(2)
    assert env.value("o_irq") == 0, "o_irq high with INT_STATUS clear"


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def errors_reported(dut):
    env, watch = await formatted(dut)
    enabled = int_bit("DRAM_ERROR") | int_bit("ECC_CORRECTED") | int_bit("ECC_DOUBLE")
    await env.regs.write("INT_STATUS", 0xFFFF)
    await env.regs.write("INT_ENABLE", enabled)
    counters = {"ERR_DRAM_READ": 0, "ERR_DRAM_WRITE": 0, "ERR_ECC_CORRECTED": 0, "ERR_ECC_DOUBLE": 0}
    for name, value in counters.items():
        got = await env.regs.read(name)
        assert got == value, f"{name} reads {got} before any error"
    assert env.value("o_irq") == 0, "o_irq high before any error"

    # single-bit error
    single = line_base(2, 0x81)
    await clean_line(env, watch, single)
    flip_entry(env, single + 1, [6])
    await run(env, OP_READ, single + 1, 1)
    counters["ERR_ECC_CORRECTED"] = 1
    await expect_reported(env, counters, ["ECC_CORRECTED"])

    # double-bit errors, clean then dirty. The correction above left the line of single dirty, so
    # the clean case takes a line of its own.
    clean = line_base(2, 0x84)
    clean_tags = await clean_line(env, watch, clean)
    flip_entry(env, clean + 2, [6, 7])
    read = await run(env, OP_READ, clean + 2, 1)
    assert results(read) == [(STATUS_OK, clean_tags[2])], f"{read.describe()} read {results(read)}"
    counters["ERR_ECC_DOUBLE"] = 1
    for name, value in counters.items():
        got = await env.regs.read(name)
        assert got == value, f"{name} reads {got}, expected {value} after a double-bit error in a clean line"
    await env.regs.write("INT_STATUS", 0xFFFF)
    await run(env, OP_WRITE, single + 8, 1)
    env.model.dram_poison([single + 9])
    flip_entry(env, single + 9, [6, 7])
    await run(env, OP_READ, single + 9, 1)
    counters["ERR_ECC_DOUBLE"] = 2
    await expect_reported(env, counters, ["ECC_DOUBLE"])

    # error response on one fill beat
    fill = line_base(3, 0x82)
    await run(env, OP_WRITE, fill, LINE)
    await env.flush()
    await write_back(env, watch, fill)
    env.dram.inject_error(False, *watch.span(fill), beats=1 << 1)
    await run(env, OP_READ, fill, LINE)
    counters["ERR_DRAM_READ"] = 1
    await expect_reported(env, counters, ["DRAM_ERROR"])

    # a write-back refused twice, counted each time and raised after the second
    refused = line_base(4, 0x83)
    await run(env, OP_WRITE, refused, LINE)
    env.dram.inject_error(True, *watch.span(refused), count=2)
    await evict(env, refused)
    await env.wait_until(lambda: watch.refused(refused) >= 2, WAIT, "two refused write-backs")
    await env.cycles(QUIET)
    counters["ERR_DRAM_WRITE"] = 2
    await expect_reported(env, counters, ["DRAM_ERROR"])

    # a masked event sets its bit and leaves o_irq low
    await env.regs.write("INT_ENABLE", enabled & ~int_bit("ECC_CORRECTED"))
    flip_entry(env, single + 3, [6])
    await run(env, OP_READ, single + 3, 1)
    status = await env.regs.read("INT_STATUS")
    assert status & int_bit("ECC_CORRECTED"), f"INT_STATUS {status:#06x} lacks ECC_CORRECTED while it is masked"
    assert env.value("o_irq") == 0, "o_irq high for a masked event"
    await finish(env, orphans=1 + BEAT)


def superblock_lbas(env, sb):
    """LBAs whose newest data sits in superblock sb."""
    lbas = []
    for (die, plane, block, page), stored in env.nand.pages.items():
        if block != sb:
            continue
        for content in stored.slots:
            if content is None or content[0] is None:
                continue
            data, lba, _ = content
            version = env.model.current(lba) if lba < env.geometry.lbas else None
            if version is not None and version.kind == "write" and version.tag == data.tag:
                lbas.append(lba)
    return sorted(lbas)


async def superblock_info(env, sb):
    infos = await env.read_sb_info()
    return infos[sb]


@cocotb.test(timeout_time=50_000, timeout_unit="us")
async def orphans_cleared_by_gc(dut):
    env, watch = await formatted(dut)

    # fill the first host superblock so that it closes
    span = 2 * GEOMETRY.capacity
    for lba in range(0, span, LINE):
        env.host.submit(OP_WRITE, lba, LINE)
        while len(env.host.in_flight) + len(env.host.queue) >= 32:
            await env.cycles(4)
    await env.drain()
    await env.flush()
    victim = next(sb for sb in range(2, GEOMETRY.sbs) if 0 in superblock_lbas(env, sb))
    assert (await superblock_info(env, victim))["state"] == "CLOSED", f"superblock {victim} holding LBA 0 did not close"

    # poison line 0 through a fill error, leaving its 16 slots in the victim as orphans
    await write_back(env, watch, 0)
    env.dram.inject_error(False, *watch.span(0))
    read = await run(env, OP_READ, 0, LINE)
    assert results(read) == [(STATUS_POISONED, None)] * LINE, f"{read.describe()} read {results(read)}"
    await write_back(env, watch, 0)

    # overwrite everything else in the victim, so that only the orphans keep it from a count of zero
    for lba in superblock_lbas(env, victim):
        if lba < LINE:
            continue
        env.host.submit(OP_WRITE, lba, 1)
        while len(env.host.in_flight) + len(env.host.queue) >= 32:
            await env.cycles(4)
    await env.drain()
    await env.flush()
    info = await superblock_info(env, victim)
    assert info["count"] == LINE, f"superblock {victim} counts {info['count']}, expected its {LINE} orphans"

    orphans = [ppa for ppa in env.model.orphan_slots(env.nand) if ppa.block == victim]
    assert len(orphans) == LINE, f"the model knows {len(orphans)} orphans in superblock {victim}, expected {LINE}"

    # a checkpoint ends the protection, then GC runs with the pool at its start threshold
    await env.checkpoint()
    erases = len(env.channels.erases)
    free = await env.regs.read("FREE_POOL")
    await env.regs.write("GC_STOP", free + 1)
    await env.regs.write("GC_START", free)

    async def collected():
        if any(erase[3] == victim for erase in env.channels.erases[erases:]):
            return True
        return (await superblock_info(env, victim))["state"] in ("GATED", "FREE")

    waited = 0
    while not await collected():
        assert waited < 400_000, f"superblock {victim} with only orphans left was not collected"
        await env.cycles(4096)
        waited += 4096
    bitmap = env.read_bitmap([victim])
    left = [ppa for ppa in orphans if ppa.bitmap_index in bitmap]
    assert not left, f"GC left orphan {left[0]} set"
    await env.regs.write("GC_START", 8)
    await env.regs.write("GC_STOP", 12)
    await env.finish(lbas=sorted(env.model.history))


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def refused_slots_written_again(dut):
    env, watch = await formatted(dut)
    host = env.host
    slots = 8
    env.dram.inject_error(True, watch.low, watch.high, count=2 * slots)

    # the second half of each set evicts the dirty first half, and every eviction of the first set
    # is refused twice, so its write-backs fill every slot
    writes = []
    for set_index in (0x40, 0x41):
        for tag in range(LINES_PER_SET):
            while len(host.in_flight) + len(host.queue) >= 24:
                await env.cycles(1)
            writes.append(host.submit(OP_WRITE, line_base(tag, set_index), 1))
    root = await env.regs.read("CHECKPOINT_SEQ")
    try:
        await env.wait_until(lambda: all(write.completed is not None for write in writes), REFUSED_WAIT, "the writes")
    except AssertionError as error:
        done = sum(write.completed is not None for write in writes)
        refused = await env.regs.read("ERR_DRAM_WRITE")
        status = await env.regs.read("STATUS")
        raise AssertionError(f"{error}: {done} of {len(writes)} writes completed, ERR_DRAM_WRITE {refused}, "
                             f"STATUS {status:#x}") from error
    assert await env.regs.read("ERR_DRAM_WRITE") == 2 * slots
    assert await env.regs.read("CHECKPOINT_SEQ") == root, "a checkpoint ran, so its drain may have freed the slots"
    await finish(env, orphans=0)


@pytest.mark.parametrize("case", cocotb_cases(__file__))
def test_top_map_errors(case):
    run_top("test_top_map_errors", "map_errors", GEOMETRY, testcase=case)
