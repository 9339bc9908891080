from dataclasses import dataclass

from cocotbext.apb import ApbBus, ApbHost


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int | None


REGISTERS = [
    Register("ID", 0x000, "RO", 0x4443_4601),
    Register("GEOMETRY", 0x004, "RO", None),
    Register("WORD_LINES", 0x008, "RO", None),
    Register("LBAS", 0x00C, "RO", None),
    Register("CONTROL", 0x010, "W1S", 0),
    Register("STATUS", 0x014, "RO", None),
    Register("FREE_POOL", 0x018, "RO", 0),
    Register("STREAM_HOT", 0x01C, "RO", 0),
    Register("STREAM_COLD", 0x020, "RO", 0),
    Register("STREAM_GC", 0x024, "RO", 0),
    Register("CHECKPOINT_SEQ", 0x028, "RO", 0),
    Register("ROOT_SEQ", 0x02C, "RO", 0),
    Register("NEXT_SEQ", 0x030, "RO", 0),
    Register("QUARANTINED", 0x034, "RO", 0),
    Register("FATAL_CAUSE", 0x038, "RO", 0),
    Register("SB_SELECT", 0x03C, "RW", 0),
    Register("MAP_BASE", 0x040, "RW", 0),
    Register("BITMAP_BASE", 0x044, "RW", 0),
    Register("BAD_BLOCK_BASE", 0x048, "RW", 0),
    Register("READ_COUNT_BASE", 0x04C, "RW", 0),
    Register("JOURNAL_BASE", 0x050, "RW", 0),
    Register("SORT_BASE", 0x054, "RW", 0),
    Register("SORT_SIZE", 0x058, "RW", 0),
    Register("SCRATCH_BASE", 0x05C, "RW", 0),
    Register("SB_INFO", 0x060, "RO", 0),
    Register("GC_START", 0x080, "RW", 8),
    Register("GC_STOP", 0x084, "RW", 12),
    Register("RESERVE", 0x088, "RW", 2),
    Register("ERASE_GATE_TIMEOUT", 0x08C, "RW", 333_333),
    Register("READ_DISTURB", 0x090, "RW", 50_000),
    Register("CORRECTED_LIMIT", 0x094, "RW", 96),
    Register("EPOCH_CLOSES", 0x098, "RW", 16),
    Register("CHECKPOINT_OPENS", 0x09C, "RW", 64),
    Register("SEQ_SPAN_MARK", 0x0A0, "RW", 0x0010_0000),
    Register("ERR_DRAM_READ", 0x100, "RO", 0),
    Register("ERR_DRAM_WRITE", 0x104, "RO", 0),
    Register("ERR_ECC_CORRECTED", 0x108, "RO", 0),
    Register("ERR_ECC_DOUBLE", 0x10C, "RO", 0),
    Register("ERR_PROGRAM_FAIL", 0x110, "RO", 0),
    Register("ERR_ERASE_FAIL", 0x114, "RO", 0),
    Register("ERR_UNCORRECTABLE", 0x118, "RO", 0),
    Register("ERR_SUMMARY_LOST", 0x11C, "RO", 0),
    Register("ERR_DRAM_ADDR", 0x120, "RO", 0),
    Register("ERR_DRAM_INFO", 0x124, "RO", 0),
    Register("ERR_MEDIA_PPA", 0x128, "RO", 0),
    Register("ERR_MEDIA_INFO", 0x12C, "RO", 0),
    Register("HOST_READS", 0x200, "RO", 0),
    Register("HOST_WRITES", 0x204, "RO", 0),
    Register("HOST_TRIMS", 0x208, "RO", 0),
    Register("HOST_FLUSHES", 0x20C, "RO", 0),
    Register("HOST_READ_BLOCKS", 0x210, "RO", 0),
    Register("HOST_WRITE_BLOCKS", 0x214, "RO", 0),
    Register("SLOTS_DATA", 0x218, "RO", 0),
    Register("SLOTS_RELOCATION", 0x21C, "RO", 0),
    Register("SLOTS_PADDING", 0x220, "RO", 0),
    Register("SLOTS_SUMMARY", 0x224, "RO", 0),
    Register("SLOTS_CHECKPOINT", 0x228, "RO", 0),
    Register("NAND_READS", 0x22C, "RO", 0),
    Register("NAND_PROGRAMS", 0x230, "RO", 0),
    Register("NAND_ERASES", 0x234, "RO", 0),
    Register("RELOCATIONS", 0x238, "RO", 0),
    Register("CAS_FAILED", 0x23C, "RO", 0),
    Register("POISONED", 0x240, "RO", 0),
    Register("MAP_HITS", 0x244, "RO", 0),
    Register("MAP_MISSES", 0x248, "RO", 0),
    Register("INT_STATUS", 0x300, "W1C", 0),
    Register("INT_ENABLE", 0x304, "RW", 0),
    Register("INT_SET", 0x308, "W1S", 0),
]

BY_NAME = {register.name: register for register in REGISTERS}
LAYOUT_REGISTERS = [
    "MAP_BASE",
    "BITMAP_BASE",
    "BAD_BLOCK_BASE",
    "READ_COUNT_BASE",
    "JOURNAL_BASE",
    "SORT_BASE",
    "SCRATCH_BASE",
]

CONTROL_FORMAT = 1 << 0
CONTROL_MOUNT = 1 << 1
CONTROL_CHECKPOINT = 1 << 2
CONTROL_PRECLEARED = 1 << 3

STATUS_BITS = {
    "MOUNTED": 0,
    "FORMATTING": 1,
    "MOUNTING": 2,
    "CHECKPOINTING": 3,
    "CHECKPOINT_PENDING": 4,
    "STOPPED": 5,
    "THROTTLED": 6,
    "GC_ACTIVE": 7,
    "DIES_IDLE": 8,
    "ROOT_SB": 9,
}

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

BASE_SHIFT = 12

def status_bit(name):
    return 1 << STATUS_BITS[name]


def int_bit(name):
    return 1 << INT_BITS[name]


def geometry_word(dies, planes, sbs):
    return (sbs << 16) | (planes << 8) | dies


def stream_fields(word):
    return {"open": word >> 31 & 1, "wl": word >> 10 & 0x3FF, "sb": word & 0x3FF}


class Registers:
    def __init__(self, dut, clock, prefix="apb"):
        self.host = ApbHost(ApbBus.from_prefix(dut, prefix), clock)
        self.host.return_int = True
        self.host.log.setLevel("WARNING")

    async def read(self, name, error_expected=False):
        return await self.host.read(BY_NAME[name].offset, error_expected=error_expected)

    async def write(self, name, value, strb=-1, error_expected=False):
        await self.host.write(BY_NAME[name].offset, value, strb=strb, error_expected=error_expected)

    async def read_offset(self, offset, error_expected=False):
        return await self.host.read(offset, error_expected=error_expected)

    async def write_offset(self, offset, value, error_expected=False):
        await self.host.write(offset, value, error_expected=error_expected)

    async def status(self):
        return await self.read("STATUS")
