from dataclasses import dataclass, field

from .formats import (
    DIE_OK,
    DIE_PROGRAM,
    ENTRY_POISON,
    POSITION,
    ROOT_HEADER,
    ROOT_MAGIC,
    SLOT_BYTES,
    UNIT_ALLOC,
    UNIT_CKPT,
    UNIT_MOUNT,
    Ppa,
)
from .model import (
    CHECKPOINT_SUPERBLOCK_LIMIT,
    NEVER_WRITTEN,
    RESUME_POSITIONS,
    ROOT_CHECKPOINT_ENTRY,
    ROOT_RESUME_ENTRY,
    ROOT_STREAM_ENTRY,
    ROOT_SUPERBLOCKS,
    STREAM_NAMES,
    checkpoint_parts,
    die_planes,
    root_position,
    slot_entries,
)
from .regs import CONTROL_CHECKPOINT, status_bit

ROOT_EXCLUSION_ENTRY = 94
ROOT_ENTRIES = 95
SB_TABLE_STATES = ["FREE", "OPEN", "CLOSED", "COLLECTING", "GATED", "CHECKPOINT", "ROOT", "QUARANTINE"]
SB_TABLE_COUNT_LOW = 20
SB_TABLE_COUNT_WIDTH = 22
SB_TABLE_STATE_LOW = 17
SB_TABLE_PROTECTED = 16
KIB = 1 << 10


@dataclass
class Root:
    block: int
    wl: int
    die: int
    header: dict
    checkpoint: list
    streams: list
    resumes: list
    excluded: int
    entries: list

    @property
    def root_seq(self):
        return self.header["root_seq"]

    @property
    def s0(self):
        return self.header["s0"]

    @property
    def location(self):
        return (self.block, self.wl, self.die)

    def describe(self):
        return f"root {self.root_seq} (S0 {self.s0:#x}) at root superblock {self.block} word line {self.wl} die {self.die}"


def root_ppa(block, wl, die):
    return Ppa(die, 0, block, 3 * wl, 0)


def decode_root(data, block=0, wl=0, die=0):
    """A root slot as the interface specification lays it out, or None when its magic does not match."""
    entries = slot_entries(data)
    header = ROOT_HEADER.unpack(entries[0])
    if header.magic != ROOT_MAGIC:
        return None
    used = min(header.checkpoint_sbs, CHECKPOINT_SUPERBLOCK_LIMIT)
    checkpoint = [root_position(entries, ROOT_CHECKPOINT_ENTRY + 3 * index, always=True) for index in range(used)]
    streams = [root_position(entries, ROOT_STREAM_ENTRY + 3 * stream) for stream in range(len(STREAM_NAMES))]
    resumes = []
    for stream in range(len(STREAM_NAMES)):
        positions = []
        for index in range(RESUME_POSITIONS):
            position = root_position(entries, ROOT_RESUME_ENTRY + 3 * (RESUME_POSITIONS * stream + index))
            if position is not None:
                positions.append(position)
        resumes.append(positions)
    excluded = entries[ROOT_EXCLUSION_ENTRY] & ((1 << 64) - 1)
    return Root(block, wl, die, dict(header), checkpoint, streams, resumes, excluded, entries)


def read_roots(nand, geometry):
    """Every readable root of both root superblocks, in log order."""
    roots = []
    for block in range(ROOT_SUPERBLOCKS):
        for wl in range(geometry.wls):
            for die in range(geometry.dies):
                outcome = nand.peek(root_ppa(block, wl, die))
                if outcome.result != DIE_OK or outcome.data is None:
                    continue
                root = decode_root(outcome.data, block, wl, die)
                if root is not None:
                    roots.append(root)
    return roots


def newest_root(roots):
    return max(roots, key=lambda root: root.root_seq, default=None)


def root_locations(geometry, excluded=(0, 0)):
    """Places of roots 1, 2, 3 and so on after format, when no root program fails: die word lines in
    stream order over the dies not excluded, then the other root superblock from word line 0."""
    block = 0
    while True:
        for wl in range(geometry.wls):
            for die in range(geometry.dies):
                if not excluded[block] >> die & 1:
                    yield (block, wl, die)
        block ^= 1


def expected_location(geometry, root_seq, excluded=(0, 0)):
    for number, location in enumerate(root_locations(geometry, excluded), start=1):
        if number == root_seq:
            return location
    raise ValueError("root sequence numbers start at 1")


