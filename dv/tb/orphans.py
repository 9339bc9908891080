from .formats import Ppa, entry_poisoned
from .model import ReferenceModel, Version


class OrphanModel(ReferenceModel):
    """Reference model that also keeps the orphans left by entries poisoned without a record.

    A DRAM error on a map fill or a double-bit error in a dirty line poisons an entry whose previous
    slot the block cannot know, so that slot's bitmap bit stays set until GC reads the slot, fails its
    compare-and-swap and clears it. Each orphan is kept as the LBA and data tag its slot holds.
    """

    def __init__(self, geometry):
        super().__init__(geometry)
        self.orphans = set()

    def accept_read(self, lba, count):
        # a never-written LBA gets a version of its own, so a poison met by this read is noted on it
        for offset in range(count):
            if lba + offset < self.geometry.lbas and not self.history.get(lba + offset):
                self.history[lba + offset] = [Version("trim", None, 0, durable=True)]
        return super().accept_read(lba, count)

    def dram_poison(self, lbas):
        """The entries of lbas are poisoned with no record, and the slot each one mapped is orphaned.

        Call it with the block quiet on those LBAs: the newest accepted write is taken as the entry
        that the poison replaced.
        """
        for lba in lbas:
            if lba >= self.geometry.lbas:
                continue
            version = self.current(lba)
            if version.kind == "write":
                self.orphans.add((lba, version.tag))
        super().dram_poison(lbas)

    def is_orphan(self, content):
        return content is not None and content[0] is not None and (content[1], content[0].tag) in self.orphans

    def orphan_slots(self, nand):
        """Slots of the NAND model that hold an orphan's data."""
        slots = []
        for (die, plane, block, page), stored in nand.pages.items():
            for slot, content in enumerate(stored.slots):
                if self.is_orphan(content):
                    slots.append(Ppa(die, plane, block, page, slot))
        return slots

    def check_invariants(self, entries, bitmap, slot_content, counts=None, lbas=None):
        mapped = {Ppa.unpack(entry).bitmap_index for entry in entries.values() if entry and not entry_poisoned(entry)}
        orphan_bits = {
            index for index in bitmap - mapped if self.is_orphan(slot_content(Ppa.from_bitmap_index(index)))
        }
        problems = super().check_invariants(entries, bitmap - orphan_bits, slot_content, None, lbas)
        if counts is not None:
            population = {}
            for index in bitmap:
                block = Ppa.from_bitmap_index(index).block
                population[block] = population.get(block, 0) + 1
            for sb in range(self.geometry.sbs):
                if counts.get(sb, 0) != population.get(sb, 0):
                    problems.append(
                        f"superblock {sb} count is {counts.get(sb, 0)}, bitmap holds {population.get(sb, 0)} set bits "
                        f"({sum(Ppa.from_bitmap_index(index).block == sb for index in orphan_bits)} of them orphans)"
                    )
        return problems
