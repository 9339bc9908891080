import random
from types import SimpleNamespace

from tb.buffers import SlotData
from tb.formats import OOB_NONE, POSITION, ROOT_HEADER, ROOT_MAGIC, SLOT_BYTES, UNIT_ALLOC, Ppa
from tb.model import Geometry, ReferenceModel, checkpoint_parts
from tb.nand import NandArray
from tb.roots import (
    Request,
    bad_block_table,
    check_image,
    check_root,
    decode_root,
    expected_location,
    image_dwls,
    image_pages,
    newest_root,
    part_names,
    read_image,
    read_roots,
    root_ppa,
    versions_in_effect,
)

GEOMETRY = Geometry(dies=2, planes=2, sbs=16, wls=6, lbas=2000)
ALL_GOOD = 0x33


def root_bytes(root_seq, s0, checkpoint, streams=(), excluded=0, fresh=False):
    entries = [0] * 256
    entries[0] = ROOT_HEADER.pack(
        magic=ROOT_MAGIC, root_seq=root_seq, s0=s0, dies=GEOMETRY.dies, planes=GEOMETRY.planes, sbs=GEOMETRY.sbs,
        wls=GEOMETRY.wls, checkpoint_sbs=len(checkpoint), fresh=int(fresh),
    )

    def place(index, sb, wl, die, mask, valid):
        entries[index] = POSITION.pack(sb=sb, wl=wl, die=die, valid=valid)
        entries[index + 1] = mask & (1 << 128) - 1
        entries[index + 2] = mask >> 128

    for index, (sb, mask) in enumerate(checkpoint):
        place(1 + 3 * index, sb, 0, 0, mask, 1)
    for stream, (sb, wl, die, mask) in streams:
        place(13 + 3 * stream, sb, wl, die, mask, 1)
    entries[94] = excluded
    return SlotData(payload=b"".join(entry.to_bytes(16, "little") for entry in entries))


def program_root(nand, block, wl, die, data):
    contents = [(data, OOB_NONE, 0)] + [(None, OOB_NONE, 0)] * 11
    assert nand.program(die, 0b01, block, wl, contents) == 0


def test_root_decode_and_log_order():
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    streams = [(0, (5, 2, 1, ALL_GOOD)), (1, (6, 0, 0, ALL_GOOD)), (2, (7, 1, 0, 0x13))]
    program_root(nand, 0, 0, 0, root_bytes(1, 1, [(3, ALL_GOOD)], streams, fresh=True))
    program_root(nand, 0, 0, 1, root_bytes(2, 0x40, [(4, ALL_GOOD), (8, 0x31)], streams))
    program_root(nand, 0, 1, 0, root_bytes(3, 0x90, [(9, ALL_GOOD)], streams, excluded=0b10))

    # a torn root reads uncorrectable and is skipped
    program_root(nand, 0, 1, 1, root_bytes(4, 0xA0, [(10, ALL_GOOD)], streams))
    nand.inject_uncorrectable(root_ppa(0, 1, 1))

    roots = read_roots(nand, GEOMETRY)
    assert [root.root_seq for root in roots] == [1, 2, 3]
    assert [root.location for root in roots] == [(0, 0, 0), (0, 0, 1), (0, 1, 0)]
    newest = newest_root(roots)
    assert newest.root_seq == 3 and newest.s0 == 0x90 and newest.excluded == 0b10
    second = roots[1]
    assert [(position.sb, position.mask) for position in second.checkpoint] == [(4, ALL_GOOD), (8, 0x31)]
    assert [(position.sb, position.wl, position.die) for position in second.streams] == [(5, 2, 1), (6, 0, 0), (7, 1, 0)]
    assert second.streams[2].mask == 0x13
    assert roots[0].header["fresh"] == 1 and not any(roots[0].resumes)
    assert decode_root(SlotData(payload=bytes(SLOT_BYTES))) is None


def test_root_locations_skip_excluded_dies_and_switch():
    assert expected_location(GEOMETRY, 1) == (0, 0, 0)
    assert expected_location(GEOMETRY, 2) == (0, 0, 1)
    assert expected_location(GEOMETRY, 12) == (0, 5, 1)
    assert expected_location(GEOMETRY, 13) == (1, 0, 0)
    assert expected_location(GEOMETRY, 25) == (0, 0, 0)
    assert expected_location(GEOMETRY, 1, excluded=(0b01, 0)) == (0, 0, 1)
    assert expected_location(GEOMETRY, 7, excluded=(0b01, 0)) == (1, 0, 0)


def test_image_reassembles_every_part():
    rng = random.Random(5)
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    parts = checkpoint_parts(GEOMETRY)
    slots = [rng.randbytes(SLOT_BYTES) for _ in range(sum(parts))]
    root = decode_root(root_bytes(2, 0x40, [(3, 0x31)]))

    # die 0 keeps only plane 0 and die 1 both planes, so their die word lines hold 3 and 6 pages
    assert image_pages(GEOMETRY, root)[:8] == [(0, 0, 3, 0), (0, 0, 3, 1), (0, 0, 3, 2), (1, 0, 3, 0), (1, 0, 3, 1), (1, 0, 3, 2), (1, 1, 3, 0), (1, 1, 3, 1)]
    # 22 slots in 6 pages, over word line 0 of both dies
    assert sum(parts) == 22
    assert image_dwls(GEOMETRY, root, fresh=False) == ([2], -3)
    by_page = {}
    for index, page in enumerate(image_pages(GEOMETRY, root)):
        for slot in range(4):
            if 4 * index + slot < len(slots):
                by_page[Ppa(page[0], page[1], page[2], page[3], slot)] = slots[4 * index + slot]
    for ppa, payload in by_page.items():
        nand.store(ppa, SlotData(payload=payload), OOB_NONE, 0)

    image, problems = read_image(nand, GEOMETRY, root)
    assert problems == []
    start = 0
    for name, count in zip(part_names(GEOMETRY, False), parts):
        assert image.parts[name] == b"".join(slots[start : start + count]), name
        start += count

    # a lost page of the image is reported
    first = next(iter(by_page))
    nand.inject_uncorrectable(first)
    assert read_image(nand, GEOMETRY, root)[1]