def good_members(nand, geometry, sb, retired=()):
    """Member mask of a superblock opened now: every plane whose block is neither bad nor failed its erase."""
    mask = 0
    bad = nand.factory_bad | nand.erase_failed | set(retired)
    for die in range(geometry.dies):
        for plane in range(geometry.planes):
            if (die, plane, sb) not in bad:
                mask |= 1 << (4 * die + plane)
    return mask


def stream_dwls(geometry, mask):
    """Die word lines of a superblock in stream order over its member dies."""
    dies = [die for die in range(geometry.dies) if die_planes(mask, die)]
    return [(wl, die) for wl in range(geometry.wls) for die in dies]


# checkpoint image


def part_names(geometry, fresh):
    names = [] if fresh else ["map"] + [("bitmap", sb) for sb in range(geometry.sbs)]
    return names + ["bad_blocks", "read_counts", "sb_table"]


def image_pages(geometry, root):
    """Page keys of the image in order: checkpoint superblocks in list order, die word lines in stream
    order, good planes of the recorded mask, then lower, middle and upper page."""
    pages = []
    for position in root.checkpoint:
        for wl, die in stream_dwls(geometry, position.mask):
            planes = die_planes(position.mask, die)
            for plane in range(geometry.planes):
                if planes >> plane & 1:
                    pages += [(die, plane, position.sb, 3 * wl + level) for level in range(3)]
    return pages


