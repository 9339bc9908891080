from dataclasses import dataclass


class Format:
    """Packed struct, fields listed MSB first as in the interface specification."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.layout = {}
        low = self.width
        for field, width in fields:
            low -= width
            self.layout[field] = (low, width)

    def pack(self, **values):
        word = 0
        for field, value in values.items():
            low, width = self.layout[field]
            value = int(value)
            if value < 0 or value >= 1 << width:
                raise ValueError(f"{self.name}.{field} = {value:#x} does not fit {width} bits")
            word |= value << low
        return word

    def unpack(self, word):
        word = int(word)
        return Fields({field: (word >> low) & ((1 << width) - 1) for field, (low, width) in self.layout.items()})

    def get(self, word, field):
        low, width = self.layout[field]
        return (int(word) >> low) & ((1 << width) - 1)


class Fields(dict):
    __getattr__ = dict.__getitem__


HOST_CMD = Format("host_cmd_t", [("op", 2), ("tag", 8), ("lba", 32), ("nlb", 16), ("cold", 1)])
WRITE_HANDLE = Format("write_handle_t", [("tag", 8), ("handle", 16)])
READ_RESULT = Format("read_result_t", [("tag", 8), ("offset", 16), ("handle", 16), ("status", 4)])
COMPLETION = Format("completion_t", [("tag", 8), ("status", 4)])
BUFFER_MSG = Format("buffer_msg_t", [("op", 1), ("handle", 16)])

DIE_HEADER = Format(
    "die_header_t",
    [
        ("kind", 2),
        ("die", 6),
        ("unit", 3),
        ("index", 13),
        ("priority_read", 1),
        ("to_dram", 1),
        ("planes", 4),
        ("block", 10),
        ("page", 11),
        ("slots", 4),
        ("dram_addr", 34),
        ("reserved", 39),
    ],
)
DIE_SLOT = Format(
    "die_slot_t",
    [("source", 2), ("dram_addr", 34), ("handle", 16), ("oob_lba", 32), ("oob_seq", 32), ("reserved", 12)],
)
DIE_STATUS = Format(
    "die_status_t",
    [
        ("unit", 3),
        ("index", 13),
        ("die", 6),
        ("result", 3),
        ("slot", 2),
        ("last", 1),
        ("failed_planes", 4),
        ("corrected", 8),
        ("handle", 16),
        ("oob_lba", 32),
        ("oob_seq", 32),
    ],
)

MAP_RECORD = Format("map_record_t", [("seq", 32), ("control", 1), ("lba", 31), ("previous", 32), ("desired", 32)])
CONTROL_RECORD = Format(
    "control_record_t",
    [
        ("seq", 32),
        ("control", 1),
        ("kind", 4),
        ("stream", 2),
        ("sb", 10),
        ("chunk", 2),
        ("die", 6),
        ("plane", 2),
        ("reserved", 5),
        ("payload", 64),
    ],
)
SUMMARY_HEADER = Format(
    "summary_header_t",
    [
        ("magic", 16),
        ("stream", 2),
        ("mount_pad", 1),
        ("previous_dropped", 1),
        ("sb", 10),
        ("wl", 10),
        ("die", 6),
        ("records", 8),
        ("summary_index", 6),
        ("summaries", 6),
        ("first_seq", 32),
        ("reserved", 30),
    ],
)
ROOT_HEADER = Format(
    "root_header",
    [
        ("magic", 16),
        ("root_seq", 32),
        ("s0", 32),
        ("dies", 7),
        ("planes", 3),
        ("sbs", 11),
        ("wls", 10),
        ("checkpoint_sbs", 3),
        ("fresh", 1),
        ("reserved", 13),
    ],
)
POSITION = Format("position", [("sb", 10), ("wl", 10), ("die", 6), ("valid", 1), ("reserved", 101)])

SUMMARY_MAGIC = 0xD5F1
ROOT_MAGIC = 0xD5F2

# host_op_e
OP_READ, OP_WRITE, OP_TRIM, OP_FLUSH = range(4)

# host_status_e
STATUS_OK = 0
STATUS_UNWRITTEN = 1
STATUS_POISONED = 2
STATUS_UNCORRECTABLE = 3
STATUS_LBA_RANGE = 4
STATUS_ZERO_LENGTH = 5
STATUS_DUPLICATE_TAG = 6
STATUS_NOT_READY = 7

BUFFER_RETAIN, BUFFER_RELEASE = 0, 1

# die_cmd_e, slot_source_e, die_result_e
DIE_READ, DIE_PROGRAM, DIE_ERASE = range(3)
SOURCE_HANDLE, SOURCE_DRAM, SOURCE_PAD = range(3)
DIE_OK, DIE_PROGRAM_FAIL, DIE_ERASE_FAIL, DIE_UNCORRECTABLE, DIE_ERASED = range(5)

# die_unit_e
UNIT_FRONTEND, UNIT_ALLOC, UNIT_GC, UNIT_HEALTH, UNIT_CKPT, UNIT_MOUNT = range(6)

OOB_NONE = 0xFFFF_FFFF
SLOT_BYTES = 4096
ENTRY_POISON = 1 << 31


@dataclass(frozen=True)
class Ppa:
    die: int
    plane: int
    block: int
    page: int
    slot: int

    @staticmethod
    def unpack(value):
        value = int(value)
        return Ppa((value >> 25) & 0x3F, (value >> 23) & 0x3, (value >> 13) & 0x3FF, (value >> 2) & 0x7FF, value & 0x3)

    def pack(self):
        return (self.die << 25) | (self.plane << 23) | (self.block << 13) | (self.page << 2) | self.slot

    @property
    def wl(self):
        return self.page // 3

    @property
    def level(self):
        return self.page % 3

    @property
    def position(self):
        return 12 * self.plane + 4 * self.level + self.slot

    @property
    def bitmap_index(self):
        return (self.block << 21) | (self.page << 10) | (self.die << 4) | (self.plane << 2) | self.slot

    @staticmethod
    def from_bitmap_index(index):
        return Ppa((index >> 4) & 0x3F, (index >> 2) & 0x3, (index >> 21) & 0x3FF, (index >> 10) & 0x7FF, index & 0x3)


def position_ppa(die, block, wl, position):
    plane, rest = divmod(position, 12)
    level, slot = divmod(rest, 4)
    return Ppa(die, plane, block, 3 * wl + level, slot)


def entry_mapped(entry):
    return entry != 0 and not entry & ENTRY_POISON


def entry_poisoned(entry):
    return bool(entry & ENTRY_POISON)
