"""Packing helpers and geometry rules of the write allocator, taken from the specification."""

LEVELS = 3
SLOTS_PER_PAGE = 4
PLANE_SLOTS = LEVELS * SLOTS_PER_PAGE
MAX_PLANES = 4
RECORDS_PER_SUMMARY = 255
OPEN_RECORDS = 4
ALL_ONES_32 = 0xFFFF_FFFF

STREAM_HOT, STREAM_COLD, STREAM_GC = 0, 1, 2
STREAMS = (STREAM_HOT, STREAM_COLD, STREAM_GC)

MAP_LOOKUP, MAP_UPDATE, MAP_CAS, MAP_TRIM = 0, 1, 2, 3
CLIENT_FRONTEND, CLIENT_ALLOC = 0, 1
DIE_READ, DIE_PROGRAM, DIE_ERASE = 0, 1, 2
UNIT_ALLOC = 1
SOURCE_HANDLE, SOURCE_DRAM, SOURCE_PAD = 0, 1, 2
DIE_OK, DIE_PROGRAM_FAIL, DIE_ERASE_FAIL = 0, 1, 2
BUFFER_RETAIN, BUFFER_RELEASE = 0, 1
CONTROL_OPEN = 1
DRAM_CLIENT_ALLOC = 6

# struct layouts, most significant field first
PPA = [("die", 6), ("plane", 2), ("block", 10), ("page", 11), ("slot", 2)]
WRITE_BLOCK = [("tag", 8), ("offset", 16), ("lba", 31), ("handle", 16), ("stream", 2)]
RELOCATION = [("lba", 31), ("victim", 31), ("handle", 16)]
RELOCATION_DONE = [("victim", 31), ("lba", 31), ("success", 1)]
MAP_REQ = [("op", 2), ("client", 2), ("id", 16), ("lba", 31), ("last", 4), ("expected", 32),
           ("desired", 32)]
MAP_RESP = [("client", 2), ("id", 16), ("changed", 1), ("seq", 32), ("previous", 32)]
BUFFER_MSG = [("op", 1), ("handle", 16)]
DIE_BEAT = [("die", 6), ("first", 1), ("last", 1), ("data", 128)]
DIE_HEADER = [("kind", 2), ("die", 6), ("unit", 3), ("index", 13), ("priority_read", 1),
              ("to_dram", 1), ("planes", 4), ("block", 10), ("page", 11), ("slots", 4),
              ("dram_addr", 34), ("reserved", 39)]
DIE_SLOT = [("source", 2), ("dram_addr", 34), ("handle", 16), ("oob_lba", 32), ("oob_seq", 32),
            ("reserved", 12)]
DIE_STATUS = [("unit", 3), ("index", 13), ("die", 6), ("result", 3), ("slot", 2), ("last", 1),
              ("failed_planes", 4), ("corrected", 8), ("handle", 16), ("oob_lba", 32),
              ("oob_seq", 32)]
DRAM_CMD = [("tag", 5), ("addr", 34), ("len", 8)]
DRAM_RBEAT = [("tag", 5), ("data", 128), ("resp", 2), ("last", 1)]
DWL = [("stream", 2), ("die", 6), ("sb", 10), ("wl", 10)]
DWL_DONE = DWL + [("ok", 1)]
DWL_SEAL = [("stream", 2), ("die", 6), ("data_slots", 6), ("records", 6), ("summaries", 6)]
DWL_STAGED = [("stream", 2), ("die", 6), ("page", 22)]
DWL_REF = [("stream", 2), ("die", 6)]
CONTROL = [("seq", 32), ("control", 1), ("kind", 4), ("stream", 2), ("sb", 10), ("chunk", 2),
           ("die", 6), ("plane", 2), ("reserved", 5), ("payload", 64)]
MEDIA_FAIL = DWL + [("planes", 4)]
RESUME_POSITION = [("open", 1), ("wl", 10), ("sb", 10), ("members", 256), ("skipped", 64)]
ANSWER = [("hit", 1), ("handle", 16)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def width(fields):
    return sum(field_width for _, field_width in fields)


def ppa_word(die, plane, block, page, slot):
    return pack(PPA, {"die": die, "plane": plane, "block": block, "page": page, "slot": slot})


def position(plane, level, slot):
    return plane * PLANE_SLOTS + level * SLOTS_PER_PAGE + slot


def good_positions(planes):
    """Member positions of a die word line in increasing k."""
    return [position(plane, level, slot)
            for plane in range(MAX_PLANES) if planes >> plane & 1
            for level in range(LEVELS) for slot in range(SLOTS_PER_PAGE)]


def position_ppa(die, sb, wl, k):
    plane, rest = divmod(k, PLANE_SLOTS)
    level, slot = divmod(rest, SLOTS_PER_PAGE)
    return ppa_word(die, plane, sb, 3 * wl + level, slot)


def summaries_for(records):
    return max(1, -(-records // RECORDS_PER_SUMMARY))


def data_fits(data, records, good):
    """Another data slot fits while (data + 1) + max(1, ceil((r + 1) / 255)) <= S."""
    return data + 1 + summaries_for(records + 1) <= good
