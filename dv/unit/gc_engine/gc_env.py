"""Models of the units around the GC engine, one step per clock cycle."""

import random

from cocotb.triggers import FallingEdge, ReadOnly, Timer

from gc_model import (
    CLOSED,
    COLLECTING,
    ERASED,
    FREE,
    GATED,
    LOST,
    OK,
    ORPHAN,
    RELOCATE,
    SLOTS_PER_PAGE,
    Pacing,
    bit_index,
    classify,
    end_state,
    grant,
    member_planes,
    ppa,
    ppa_fields,
    read_plan,
)

HEADER = [("kind", 2), ("die", 6), ("unit", 3), ("index", 13), ("priority", 1), ("to_dram", 1),
          ("planes", 4), ("block", 10), ("page", 11), ("slots", 4), ("dram_addr", 34), ("reserved", 39)]
BEAT = [("die", 6), ("first", 1), ("last", 1), ("data", 128)]
STATUS = [("unit", 3), ("index", 13), ("die", 6), ("result", 3), ("slot", 2), ("last", 1),
          ("failed", 4), ("corrected", 8), ("handle", 16), ("oob_lba", 32), ("oob_seq", 32)]
RELOC = [("lba", 31), ("victim", 31), ("handle", 16)]
DONE = [("victim", 31), ("lba", 31), ("success", 1)]
REPORT = [("sb", 10), ("count", 22), ("state", 3), ("protected", 1), ("generation", 8), ("epoch", 8)]
UPDATE = [("kind", 2), ("sb", 10), ("state", 3)]
SB_OP = [("kind", 3), ("sb", 10), ("delta", 9), ("state", 3), ("count", 22), ("epoch", 8), ("reader", 2)]
OP_COUNT = 1
OP_STATE = 2
REFRESH = [("sb", 10), ("generation", 8)]
BUFFER = [("op", 1), ("handle", 16)]
CMD = [("tag", 5), ("addr", 34), ("len", 8)]
RBEAT = [("tag", 5), ("data", 128), ("resp", 2), ("last", 1)]

UNIT_GC = 2
KIND_READ = 0
RELEASE = 1
SLVERR = 2
UPDATE_STATE = 0
POISON = 1 << 31
PAD_CYCLES = 8192
BITMAP_PAGE = 0x10000
BBT_PAGE = 0x3F000
HOST_SB = 2
GC_SB = 20


def pack(layout, **values):
    word = 0
    for name, width in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


class Sb:
    def __init__(self, state=FREE):
        self.state = state
        self.protected = False
        self.generation = 0