@dataclass
class Image:
    geometry: object
    fresh: bool
    parts: dict = field(default_factory=dict)

    def map_entries(self):
        raw = self.parts.get("map", b"")
        return [int.from_bytes(raw[4 * lba : 4 * lba + 4], "little") for lba in range(self.geometry.lbas)]

    def bitmap_bits(self):
        bits = set()
        size = 3 * self.geometry.wls * 128
        for sb in range(self.geometry.sbs):
            value = int.from_bytes(self.parts.get(("bitmap", sb), b"")[:size], "little")
            while value:
                low = value & -value
                bits.add((sb << 21) | (low.bit_length() - 1))
                value ^= low
        return bits

    def sb_table(self):
        raw = self.parts["sb_table"]
        table = {}
        for sb in range(self.geometry.sbs):
            word = int.from_bytes(raw[8 * sb : 8 * sb + 8], "little")
            table[sb] = {
                "count": word >> SB_TABLE_COUNT_LOW & ((1 << SB_TABLE_COUNT_WIDTH) - 1),
                "state": SB_TABLE_STATES[word >> SB_TABLE_STATE_LOW & 7],
                "protected": word >> SB_TABLE_PROTECTED & 1,
                "high": word >> 42,
            }
        return table

    def read_counts(self):
        raw = self.parts["read_counts"]
        return [int.from_bytes(raw[2 * index : 2 * index + 2], "little") for index in range(len(raw) // 2)]


def read_image(nand, geometry, root):
    """Reassembles the image named by a root from the NAND model, slot by slot. Returns (image, problems)."""
    fresh = bool(root.header["fresh"])
    image = Image(geometry, fresh)
    problems = []
    pages = image_pages(geometry, root)
    slot = 0
    for name, slots in zip(part_names(geometry, fresh), checkpoint_parts(geometry, fresh)):
        chunks = []
        for _ in range(slots):
            page, offset = divmod(slot, 4)
            slot += 1
            if page >= len(pages):
                problems.append(f"{root.describe()}: part {name} runs past the {len(pages)} pages of its superblocks")
                chunks.append(bytes(SLOT_BYTES))
                continue
            die, plane, block, number = pages[page]
            outcome = nand.peek(Ppa(die, plane, block, number, offset))
            if outcome.result != DIE_OK or outcome.data is None:
                problems.append(
                    f"{root.describe()}: image slot {slot - 1} (part {name}) at die {die} plane {plane} block {block} "
                    f"page {number} slot {offset} reads result {outcome.result}"
                )
                chunks.append(bytes(SLOT_BYTES))
                continue
            chunks.append(outcome.data.as_bytes())
        image.parts[name] = b"".join(chunks)
    return image, problems


def image_dwls(geometry, root, fresh):
    """Die word lines that the image must program, per checkpoint superblock."""
    pages = -(-sum(checkpoint_parts(geometry, fresh)) // 4)
    counts = []
    for position in root.checkpoint:
        dwls = 0
        for wl, die in stream_dwls(geometry, position.mask):
            if pages <= 0:
                break
            pages -= 3 * bin(die_planes(position.mask, die)).count("1")
            dwls += 1
        counts.append(dwls)
    return counts, pages


def bad_block_table(geometry, bad):
    table = bytearray(-(-geometry.sbs * 32 // (4 * KIB)) * 4 * KIB)
    for die, plane, block in bad:
        index = block * 256 + die * 4 + plane
        table[index // 8] |= 1 << (index % 8)
    return bytes(table)


# model-side expectations


@dataclass
class Request:
    """What the testbench knew when a checkpoint was asked for."""

    cycle: int
    order: int
    next_seq: int
    root_seq: int
    checkpoint_seq: int
    streams: dict
    versions: dict
    appended: dict
    roots: list

    def allowed(self, lba):
        outcomes = set()
        for version in self.versions.get(lba, [NEVER_WRITTEN]) + self.appended.get(lba, []):
            outcomes |= version.entry_outcomes()
        return outcomes

    def stop(self, model):
        if self._listener in model.version_listeners:
            model.version_listeners.remove(self._listener)


def versions_in_effect(history):
    """Versions of an LBA that a map change numbered below a later S0 may still show: the newest
    completed or durable one and everything accepted after it."""
    start = max((index for index, version in enumerate(history) if version.completed is not None or version.durable), default=None)
    return [NEVER_WRITTEN] + list(history) if start is None else list(history[start:])


async def note_request(env):
    """Snapshot of the model and the registers, taken just before CONTROL.CHECKPOINT is written."""
    model = env.model
    versions = {lba: versions_in_effect(history) for lba, history in model.history.items()}
    appended = {}

    def listener(lba, version):
        appended.setdefault(lba, []).append(version)

    model.version_listeners.append(listener)
    streams = {}
    for name in ("STREAM_HOT", "STREAM_COLD", "STREAM_GC"):
        streams[name] = await env.regs.read(name)
    request = Request(
        cycle=env.cycle,
        order=model.order,
        next_seq=await env.regs.read("NEXT_SEQ"),
        root_seq=await env.regs.read("ROOT_SEQ"),
        checkpoint_seq=await env.regs.read("CHECKPOINT_SEQ"),
        streams=streams,
        versions=versions,
        appended=appended,
        roots=read_roots(env.nand, env.geometry),
    )
    request._listener = listener
    return request


def program_confirmations(env, until):
    """(block, wl, die) -> cycle a program status OK transferred for it since its block's last erase before until."""
    erased = {}
    for cycle, die, planes, block, unit, failed in env.channels.erases:
        if cycle <= until:
            erased[(block, die)] = cycle
    confirmed = {}
    for cycle, status in env.status_cycles:
        command = status.command
        if command.kind != DIE_PROGRAM or status.fields["result"] != DIE_OK:
            continue
        block, die = command.header["block"], command.die
        if cycle < erased.get((block, die), 0):
            continue
        confirmed.setdefault((block, command.header["page"] // 3, die), cycle)
    return confirmed


def stream_superblocks(env, request, done_cycle):
    """Superblocks a stream may have held at S0: those named by the stream registers at the request
    and every superblock that a stream opened between the request and the commit."""
    names = {value & 0x3FF for value in request.streams.values() if value >> 31 & 1}
    for cycle, die, planes, block, unit, failed in env.channels.erases:
        if unit in (UNIT_ALLOC, UNIT_MOUNT) and request.cycle <= cycle <= done_cycle:
            names.add(block)
    return names


def check_root(env, root, request, done_cycle, fresh, excluded=(0, 0), retired=()):
    """Header, checkpoint list, stream positions, resume positions and exclusion mask of a checkpoint's root."""
    geometry = env.geometry
    problems = []
    where = root.describe()
    header = root.header

    expected = {"dies": geometry.dies, "planes": geometry.planes, "sbs": geometry.sbs, "wls": geometry.wls}
    for name, value in expected.items():
        if header[name] != value:
            problems.append(f"{where}: header {name} is {header[name]}, the build has {value}")
    if header["reserved"]:
        problems.append(f"{where}: reserved header bits {header['reserved']:#x}")
    if root.root_seq != request.root_seq + 1:
        problems.append(f"{where}: root sequence follows {request.root_seq}, so it must be {request.root_seq + 1}")
    if header["fresh"] != int(fresh):
        problems.append(f"{where}: fresh flag {header['fresh']}, expected {int(fresh)}")
    location = expected_location(geometry, root.root_seq, excluded)
    if root.location != location:
        problems.append(f"{where}: expected at root superblock {location[0]} word line {location[1]} die {location[2]}")
    if fresh:
        if root.s0 != 1:
            problems.append(f"{where}: the root written by format has S0 1")
    elif (root.s0 - request.next_seq) % (1 << 32) >= 1 << 31:
        problems.append(f"{where}: S0 lies below NEXT_SEQ {request.next_seq:#x} read before the request")

    # checkpoint superblocks
    used = header["checkpoint_sbs"]
    if not 1 <= used <= CHECKPOINT_SUPERBLOCK_LIMIT:
        problems.append(f"{where}: {used} checkpoint superblocks, outside 1 to {CHECKPOINT_SUPERBLOCK_LIMIT}")
    numbers = [position.sb for position in root.checkpoint]
    if len(set(numbers)) != len(numbers) or any(sb < ROOT_SUPERBLOCKS or sb >= geometry.sbs for sb in numbers):
        problems.append(f"{where}: checkpoint superblocks {numbers} are not distinct data superblocks")
    previous = newest_root(request.roots)
    if previous is not None and set(numbers) & {position.sb for position in previous.checkpoint}:
        problems.append(f"{where}: reuses a superblock of the checkpoint of root {previous.root_seq}")
    for position in root.checkpoint:
        if position.wl or position.die:
            problems.append(f"{where}: checkpoint superblock {position.sb} names word line {position.wl} die {position.die}")
        members = good_members(env.nand, geometry, position.sb, retired)
        if position.mask != members:
            problems.append(f"{where}: checkpoint superblock {position.sb} mask {position.mask:#x}, its good blocks give {members:#x}")
    counts, left = image_dwls(geometry, root, fresh)
    if left > 0:
        problems.append(f"{where}: {used} checkpoint superblocks leave {left} pages of the image without a place")
    elif counts and counts[-1] == 0:
        problems.append(f"{where}: the image fits fewer than {used} checkpoint superblocks")

    # stream positions
    confirmed = program_confirmations(env, done_cycle)
    held = stream_superblocks(env, request, done_cycle)
    for stream, position in enumerate(root.streams):
        name = STREAM_NAMES[stream]
        if position is None:
            problems.append(f"{where}: no position for the {name} stream")
            continue
        if position.sb not in held:
            problems.append(f"{where}: {name} stream position names superblock {position.sb}, not one of {sorted(held)}")
        members = good_members(env.nand, geometry, position.sb, retired)
        if position.mask != members:
            problems.append(f"{where}: {name} stream superblock {position.sb} mask {position.mask:#x}, its good blocks give {members:#x}")
        order = stream_dwls(geometry, position.mask)
        if (position.wl, position.die) not in order:
            problems.append(f"{where}: {name} stream position word line {position.wl} die {position.die} is no member die word line")
            continue
        index = order.index((position.wl, position.die))
        missing = [dwl for dwl in order[:index] if confirmed.get((position.sb,) + dwl, done_cycle + 1) > done_cycle]
        if missing:
            problems.append(f"{where}: {name} stream position word line {position.wl} die {position.die} lies past die word line {missing[0]}, unconfirmed at the commit")

    if any(root.resumes):
        problems.append(f"{where}: a checkpoint root holds resume positions")
    if root.excluded != excluded[root.block]:
        problems.append(f"{where}: exclusion mask {root.excluded:#x}, expected {excluded[root.block]:#x}")
    if root.entries[ROOT_EXCLUSION_ENTRY] >> 64:
        problems.append(f"{where}: exclusion entry bits 127:64 set")
    stray = [index for index in range(ROOT_ENTRIES, len(root.entries)) if root.entries[index]]
    if stray:
        problems.append(f"{where}: entry {stray[0]} past the exclusion mask is not zero")
    for index in range(ROOT_CHECKPOINT_ENTRY, ROOT_EXCLUSION_ENTRY, 3):
        if POSITION.get(root.entries[index], "reserved"):
            problems.append(f"{where}: reserved bits of position entry {index} set")
    return problems


def check_image(env, root, request, fresh, exact=False, retired=()):
    """Image parts against the model: map entries for every LBA, the bad-block table, and with exact
    (no map change after the request) the bitmap and the superblock table as well."""
    geometry = env.geometry
    image, problems = read_image(env.nand, geometry, root)
    where = root.describe()
    table = bad_block_table(geometry, env.nand.factory_bad | set(retired))
    if image.parts["bad_blocks"] != table[: len(image.parts["bad_blocks"])]:
        problems.append(f"{where}: the bad-block part differs from the table firmware wrote")
    sb_table = image.sb_table()
    for sb in range(ROOT_SUPERBLOCKS):
        if sb_table[sb]["state"] != "ROOT":
            problems.append(f"{where}: superblock table gives root superblock {sb} state {sb_table[sb]['state']}")
    if any(entry["high"] for entry in sb_table.values()):
        problems.append(f"{where}: superblock table bits 63:42 set")

    if fresh:
        if any(image.read_counts()):
            problems.append(f"{where}: read counts of a fresh image are not zero")
        for sb, entry in sb_table.items():
            if entry["count"]:
                problems.append(f"{where}: fresh superblock table gives superblock {sb} count {entry['count']}")
        return image, problems

    entries = image.map_entries()
    mapped = {}
    for lba, entry in enumerate(entries):
        allowed = request.allowed(lba)
        if entry == 0:
            if "unmapped" not in allowed:
                problems.append(f"{where}: image maps LBA {lba:#x} unmapped, the model allows {sorted(map(str, allowed))}")
            continue
        if entry & ENTRY_POISON:
            if "poisoned" not in allowed:
                problems.append(f"{where}: image maps LBA {lba:#x} poisoned, the model allows {sorted(map(str, allowed))}")
            continue
        ppa = Ppa.unpack(entry)
        mapped[ppa.bitmap_index] = lba
        if ppa.block < ROOT_SUPERBLOCKS or ppa.die >= geometry.dies or ppa.plane >= geometry.planes:
            problems.append(f"{where}: image maps LBA {lba:#x} to {ppa}, outside the data superblocks")
            continue
        outcome = env.nand.peek(ppa)
        if outcome.result != DIE_OK or outcome.data is None:
            problems.append(f"{where}: image maps LBA {lba:#x} to {ppa}, which reads result {outcome.result}")
            continue
        if outcome.oob_lba != lba or ("data", outcome.data.tag) not in allowed:
            problems.append(
                f"{where}: image maps LBA {lba:#x} to {ppa} holding LBA {outcome.oob_lba:#x} tag {outcome.data.tag}, "
                f"the model allows {sorted(map(str, allowed))}"
            )
    if not exact:
        return image, problems

    bits = image.bitmap_bits()
    for index in sorted(bits - set(mapped))[:8]:
        problems.append(f"{where}: image bitmap sets {Ppa.from_bitmap_index(index)}, which no LBA of the image map holds")
    for index in sorted(set(mapped) - bits)[:8]:
        problems.append(f"{where}: image maps LBA {mapped[index]:#x} to {Ppa.from_bitmap_index(index)}, whose bitmap bit is clear")
    population = {}
    for index in bits:
        population[index >> 21] = population.get(index >> 21, 0) + 1
    for sb, entry in sb_table.items():
        if sb >= ROOT_SUPERBLOCKS and entry["count"] != population.get(sb, 0):
            problems.append(f"{where}: superblock table gives superblock {sb} count {entry['count']}, its image bitmap {population.get(sb, 0)}")
    return image, problems


def checkpoint_programs(env, since, image=True):
    """Programs of the checkpoint unit from a cycle on: image (data superblocks) or roots."""
    return [
        command
        for command in env.channels.die_commands
        if command.kind == DIE_PROGRAM
        and command.header["unit"] == UNIT_CKPT
        and command.arrival >= since
        and (command.header["block"] >= ROOT_SUPERBLOCKS) == image
    ]


async def run_checkpoint(env, timeout):
    """Requests a checkpoint and waits, under a cycle bound, until the request and the run have ended."""
    await env.regs.write("CONTROL", CONTROL_CHECKPOINT)
    await env.wait_register("CONTROL", lambda value: not value & CONTROL_CHECKPOINT, timeout, "the checkpoint request to end")
    await env.wait_register("STATUS", lambda value: not value & status_bit("CHECKPOINTING"), timeout, "CHECKPOINTING to drop")
    return env.cycle


async def committed_root(env, request, timeout):
    """Runs one checkpoint and returns its root, failing if none was written."""
    done = await run_checkpoint(env, timeout)
    request.stop(env.model)
    root = newest_root(read_roots(env.nand, env.geometry))
    if root is None or root.root_seq <= request.root_seq:
        status = await env.regs.read("INT_STATUS")
        raise AssertionError(
            f"the checkpoint ended without a new root (ROOT_SEQ {await env.regs.read('ROOT_SEQ')}, "
            f"INT_STATUS {status:#06x}, newest root on the media {root.describe() if root else 'none'})"
        )
    return root, done