def test_bad_block_table_bits():
    table = bad_block_table(GEOMETRY, {(1, 1, 3)})
    index = 3 * 256 + 1 * 4 + 1
    assert table[index // 8] == 1 << index % 8 and sum(table) == table[index // 8]


def image_slots(parts):
    slots = []
    for name in part_names(GEOMETRY, False):
        raw = bytes(parts.get(name, b""))
        count = checkpoint_parts(GEOMETRY)[part_names(GEOMETRY, False).index(name)]
        raw = raw + bytes(count * SLOT_BYTES - len(raw))
        slots += [raw[SLOT_BYTES * index : SLOT_BYTES * (index + 1)] for index in range(count)]
    return slots


def test_image_checked_against_the_model():
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    model = ReferenceModel(GEOMETRY)
    placed = {5: (Ppa(0, 0, 4, 0, 0), 0x55), 6: (Ppa(1, 1, 4, 1, 2), 0x66)}
    for lba, (ppa, tag) in placed.items():
        model.complete(model.accept_write(lba, [tag]), 10)
        nand.store(ppa, SlotData(tag=tag), lba, lba)

    entries = bytearray(4 * GEOMETRY.lbas)
    bitmap = bytearray(3 * GEOMETRY.wls * 128)
    for lba, (ppa, _) in placed.items():
        entries[4 * lba : 4 * lba + 4] = ppa.pack().to_bytes(4, "little")
        index = ppa.bitmap_index & ((1 << 21) - 1)
        bitmap[index // 8] |= 1 << index % 8
    table = bytearray(8 * GEOMETRY.sbs)
    for sb, word in ((0, 6 << 17), (1, 6 << 17), (4, 2 << 20 | 2 << 17)):
        table[8 * sb : 8 * sb + 8] = word.to_bytes(8, "little")
    parts = {"map": entries, ("bitmap", 4): bitmap, "bad_blocks": bad_block_table(GEOMETRY, set()), "sb_table": table}

    def checked(parts):
        media = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
        media.pages = dict(nand.pages)
        root = decode_root(root_bytes(2, 3, [(3, ALL_GOOD)]))
        slots = image_slots(parts)
        for index, page in enumerate(image_pages(GEOMETRY, root)):
            for slot in range(4):
                if 4 * index + slot < len(slots):
                    media.store(Ppa(*page, slot), SlotData(payload=slots[4 * index + slot]), OOB_NONE, 0)
        request = Request(0, model.order, 3, 1, 1, {}, {lba: versions_in_effect(history) for lba, history in model.history.items()}, {}, [])
        bench = SimpleNamespace(geometry=GEOMETRY, nand=media, model=model)
        return check_image(bench, root, request, fresh=False, exact=True)[1]

    assert checked(parts) == []

    # LBA 7 pointing at LBA 5's slot, a stray bitmap bit, and a wrong count
    wrong = dict(parts, map=bytearray(entries))
    wrong["map"][28:32] = placed[5][0].pack().to_bytes(4, "little")
    assert any("LBA 0x7" in problem for problem in checked(wrong))
    stray = dict(parts)
    stray[("bitmap", 4)] = bytearray(bitmap)
    stray[("bitmap", 4)][100] |= 1
    problems = checked(stray)
    assert any("no LBA of the image map" in problem for problem in problems)
    assert any("count 2, its image bitmap 3" in problem for problem in problems)


def test_format_root_checked():
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    streams = [(stream, (5 + stream, 0, 0, ALL_GOOD)) for stream in range(3)]
    erases = [(5, die, 0b11, 5 + stream, UNIT_ALLOC, 0) for stream in range(3) for die in range(GEOMETRY.dies)]
    bench = SimpleNamespace(geometry=GEOMETRY, nand=nand, channels=SimpleNamespace(erases=erases), status_cycles=[])
    request = Request(0, 0, 0, 0, 0, {}, {}, {}, [])

    def checked(data, location=(0, 0, 0)):
        root = decode_root(data, *location)
        return check_root(bench, root, request, 100, fresh=True)

    assert checked(root_bytes(1, 1, [(3, ALL_GOOD)], streams, fresh=True)) == []
    assert any("root sequence" in problem for problem in checked(root_bytes(2, 1, [(3, ALL_GOOD)], streams, fresh=True)))
    assert any("expected at root superblock 0 word line 0 die 0" in problem for problem in checked(root_bytes(1, 1, [(3, ALL_GOOD)], streams, fresh=True), (0, 0, 1)))
    assert any("mask" in problem for problem in checked(root_bytes(1, 1, [(3, 0x11)], streams, fresh=True)))
    assert any("not one of" in problem for problem in checked(root_bytes(1, 1, [(3, ALL_GOOD)], [(0, (9, 0, 0, ALL_GOOD))] + streams[1:], fresh=True)))
    assert any("fresh flag" in problem for problem in checked(root_bytes(1, 1, [(3, ALL_GOOD)], streams)))