class Bench:
    """The engine's neighbours: victim selector, valid tracker with its bitmap in DRAM, map with
    compare-and-swap, allocator relocation port, dies with out-of-band LBAs, host traffic."""

    def __init__(self, dut, geometry, seed, ready=0.7):
        self.dut = dut
        self.geo = geometry
        self.rng = random.Random(seed)
        self.ready = ready
        self.cycle_index = 0
        self.enable = 1
        self.gc_start = 8
        self.gc_stop = 12
        self.free = 20
        self.pool_low = 0

        # shared state
        self.map = {}
        self.tags = {}
        self.valid = set()
        self.words = {}
        self.counts = [0] * geometry.sbs
        self.sbs = [Sb() for _ in range(geometry.sbs)]
        self.nand = {}
        self.bad = {}
        self.orphans = set()
        self.next_tag = 1
        self.next_handle = 1
        self.handles = {}
        self.host_slot = 0
        self.gc_slot = 0

        # victim selector
        self.victims = []
        self.choice_due = None
        self.selector_requests = 0
        self.no_victim_answers = 0
        # a no-victim answer holds pacing off until the selector has an eligible superblock
        self.victim_drought = False

        # tracker
        self.bit_ops = []
        self.sb_ops = []
        self.results = []
        self.read_wait = None
        self.update_wait = None
        # sets held back in the coalescing buffer, and superblocks that reach the gate in a chosen
        # cycle after their candidate read
        self.slow_sets = 0
        self.gate_after_report = {}
        self.reports_at = {}
        self.refused = []
        self.drain_sb = None

        # health manager answers to lost slots, in hand-over order; summary_lba names the LBA
        # that a readable summary gives for a lost slot
        self.summary_lba = {}
        self.lost_answers = []
        self.lost_delay = (20, 120)

        # allocator, map and host
        self.moves = []
        self.dones = []
        self.races = 0
        self.race_rate = 0.0
        self.host_rate = 0.0
        self.host_lbas = []

        # dies and DRAM
        self.reads = []
        self.read_log = []
        self.bursts = []
        self.errors = set()
        self.dram_errors = 0
        self.die_ready_rate = 0.7
        self.tracker_busy = False
        self.dies_ready = 0
        self.die_taken = False
        self.take_now = 0
        self.broken = set()
        self.take_rate = 0.8

        # engine's own results
        self.expect = {}
        self.relocations = []
        self.releases = []
        self.lost = []
        self.clears = []
        self.quarantined = []
        self.finished = []
        self.checkpoints = 0
        self.refresh_out = []
        self.pacing = Pacing()
        self.grants = []
        self.takes = 0
        self.take_slots = 0
        self.walk = None
        self.walks = []
        self.pads = []
        self.unpadded = False
        self.last_relocation = 0
        self.first_unpadded = 0

    # set-up helpers

    def new_tag(self):
        self.next_tag += 1
        return self.next_tag

    def set_bit(self, value, on):
        index = bit_index(value)
        word, offset = index >> 7, index & 127
        old = self.words.get(word, 0)
        was = (old >> offset) & 1
        if on and not was:
            self.words[word] = old | (1 << offset)
            self.valid.add(value)
            self.counts[ppa_fields(value)[2]] += 1
            return True
        if not on and was:
            self.words[word] = old & ~(1 << offset)
            self.valid.discard(value)
            self.counts[ppa_fields(value)[2]] -= 1
            return True
        return False

    def place(self, lba, value):
        """Map `lba` to slot `value` with fresh data, as a write long since confirmed."""
        tag = self.new_tag()
        self.map[lba] = value
        self.tags[lba] = tag
        self.nand[value] = (OK, lba, tag)
        self.set_bit(value, True)

    def fill(self, sb, density, lbas):
        """Closed superblock with a share of its slots valid, each holding one LBA of `lbas`."""
        self.sbs[sb].state = CLOSED
        for die, plane, page, slot in self.geo.slots():
            if self.rng.random() < density and lbas:
                self.place(lbas.pop(), ppa(die, plane, sb, page, slot))
            else:
                self.nand[ppa(die, plane, sb, page, slot)] = (OK, 0xFFFFFFFF, 0)

    def stream_ppa(self, first_sb, index):
        """Slot `index` of a stream that fills superblocks from `first_sb` on."""
        die, rest = index % self.geo.dies, index // self.geo.dies
        plane, rest = rest % self.geo.planes, rest // self.geo.planes
        slot, rest = rest % SLOTS_PER_PAGE, rest // SLOTS_PER_PAGE
        page, sb = rest % self.geo.pages, first_sb + rest // self.geo.pages
        return ppa(die, plane, sb, page, slot)

    def host_ppa(self):
        self.host_slot += 1
        return self.stream_ppa(HOST_SB, self.host_slot - 1)

    def gc_ppa(self):
        self.gc_slot += 1
        return self.stream_ppa(GC_SB, self.gc_slot - 1)

    # reset and clock

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.quiet_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.quiet_inputs()
            await ReadOnly()
            for name in ("o_refresh_ready", "o_victim_req_valid", "o_sb_read_valid", "o_sb_update_valid",
                         "o_victim_clear_valid", "o_reloc_valid", "o_buffer_valid", "o_die_valid",
                         "o_status_ready", "o_dram_ar_valid", "o_dram_r_ready", "o_lost_valid",
                         "o_quarantine_valid", "o_gc_pad"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        # a reset also clears the neighbours' queues, as the die side and DRAM reset with the block
        self.bit_ops_flush()
        self.sb_ops, self.results, self.moves, self.dones = [], [], [], []
        self.lost_answers = []
        self.expect = {}
        self.reads, self.bursts, self.choice_due = [], [], None
        self.read_wait = self.update_wait = None
        self.pacing = Pacing()
        self.walk = None
        self.unpadded = False
        self.die_taken = False

    def bit_ops_flush(self):
        for _, value, on, _ in self.bit_ops:
            self.set_bit(value, on)
        self.bit_ops = []

    def quiet_inputs(self):
        dut = self.dut
        for name in ("i_victim_req_ready", "i_victim_valid", "i_victim_found", "i_refresh_valid",
                     "i_sb_read_ready", "i_sb_report_valid", "i_sb_event_valid", "i_sb_update_ready",
                     "i_victim_clear_ready", "i_reloc_ready", "i_reloc_done_valid", "i_grant_take_valid",
                     "i_buffer_ready", "i_dies_ready", "i_die_ready", "i_status_valid", "i_dram_ar_ready",
                     "i_dram_r_valid", "i_lost_ready", "i_quarantine_ready", "i_drain_busy",
                     "i_lost_done_valid", "i_lost_done_clear"):
            getattr(dut, name).value = 0
        dut.i_tracker_idle.value = 1
        dut.i_no_victim.value = 1
        self.drive_config()

    def drive_config(self):
        dut = self.dut
        dut.i_enable.value = self.enable
        dut.i_gc_start.value = self.gc_start
        dut.i_gc_stop.value = self.gc_stop
        dut.i_pool_count.value = self.free
        dut.i_pool_low.value = self.pool_low
        dut.i_bitmap_page.value = BITMAP_PAGE
        dut.i_bbt_page.value = BBT_PAGE

    def chance(self, rate=None):
        return self.rng.random() < (self.ready if rate is None else rate)

    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle_index += 1
        self.drive()
        await Timer(1, unit="ns")
        die_valid = int(dut.o_die_valid.value)
        self.die_taken = die_valid and self.chance(self.take_rate)
        dut.i_die_ready.value = int(self.die_taken)
        await ReadOnly()
        self.observe()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        raise AssertionError(f"{what} not reached in {limit} cycles")

    # inputs

    def drive(self):
        dut = self.dut
        self.drive_config()
        now = self.cycle_index

        # victim selector
        dut.i_victim_req_ready.value = int(self.choice_due is None and self.chance())
        dut.i_no_victim.value = int(not self.victims)
        if self.victims:
            self.victim_drought = False
        if self.choice_due is not None and self.choice_due[0] == now:
            if self.choice_due[1] is None:
                self.victim_drought = True
            dut.i_victim_valid.value = 1
            dut.i_victim_found.value = int(self.choice_due[1] is not None)
            dut.i_victim_sb.value = self.choice_due[1] or 0
        else:
            dut.i_victim_valid.value = 0

        # refresh requests
        if self.refresh_out:
            dut.i_refresh_valid.value = 1
            dut.i_refresh.value = pack(REFRESH, sb=self.refresh_out[0][0], generation=self.refresh_out[0][1])
        else:
            dut.i_refresh_valid.value = 0

        # host traffic and the races it runs against relocations
        if self.host_lbas and self.chance(self.host_rate):
            self.host_change(self.rng.choice(self.host_lbas))
        for move in self.moves:
            if move["race"] is not None and move["race"] == now:
                self.host_change(move["lba"])
                self.races += 1

        # map compare-and-swap and relocation answers
        for move in [move for move in self.moves if move["cas"] == now]:
            self.compare_and_swap(move)
        due = [done for done in self.dones if done[0] <= now]
        if due:
            done = due[0]
            self.dones.remove(done)
            dut.i_reloc_done_valid.value = 1
            dut.i_reloc_done.value = pack(DONE, victim=done[1], lba=done[2], success=done[3])
        else:
            dut.i_reloc_done_valid.value = 0
        self.moves = [move for move in self.moves if move["cas"] > now]

        # tracker: one bit operation, one superblock operation and one result a cycle
        if self.bit_ops and self.bit_ops[0][0] <= now:
            _, value, on, _ = self.bit_ops.pop(0)
            if self.set_bit(value, on):
                self.count_event(ppa_fields(value)[2])
                if on and self.walk is not None and ppa_fields(value)[2] == self.walk["sb"]:
                    self.walk["start"].add(value)
        if self.sb_ops and self.sb_ops[0][0] <= now:
            _, kind, sb, state = self.sb_ops.pop(0)
            if kind == "read":
                self.results.append(("report", sb, self.info(sb), None))
            else:
                self.apply_update(sb, state)
        dut.i_sb_report_valid.value = 0
        dut.i_sb_event_valid.value = 0
        if self.results:
            kind, sb, info, op = self.results.pop(0)
            word = pack(REPORT, sb=sb, **info)
            if kind == "report":
                dut.i_sb_report_valid.value = 1
                dut.i_sb_report.value = word
                self.last_info = info
                self.last_info_free = self.free
                self.reports_at[sb] = now
            else:
                dut.i_sb_event_valid.value = 1
                dut.i_sb_event.value = word
                dut.i_sb_event_op.value = pack(SB_OP, sb=sb, **op)

        # superblocks emptied by host overwrites in a chosen cycle after their candidate read
        for sb, offset in list(self.gate_after_report.items()):
            if sb in self.reports_at and now == self.reports_at[sb] + offset:
                del self.gate_after_report[sb]
                self.empty_now(sb)

        dut.i_tracker_idle.value = int(not self.bit_ops and not self.tracker_busy)
        dut.i_drain_busy.value = int(any(on and ppa_fields(value)[2] == self.drain_sb
                                         for _, value, on, _ in self.bit_ops))

        # health manager answers, one a cycle at most
        dut.i_lost_done_valid.value = 0
        dut.i_lost_done_clear.value = 0
        if self.lost_answers and self.lost_answers[0][0] <= now:
            _, value = self.lost_answers.pop(0)
            dut.i_lost_done_valid.value = 1
            dut.i_lost_done_clear.value = int(self.poison(value))
        dut.i_sb_read_ready.value = int(self.chance())
        dut.i_sb_update_ready.value = int(self.chance())
        dut.i_victim_clear_ready.value = int(self.chance())

        # allocator, buffer stream and reports
        dut.i_reloc_ready.value = int(self.chance())
        dut.i_buffer_ready.value = int(self.chance())
        dut.i_lost_ready.value = int(self.chance())
        dut.i_quarantine_ready.value = int(self.chance())
        self.drive_takes()

        # dies
        ready_bits = 0
        for die in range(self.geo.dies):
            if self.chance(self.die_ready_rate):
                ready_bits |= 1 << die
        self.dies_ready = ready_bits
        dut.i_dies_ready.value = ready_bits
        dut.i_die_ready.value = 0
        waiting = [read for read in self.reads if read["due"] <= now and read["statuses"]]
        if waiting:
            read = self.rng.choice(waiting)
            dut.i_status_valid.value = 1
            dut.i_status.value = read["statuses"].pop(0)
        else:
            dut.i_status_valid.value = 0
        self.reads = [read for read in self.reads if read["statuses"]]

        # DRAM
        dut.i_dram_ar_ready.value = int(self.chance())
        if self.bursts and self.bursts[0]["due"] <= now:
            burst = self.bursts[0]
            address = burst["addr"] + 16 * burst["beat"]
            burst["beat"] += 1
            last = burst["beat"] == burst["beats"]
            error = address in self.errors
            dut.i_dram_r_valid.value = 1
            dut.i_dram_r.value = pack(RBEAT, data=self.dram_word(address), resp=SLVERR if error else 0,
                                      last=int(last))
            if last:
                self.bursts.pop(0)
        else:
            dut.i_dram_r_valid.value = 0

    def drive_takes(self):
        dut = self.dut
        streams = 0
        slots = 0
        counter = int(dut.o_host_grant.value)
        size = 12 * self.geo.planes
        for stream in range(2):
            if self.take_rate_host and counter >= size * (stream + 1) and self.chance(self.take_rate_host):
                streams |= 1 << stream
                slots |= size << (6 * stream)
        dut.i_grant_take_valid.value = streams
        dut.i_grant_take_slots.value = slots
        self.take_now = bin(streams).count("1") * size

    take_rate_host = 0.0

    def info(self, sb):
        state = self.sbs[sb]
        return {"count": self.counts[sb], "state": state.state, "protected": int(state.protected),
                "generation": state.generation}

    def event(self, sb, op):
        self.results.append(("event", sb, self.info(sb), op))

    def count_event(self, sb):
        # the tracker sends a closed superblock whose count reaches zero to the gate
        if self.counts[sb] == 0 and self.sbs[sb].state == CLOSED:
            self.sbs[sb].state = GATED
        self.event(sb, {"kind": OP_COUNT})

    def apply_update(self, sb, state):
        """A state update, refused for a gated superblock as the tracker does."""
        refused = self.sbs[sb].state == GATED
        if not refused:
            self.sbs[sb].state = state
        if state == COLLECTING:
            if refused:
                self.refused.append(sb)
            else:
                self.on_update(sb, state)
        self.event(sb, {"kind": OP_STATE, "state": state})

    def empty_now(self, sb):
        """Host overwrites of every valid slot of `sb`, applied at once."""
        for lba, entry in list(self.map.items()):
            if entry and not entry & POISON and ppa_fields(entry)[2] == sb:
                new = self.host_ppa()
                tag = self.new_tag()
                self.map[lba] = new
                self.tags[lba] = tag
                self.nand[new] = (OK, lba, tag)
                self.set_bit(new, True)
                self.set_bit(entry, False)
        self.count_event(sb)

    def poison(self, value):
        """Poison of a lost slot by compare-and-swap; True when it failed and the bit must be cleared."""
        lba = self.summary_lba.get(value)
        if lba is None:
            return False
        if self.map.get(lba, 0) == value:
            self.map[lba] = POISON | value
            self.bit_op(value, False, "poison")
            return False
        self.walk["may_clear"].add(value)
        return True

    def dram_word(self, address):
        bitmap = BITMAP_PAGE << 12
        bbt = BBT_PAGE << 12
        if bitmap <= address < bitmap + self.geo.sbs * (256 << 10):
            return self.words.get((address - bitmap) >> 4, 0)
        if bbt <= address < bbt + self.geo.sbs * 32:
            offset = address - bbt
            return (self.bad.get(offset >> 5, 0) >> (128 * ((offset >> 4) & 1))) & ((1 << 128) - 1)
        raise AssertionError(f"read of DRAM address {address:#x} outside the bitmap and bad-block table")

    def host_change(self, lba):
        """Host overwrite or trim, with its map change and valid-tracker operation."""
        old = self.map.get(lba, 0)
        if self.rng.random() < 0.7:
            new = self.host_ppa()
            tag = self.new_tag()
            self.map[lba] = new
            self.tags[lba] = tag
            self.nand[new] = (OK, lba, tag)
            self.bit_op(new, True)
        else:
            self.map[lba] = 0
            self.tags[lba] = None
        if old and not old & POISON:
            self.bit_op(old, False)

    def bit_op(self, value, on, source="map"):
        """Bitmap operations are applied in the order they reach the tracker."""
        due = max([self.cycle_index + self.rng.randint(2, 12)] + [op[0] for op in self.bit_ops])
        self.bit_ops.append((due, value, on, source))

    def compare_and_swap(self, move):
        lba, victim = move["lba"], move["victim"]
        success = self.map.get(lba, 0) == victim
        if success:
            new = self.gc_ppa()
            self.map[lba] = new
            self.nand[new] = (OK, lba, self.handles[move["handle"]][1])
            self.bit_op(new, True)
            self.bit_op(victim, False)
        self.dones.append((self.cycle_index + self.rng.randint(1, 4), victim, lba, int(success)))
        self.dones.sort(key=lambda done: done[0])

    # outputs

    def observe(self):
        dut = self.dut
        now = self.cycle_index

        # a pad answers the state of the cycle before, so it is checked ahead of this cycle's
        # relocation
        if int(dut.o_gc_pad.value):
            assert self.unpadded, "GC stream pad with no relocation since the last one"
            if self.walk is not None or self.moves or self.dones:
                assert now - self.first_unpadded >= PAD_CYCLES, \
                    "GC stream pad within a walk less than PAD_CYCLES after the first relocation"
            self.unpadded = False
            self.pads.append(now)
        elif self.unpadded:
            assert now - self.first_unpadded <= PAD_CYCLES + 2, "relocated slot unpadded past PAD_CYCLES"

        if int(dut.o_victim_req_valid.value) and int(dut.i_victim_req_ready.value):
            self.selector_requests += 1
            victim = self.victims.pop(0) if self.victims else None
            if victim is None:
                self.no_victim_answers += 1
            self.choice_due = (now + 4, victim)
        if self.choice_due is not None and self.choice_due[0] == now:
            self.choice_due = None

        if int(dut.i_refresh_valid.value) and int(dut.o_refresh_ready.value):
            self.refresh_out.pop(0)

        if int(dut.o_sb_read_valid.value) and int(dut.i_sb_read_ready.value):
            sb = int(dut.o_sb_read_sb.value)
            self.sb_ops.append((now + self.rng.randint(1, 3), "read", sb, None))
            self.read_wait = sb

        if int(dut.o_sb_update_valid.value) and int(dut.i_sb_update_ready.value):
            update = unpack(UPDATE, int(dut.o_sb_update.value))
            assert update["kind"] == UPDATE_STATE
            self.sb_ops.append((now + 1, "update", update["sb"], update["state"]))
            if update["state"] != COLLECTING:
                self.on_update(update["sb"], update["state"])
        self.drain_sb = int(dut.o_drain_sb.value)

        if int(dut.o_victim_clear_valid.value) and int(dut.i_victim_clear_ready.value):
            value = int(dut.o_victim_clear.value)
            self.clears.append(value)
            assert self.walk is not None, "victim clear outside a walk"
            assert ppa_fields(value)[2] == self.walk["sb"], "clear of a slot outside the victim"
            assert value in self.walk["may_clear"], f"clear of {value:#x}, which no failed move named"
            self.walk["may_clear"].discard(value)
            self.bit_op(value, False, "gc")

        if int(dut.o_reloc_valid.value) and int(dut.i_reloc_ready.value):
            self.on_relocation(unpack(RELOC, int(dut.o_reloc.value)))

        if int(dut.o_buffer_valid.value) and int(dut.i_buffer_ready.value):
            message = unpack(BUFFER, int(dut.o_buffer.value))
            assert message["op"] == RELEASE, "the engine retains nothing"
            self.releases.append(message["handle"])
            self.expect_move(ORPHAN, message["handle"])

        if int(dut.o_lost_valid.value) and int(dut.i_lost_ready.value):
            value = int(dut.o_lost.value)
            self.lost.append(value)
            self.expect_move(LOST, value)
            due = max([now + self.rng.randint(*self.lost_delay)] + [answer[0] + 1 for answer in self.lost_answers])
            self.lost_answers.append((due, value))

        if int(dut.o_quarantine_valid.value) and int(dut.i_quarantine_ready.value):
            self.quarantined.append(int(dut.o_quarantine_sb.value))

        if int(dut.o_checkpoint_request.value):
            self.checkpoints += 1

        if self.die_taken:
            self.on_read(unpack(BEAT, int(dut.o_die.value)))
        elif int(dut.o_die_valid.value):
            beat = unpack(BEAT, int(dut.o_die.value))
            assert (self.dies_ready >> beat["die"]) & 1, "read offered to a die that is not ready"

        if int(dut.o_dram_ar_valid.value) and int(dut.i_dram_ar_ready.value):
            command = unpack(CMD, int(dut.o_dram_ar.value))
            assert command["tag"] == 0
            self.bursts.append({"addr": command["addr"], "beats": command["len"] + 1, "beat": 0,
                                "due": max([now + self.rng.randint(3, 20)] +
                                           [burst["due"] for burst in self.bursts])})
        if int(dut.i_dram_r_valid.value):
            assert int(dut.o_dram_r_ready.value), "read data refused"
        if int(dut.o_dram_error.value):
            self.dram_errors += 1

        if int(dut.i_status_valid.value):
            assert int(dut.o_status_ready.value), "status refused"

        if int(dut.i_grant_take_valid.value):
            self.pacing.take(self.take_now)
            self.take_slots += self.take_now

    def on_update(self, sb, state):
        if state == COLLECTING:
            assert self.walk is None, "second victim while one is collected"
            start = {value for value in self.valid if ppa_fields(value)[2] == sb}
            self.walk = {"sb": sb, "start": start, "reads": {}, "may_clear": set(),
                         "count": self.last_info["count"], "free": self.last_info_free}
            # a member mask read with an error response counts no member
            bbt = (BBT_PAGE << 12) + 32 * sb
            if bbt in self.errors or bbt + 16 in self.errors:
                self.walk["members"] = 0
            else:
                self.walk["members"] = member_planes(self.geo, self.bad.get(sb, 0))
            self.walk["grant"] = grant(self.geo, self.walk["members"], self.walk["count"],
                                       self.walk["free"], self.gc_start)
            self.pacing.add(self.walk["grant"])
            self.grants.append(self.walk["grant"])
            return
        assert self.walk is not None and sb == self.walk["sb"], "end of a walk that never started"
        walk = self.walk
        assert not [move for move in self.moves if ppa_fields(move["victim"])[2] == sb], \
            "walk ended with a relocation in flight"
        assert not [answer for answer in self.lost_answers if ppa_fields(answer[1])[2] == sb], \
            "walk ended with a lost slot's poison unanswered"
        assert not [key for key, value in self.expect.items() if value], "walk ended with slots unhandled"
        pending = [op for op in self.bit_ops if ppa_fields(op[1])[2] == sb]
        assert not pending or state == GATED, "victim quarantined before its clears were applied"
        bits = {value for value in self.valid if ppa_fields(value)[2] == sb}
        for _, value, on, _ in pending:
            if on:
                bits.add(value)
            else:
                bits.discard(value)
        count_now = len(bits)
        expected = end_state(count_now)
        walk["state"] = state
        walk["end_count"] = count_now
        walk["ended"] = self.cycle_index
        assert state == expected, f"victim {sb} ended in state {state}, model {expected} (count {count_now})"
        self.finished.append(walk)
        self.walks.append(walk)
        self.walk = None

    last_info = {"count": 0}
    last_info_free = 0

    def on_relocation(self, move):
        assert self.walk is not None, "relocation outside a walk"
        self.expect_move(RELOCATE, (move["victim"], move["lba"], move["handle"]))
        self.relocations.append(move)
        if not self.unpadded:
            self.first_unpadded = self.cycle_index
        self.unpadded = True
        self.last_relocation = self.cycle_index
        self.walk["may_clear"].add(move["victim"])
        race = None
        delay = self.rng.randint(2, 25)
        if self.chance(self.race_rate):
            race = self.cycle_index + self.rng.randint(1, delay)
        self.moves.append({"lba": move["lba"], "victim": move["victim"], "handle": move["handle"],
                           "cas": self.cycle_index + delay, "race": race})

    def expect_move(self, kind, key):
        assert self.expect.get((kind, key)), f"unexpected {kind} {key}"
        self.expect[(kind, key)] -= 1

    def on_read(self, beat):
        assert beat["first"] and beat["last"], "a read is one beat"
        assert (self.dies_ready >> beat["die"]) & 1, "read sent to a die that is not ready"
        header = unpack(HEADER, beat["data"])
        assert header["kind"] == KIND_READ and header["unit"] == UNIT_GC and header["die"] == beat["die"]
        assert not header["priority"] and not header["to_dram"] and header["dram_addr"] == 0
        assert bin(header["planes"]).count("1") == 1, "a read names one plane"
        plane = header["planes"].bit_length() - 1
        walk = self.walk
        assert walk is not None and header["block"] == walk["sb"], "read outside the victim"
        key = (beat["die"], plane, header["page"])
        assert key not in walk["reads"], f"page {key} read twice"
        last_page = max([page for (die, _, page) in walk["reads"] if die == beat["die"]], default=-1)
        assert header["page"] >= last_page, "die reads out of page order"
        assert header["index"] == (plane << 11) | header["page"], "context index"
        walk["reads"][key] = header["slots"]
        self.read_log.append(key)
        statuses = []
        for slot in range(SLOTS_PER_PAGE):
            if not (header["slots"] >> slot) & 1:
                continue
            value = ppa(beat["die"], plane, walk["sb"], header["page"], slot)
            assert value in walk["start"], f"read of slot {value:#x}, which was not valid"
            result, lba, tag = self.nand.get(value, (ERASED, 0, 0))
            handle = 0
            if result == OK:
                handle = self.next_handle
                self.next_handle = self.next_handle % 0xFFFF + 1
                self.handles[handle] = (lba, tag)
            kind = classify(self.geo, result, lba)
            if kind == RELOCATE:
                move_key = (value, lba, handle)
            elif kind == ORPHAN:
                move_key = handle
                walk["may_clear"].add(value)
            else:
                move_key = value
            self.expect[(kind, move_key)] = self.expect.get((kind, move_key), 0) + 1
            statuses.append(pack(STATUS, unit=UNIT_GC, index=header["index"], die=beat["die"],
                                 result=result, slot=slot, handle=handle,
                                 oob_lba=lba if result == OK else 0, oob_seq=tag if result == OK else 0))
        statuses[-1] |= 1 << 92
        self.reads.append({"due": self.cycle_index + self.rng.randint(4, 40), "statuses": statuses})

    # checks

    def check_map(self):
        """Invariants of the specification over the models' state after the engine is idle."""
        for sb in range(self.geo.sbs):
            bits = sum(1 for value in self.valid if ppa_fields(value)[2] == sb)
            assert self.counts[sb] == bits, f"superblock {sb}: count {self.counts[sb]}, {bits} bits set"
        mapped = set()
        for lba, entry in self.map.items():
            if entry and not entry & POISON:
                assert entry in self.valid, f"LBA {lba} maps to {entry:#x}, whose bit is clear"
                assert entry not in mapped, f"two LBAs map to {entry:#x}"
                mapped.add(entry)
                result, oob, tag = self.nand[entry]
                if entry not in self.broken:
                    assert result == OK and oob == lba and tag == self.tags[lba], f"LBA {lba} lost its data"
            elif lba in self.tags:
                assert self.tags[lba] is None or entry & POISON, f"LBA {lba} lost"
        assert self.valid <= mapped | self.orphans, "set bits that no LBA maps to"

    def check_plan(self, walk):
        plan = read_plan(self.geo, walk["sb"], walk["start"])
        expected = {(die, plane, page): mask for die, reads in plan.items() for plane, page, mask in reads}
        assert walk["reads"] == expected, "reads differ from the model's walk"

    async def settle(self, limit=20000):
        await self.run_until(lambda: self.walk is None and not self.bit_ops and not self.results
                             and not self.sb_ops and int(self.dut.o_collecting.value) == 0,
                             limit, "engine idle")
