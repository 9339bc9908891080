"""Neighbours of the health manager, one step per clock cycle: map, journal, GC engine, valid tracker, die
port with its NAND, the DRAM port and the die command stream that the manager watches."""

import random

from cocotb.triggers import FallingEdge, ReadOnly

from health_model import (
    OK,
    POISON,
    SUMMARY_MAGIC,
    UNIT_FRONTEND,
    UNIT_GC,
    UNIT_MOUNT,
    Counts,
    Refreshes,
    count_address,
)

MAP_REQ = [("op", 2), ("client", 2), ("id", 16), ("lba", 31), ("last", 4), ("expected", 32), ("desired", 32)]
MAP_RESP = [("client", 2), ("id", 16), ("changed", 1), ("seq", 32), ("previous", 32)]
POISON_REQ = [("lba", 31), ("ppa", 31)]
MEDIA_FAIL = [("stream", 2), ("die", 6), ("sb", 10), ("wl", 10), ("planes", 4)]
CONTROL = [("seq", 32), ("control", 1), ("kind", 4), ("stream", 2), ("sb", 10), ("chunk", 2), ("die", 6),
           ("plane", 2), ("reserved", 5), ("payload", 64)]
REFRESH = [("sb", 10), ("generation", 8)]
REPORT = [("sb", 10), ("count", 22), ("state", 3), ("protected", 1), ("generation", 8), ("epoch", 8)]
HEADER = [("kind", 2), ("die", 6), ("unit", 3), ("index", 13), ("priority", 1), ("to_dram", 1), ("planes", 4),
          ("block", 10), ("page", 11), ("slots", 4), ("dram_addr", 34), ("reserved", 39)]
BEAT = [("die", 6), ("first", 1), ("last", 1), ("data", 128)]
STATUS = [("unit", 3), ("index", 13), ("die", 6), ("result", 3), ("slot", 2), ("last", 1), ("failed", 4),
          ("corrected", 8), ("handle", 16), ("oob_lba", 32), ("oob_seq", 32)]
CMD = [("tag", 5), ("addr", 34), ("len", 8)]
WBEAT = [("data", 128), ("strb", 16), ("last", 1)]
RBEAT = [("tag", 5), ("data", 128), ("resp", 2), ("last", 1)]
BRESP = [("tag", 5), ("resp", 2)]
LOST_REPORT = [("ppa", 31), ("outcome", 2)]
MEDIA_ERROR = [("unit", 3), ("result", 3), ("ppa", 31)]
SUMMARY_HEADER = [("magic", 16), ("stream", 2), ("mount_pad", 1), ("previous_dropped", 1), ("sb", 10), ("wl", 10),
                  ("die", 6), ("records", 8), ("summary_index", 6), ("summaries", 6), ("first_seq", 32),
                  ("reserved", 30)]
MAP_RECORD = [("seq", 32), ("control", 1), ("lba", 31), ("previous", 32), ("desired", 32)]

MAP_CAS = 2
CLIENT_HEALTH = 2
KIND_READ, KIND_PROGRAM, KIND_ERASE = 0, 1, 2
SLVERR = 2
POISON_CREDITS = 8

BBT_PAGE = 0x100
COUNT_PAGE = 0x200
SCRATCH_PAGE = 0x400
BBT_BASE = BBT_PAGE << 12
COUNT_BASE = COUNT_PAGE << 12
SUMMARY_ADDRESS = (SCRATCH_PAGE + 511) << 12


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


def summary_slot(header, records):
    """The 256 16-byte words of a summary slot."""
    words = [pack(SUMMARY_HEADER, **{"magic": SUMMARY_MAGIC, **header})]
    for record in records:
        words.append(pack(MAP_RECORD, **record))
    return words + [0] * (256 - len(words))


class Bench:
    def __init__(self, dut, dies, planes, seed, ready=0.7, threshold=40, corrected_limit=96):
        self.dut = dut
        self.dies = dies
        self.planes = planes
        self.rng = random.Random(seed)
        self.ready = ready
        self.cycle_index = 0
        self.threshold = threshold
        self.corrected_limit = corrected_limit
        self.seq_next = 1000

        # DRAM
        self.mem = {}
        self.dram_latency = (4, 30)
        self.read_errors = {}
        self.write_errors = {}
        self.reads = []
        self.rbeats = []
        self.aws = []
        self.ws = []
        self.bresps = []
        self.dram_reads = 0
        self.dram_writes = 0

        # map and journal
        self.map = {}
        self.map_wait = []
        self.map_requests = []
        self.credits = POISON_CREDITS
        self.fewest_credits = POISON_CREDITS
        self.credit_pops = []
        self.record_delay = (5, 60)
        self.throttle = False
        self.retires = []

        # GC engine and valid tracker
        self.refreshes = []
        self.generation = {}
        self.reports = []
        self.sb_reads = 0
        self.lost_in = []
        self.lost_reports = []

        # front end and allocator
        self.poison_in = []
        self.fails = []
        self.media_errors = []
        self.dram_errors = 0
        self.lost_clears = []
        # cycles in which the manager held the counted die clients back
        self.hold_cycles = 0

        # die command stream and statuses that the manager watches
        self.commands = []
        self.statuses = []
        self.counts = Counts(threshold)
        self.wanted = Refreshes()
        self.host_blocks = {}
        self.gc_block = None
        self.high_blocks = []

        # the manager's own die client and the NAND behind it
        self.nand = {}
        self.die_reads = []
        self.die_status = None
        self.open_rate = 0.2
        self.command_rate = 0.6
        self.last_activity = 0
        self.status_rate = 0.5

    # setup

    def load_count(self, block, die, plane, value):
        address, lane = count_address(COUNT_BASE, block, die, plane)
        word = self.mem.get(address, 0) & ~(0xFFFF << (16 * lane))
        self.mem[address] = word | (value << (16 * lane))
        self.counts.load((block, die, plane), value)

    def dram_count(self, block, die, plane):
        address, lane = count_address(COUNT_BASE, block, die, plane)
        return (self.mem.get(address, 0) >> (16 * lane)) & 0xFFFF

    def host_read(self, index, die, plane, block, page=0, slot=0):
        self.commands.append(pack(HEADER, kind=KIND_READ, die=die, unit=UNIT_FRONTEND, index=index, priority=1,
                                  planes=1 << plane, block=block, page=page, slots=1 << slot))

    def gc_read(self, die, plane, block, page=0, slots=0xF):
        self.commands.append(pack(HEADER, kind=KIND_READ, die=die, unit=UNIT_GC, index=(plane << 11) | page,
                                  planes=1 << plane, block=block, page=page, slots=slots))

    def other_read(self, die, plane, block):
        self.commands.append(pack(HEADER, kind=KIND_READ, die=die, unit=UNIT_MOUNT, to_dram=1, planes=1 << plane,
                                  block=block, dram_addr=0x1000))

    def erase(self, die, planes, block, unit=1):
        self.commands.append(pack(HEADER, kind=KIND_ERASE, die=die, unit=unit, planes=planes, block=block))

    def program(self, die, planes, block, wl):
        self.commands.append(pack(HEADER, kind=KIND_PROGRAM, die=die, unit=1, planes=planes, block=block,
                                  page=3 * wl))
        for _ in range(12 * bin(planes).count("1")):
            self.commands.append(("slot", self.rng.getrandbits(128)))

    def read_status(self, unit, index, die, corrected, result=OK):
        self.statuses.append(pack(STATUS, unit=unit, index=index, die=die, result=result, last=1,
                                  corrected=corrected))

    # reset and cycle loop

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.quiet()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.quiet()
            await ReadOnly()
            for name in ("o_poison_ready", "o_map_valid", "o_retire_valid", "o_lost_ready", "o_refresh_valid",
                         "o_sb_read_valid", "o_die_valid", "o_status_ready", "o_dram_ar_valid", "o_dram_r_ready",
                         "o_dram_aw_valid", "o_dram_w_valid", "o_dram_b_ready", "o_lost_report_valid",
                         "o_media_error_valid", "o_poison_credit_take", "o_poison_credit_return"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        # the neighbours reset with the block
        self.reads, self.rbeats, self.aws, self.ws, self.bresps = [], [], [], [], []
        self.map_wait, self.reports, self.die_reads, self.die_status = [], [], [], None
        self.credits = POISON_CREDITS
        self.credit_pops = []

        # the first cycle out of reset is an ordinary one
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.cycle_index += 1
        self.drive()
        await ReadOnly()
        self.observe()

    def quiet(self):
        dut = self.dut
        for name in ("i_poison_valid", "i_map_ready", "i_map_resp_valid", "i_program_fail_valid",
                     "i_erase_fail_valid", "i_checkpoint_fail_valid", "i_checkpoint_fail_erase", "i_mount_fail_valid", "i_retire_ready", "i_lost_valid", "i_refresh_ready", "i_sb_read_ready",
                     "i_sb_report_valid", "i_snoop_cmd_valid", "i_snoop_cmd_first", "i_snoop_status_valid",
                     "i_dies_ready", "i_dies_open", "i_die_ready", "i_status_valid", "i_dram_ar_ready",
                     "i_dram_r_valid", "i_dram_aw_ready", "i_dram_w_ready", "i_dram_b_valid"):
            getattr(dut, name).value = 0
        dut.i_bbt_page.value = BBT_PAGE
        dut.i_count_page.value = COUNT_PAGE
        dut.i_scratch_page.value = SCRATCH_PAGE
        dut.i_read_disturb.value = self.threshold
        dut.i_corrected_limit.value = self.corrected_limit
        dut.i_seq_next.value = self.seq_next
        dut.i_poison_credit.value = 0
        dut.i_throttle.value = 0

    def chance(self, rate=None):
        return self.rng.random() < (self.ready if rate is None else rate)

    async def cycle(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle_index += 1
        self.drive()
        await ReadOnly()
        self.observe()
        if any(int(getattr(self.dut, name).value) for name in (
                "i_snoop_cmd_valid", "i_snoop_status_valid", "i_poison_valid", "i_lost_valid",
                "i_program_fail_valid", "i_erase_fail_valid", "i_checkpoint_fail_valid", "i_mount_fail_valid",
                "i_sb_report_valid",
                "i_status_valid", "i_dram_r_valid", "i_dram_b_valid")):
            self.last_activity = self.cycle_index

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        raise AssertionError(f"{what} not reached in {limit} cycles")

    def busy(self):
        # an input taken in the last cycles may not show in o_idle yet
        if self.cycle_index - self.last_activity < 4:
            return True
        return (self.commands or self.statuses or self.poison_in or self.lost_in or self.fails or self.reads
                or self.rbeats or self.aws or self.ws or self.bresps or self.map_wait or self.reports
                or self.die_reads or self.die_status is not None or self.credit_pops
                or not int(self.dut.o_idle.value))

    async def settle(self, limit=40000):
        # every neighbour answers from here on, so the manager drains
        saved = self.ready
        await self.run_until(lambda: not self.busy(), limit, "idle")
        await self.run(20)
        assert not self.busy(), "work appeared after idle"
        self.ready = saved

    # inputs

    def drive(self):
        dut = self.dut
        now = self.cycle_index
        dut.i_seq_next.value = self.seq_next
        self.seq_next = (self.seq_next + self.rng.randrange(0, 3)) & 0xFFFFFFFF
        dut.i_throttle.value = int(self.throttle)

        # die command stream, one beat per cycle, at most the rate of the port
        dut.i_snoop_cmd_valid.value = 0
        dut.i_snoop_cmd_first.value = 0
        # the top level holds the front end, GC and allocator off the die port while the count
        # queue is nearly full, and this stream stands for all three
        held = int(dut.o_count_hold.value)
        self.hold_cycles += held
        if self.commands and not held and self.chance(self.command_rate):
            beat = self.commands.pop(0)
            dut.i_snoop_cmd_valid.value = 1
            if isinstance(beat, tuple):
                dut.i_snoop_cmd_beat.value = beat[1]
            else:
                dut.i_snoop_cmd_first.value = 1
                dut.i_snoop_cmd_beat.value = beat
                self.model_command(unpack(HEADER, beat))

        dut.i_snoop_status_valid.value = 0
        if self.statuses and self.chance(self.status_rate):
            status = self.statuses.pop(0)
            dut.i_snoop_status_valid.value = 1
            dut.i_snoop_status.value = status
            self.model_status(unpack(STATUS, status))

        # front end poisons and GC lost slots, held until taken
        dut.i_poison_valid.value = int(bool(self.poison_in))
        if self.poison_in:
            lba, value = self.poison_in[0]
            dut.i_poison.value = pack(POISON_REQ, lba=lba, ppa=value)
        dut.i_lost_valid.value = int(bool(self.lost_in))
        if self.lost_in:
            dut.i_lost.value = self.lost_in[0]

        # allocator, checkpoint and mount failure pulses, at most one a cycle as the die port gives them
        dut.i_program_fail_valid.value = 0
        dut.i_erase_fail_valid.value = 0
        dut.i_checkpoint_fail_valid.value = 0
        dut.i_mount_fail_valid.value = 0
        if self.fails and self.fails[0][0] <= now:
            _, erase, fail, checkpoint = self.fails.pop(0)
            word = pack(MEDIA_FAIL, **fail)
            if checkpoint == "mount":
                dut.i_mount_fail_valid.value = 1
                dut.i_mount_fail.value = word
            elif checkpoint:
                dut.i_checkpoint_fail_valid.value = 1
                dut.i_checkpoint_fail_erase.value = int(erase)
                dut.i_checkpoint_fail.value = word
            elif erase:
                dut.i_erase_fail_valid.value = 1
                dut.i_erase_fail.value = word
            else:
                dut.i_program_fail_valid.value = 1
                dut.i_program_fail.value = word

        # map and journal
        dut.i_map_ready.value = int(self.chance())
        dut.i_poison_credit.value = self.credits
        dut.i_retire_ready.value = int(self.chance())
        dut.i_map_resp_valid.value = 0
        if self.map_wait and self.map_wait[0][0] <= now:
            _, request = self.map_wait.pop(0)
            dut.i_map_resp_valid.value = 1
            dut.i_map_resp.value = self.map_answer(request)
            self.last_activity = now
        elif self.chance(0.1):
            # a response for another client, which the manager must ignore
            dut.i_map_resp_valid.value = 1
            dut.i_map_resp.value = pack(MAP_RESP, client=self.rng.choice([0, 1]), id=1, changed=1)
        while self.credit_pops and self.credit_pops[0] <= now:
            self.credit_pops.pop(0)
            self.credits += 1

        # GC engine and tracker
        dut.i_refresh_ready.value = int(self.chance())
        dut.i_sb_read_ready.value = int(self.chance())
        dut.i_sb_report_valid.value = 0
        if self.reports and self.reports[0][0] <= now:
            _, sb = self.reports.pop(0)
            dut.i_sb_report_valid.value = 1
            dut.i_sb_report.value = pack(REPORT, sb=sb, count=5, state=2, generation=self.generation.get(sb, 0))

        # die port for the manager's own reads
        ready = self.rng.getrandbits(64) | (self.rng.getrandbits(64) if self.chance() else 0)
        self.dies_ready = ready & ((1 << 64) - 1)
        self.dies_open = self.rng.getrandbits(64) if self.chance(self.open_rate) else 0
        dut.i_dies_ready.value = self.dies_ready
        dut.i_dies_open.value = self.dies_open
        dut.i_die_ready.value = int(self.chance())
        dut.i_status_valid.value = 0
        if self.die_status is None and self.die_reads and self.die_reads[0][0] <= now:
            self.die_status = self.die_complete(self.die_reads.pop(0)[1])
        if self.die_status is not None:
            dut.i_status_valid.value = 1
            dut.i_status.value = self.die_status

        # DRAM
        dut.i_dram_ar_ready.value = int(self.chance())
        dut.i_dram_aw_ready.value = int(self.chance())
        dut.i_dram_w_ready.value = int(self.chance())
        dut.i_dram_r_valid.value = 0
        if not self.rbeats:
            self.start_read(now)
        if self.rbeats:
            dut.i_dram_r_valid.value = 1
            dut.i_dram_r.value = self.rbeats.pop(0)
        dut.i_dram_b_valid.value = 0
        if self.bresps and self.bresps[0][0] <= now:
            _, tag, resp = self.bresps.pop(0)
            dut.i_dram_b_valid.value = 1
            dut.i_dram_b.value = pack(BRESP, tag=tag, resp=resp)

    # models of the neighbours

    def model_command(self, header):
        die, block, planes = header["die"], header["block"], header["planes"]
        assert die < self.dies
        if header["kind"] == KIND_READ and header["unit"] in (UNIT_FRONTEND, UNIT_GC):
            plane = (planes & -planes).bit_length() - 1
            self.counts.read((block, die, plane))
            if header["unit"] == UNIT_FRONTEND:
                self.host_blocks[header["index"]] = block
            else:
                self.gc_block = block
        elif header["kind"] == KIND_ERASE:
            for plane in range(4):
                if planes >> plane & 1:
                    self.counts.erase((block, die, plane))
            self.wanted.erased(block)

    def model_status(self, status):
        if status["result"] == OK and status["corrected"] > self.corrected_limit:
            if status["unit"] == UNIT_FRONTEND:
                self.high_blocks.append(self.host_blocks[status["index"]])
            elif status["unit"] == UNIT_GC:
                self.high_blocks.append(self.gc_block)

    def map_answer(self, request):
        lba = request["lba"]
        previous = self.map.get(lba, 0)
        changed = previous == request["expected"]
        if changed:
            self.map[lba] = request["desired"]
            # the journal gives the credit back when it takes the record
            self.credit_pops.append(self.cycle_index + self.rng.randrange(*self.record_delay))
            self.credit_pops.sort()
        request["changed"] = changed
        return pack(MAP_RESP, client=CLIENT_HEALTH, id=request["id"], changed=int(changed),
                    seq=self.seq_next if changed else 0, previous=previous)

    def die_complete(self, header):
        plane = header["planes"].bit_length() - 1
        slot = header["slots"].bit_length() - 1
        key = (header["die"], plane, header["block"], header["page"], slot)
        result, words = self.nand.get(key, (4, None))
        if result == OK:
            for offset, word in enumerate(words):
                self.mem[header["dram_addr"] + 16 * offset] = word
        return pack(STATUS, unit=header["unit"], index=header["index"], die=header["die"], result=result,
                    slot=slot, last=1)

    def start_read(self, now):
        if not self.reads or self.reads[0][0] > now:
            return
        _, tag, address, length = self.reads.pop(0)
        for beat in range(length + 1):
            word_address = address + 16 * beat
            resp = 0
            if self.read_errors.get(word_address, 0):
                self.read_errors[word_address] -= 1
                resp = SLVERR
            self.rbeats.append(pack(RBEAT, tag=tag, data=self.mem.get(word_address, 0), resp=resp,
                                    last=int(beat == length)))

    # outputs

    def observe(self):
        dut = self.dut
        now = self.cycle_index
        assert int(dut.o_dram_r_ready.value) == 1 and int(dut.o_dram_b_ready.value) == 1

        if int(dut.o_map_valid.value) and int(dut.i_map_ready.value):
            request = unpack(MAP_REQ, int(dut.o_map.value))
            assert request["op"] == MAP_CAS and request["client"] == CLIENT_HEALTH
            assert request["desired"] == POISON | request["expected"], "a poison sets the flag on the PPA"
            assert int(dut.o_poison_credit_take.value) == 1, "map request without a poison credit"
            assert self.credits > 0, "poison credit overdrawn"
            self.credits -= 1
            self.fewest_credits = min(self.fewest_credits, self.credits)
            self.map_requests.append(request)
            # the map keeps one client's operations in order
            due = max([now + self.rng.randrange(2, 12)] + [item[0] for item in self.map_wait])
            self.map_wait.append((due, request))
        else:
            assert int(dut.o_poison_credit_take.value) == 0, "credit taken without a request"
        if int(dut.o_poison_credit_return.value):
            self.credits += 1
        assert self.credits <= POISON_CREDITS, "more poison credits returned than taken"

        if int(dut.i_poison_valid.value) and int(dut.o_poison_ready.value):
            self.poison_in.pop(0)
        if int(dut.i_lost_valid.value) and int(dut.o_lost_ready.value):
            self.lost_in.pop(0)

        if int(dut.o_retire_valid.value) and int(dut.i_retire_ready.value):
            record = unpack(CONTROL, int(dut.o_retire.value))
            assert record["control"] == 1 and record["kind"] == 2
            assert record["stream"] == 0 and record["chunk"] == 0 and record["payload"] == 0
            self.retires.append({"sb": record["sb"], "die": record["die"], "plane": record["plane"]})

        if int(dut.o_refresh_valid.value) and int(dut.i_refresh_ready.value):
            self.refreshes.append(unpack(REFRESH, int(dut.o_refresh.value)))
        if int(dut.o_sb_read_valid.value) and int(dut.i_sb_read_ready.value):
            self.sb_reads += 1
            self.reports.append((now + self.rng.randrange(1, 4), int(dut.o_sb_read_sb.value)))

        if int(dut.o_die_valid.value):
            die = unpack(BEAT, int(dut.o_die.value))
            assert die["first"] == 1 and die["last"] == 1
            assert self.dies_ready >> die["die"] & 1 and not self.dies_open >> die["die"] & 1, \
                "summary read offered to a die that is not ready or is open"
            if int(dut.i_die_ready.value):
                header = unpack(HEADER, die["data"])
                assert header["kind"] == KIND_READ and header["unit"] == 3 and header["to_dram"] == 1
                assert header["priority"] == 0 and header["die"] == die["die"]
                assert header["dram_addr"] == SUMMARY_ADDRESS
                self.die_reads.append((now + self.rng.randrange(5, 40), header))
        if self.die_status is not None and int(self.dut.i_status_valid.value) and int(dut.o_status_ready.value):
            self.die_status = None

        if int(dut.o_lost_report_valid.value):
            self.lost_reports.append(unpack(LOST_REPORT, int(dut.o_lost_report.value)))
            self.lost_clears.append(int(dut.o_lost_done_clear.value))
        if int(dut.o_media_error_valid.value):
            self.media_errors.append(unpack(MEDIA_ERROR, int(dut.o_media_error.value)))
        self.dram_errors += int(dut.o_dram_error.value)

        # DRAM requests
        if int(dut.o_dram_ar_valid.value) and int(dut.i_dram_ar_ready.value):
            command = unpack(CMD, int(dut.o_dram_ar.value))
            assert command["tag"] >> 2 == 0, "sub-ID above two bits"
            assert command["addr"] % 16 == 0
            assert command["addr"] // 4096 == (command["addr"] + 16 * command["len"]) // 4096
            self.dram_reads += 1
            self.reads.append((now + self.rng.randrange(*self.dram_latency), command["tag"], command["addr"],
                               command["len"]))
        if int(dut.o_dram_aw_valid.value) and int(dut.i_dram_aw_ready.value):
            command = unpack(CMD, int(dut.o_dram_aw.value))
            assert command["len"] == 0 and command["addr"] % 16 == 0
            self.aws.append(command)
        if int(dut.o_dram_w_valid.value) and int(dut.i_dram_w_ready.value):
            beat = unpack(WBEAT, int(dut.o_dram_w.value))
            assert beat["strb"] == 0xFFFF and beat["last"] == 1
            self.ws.append(beat["data"])
        while self.aws and self.ws:
            command, data = self.aws.pop(0), self.ws.pop(0)
            resp = 0
            if self.write_errors.get(command["addr"], 0):
                self.write_errors[command["addr"]] -= 1
                resp = SLVERR
            else:
                self.mem[command["addr"]] = data
            self.dram_writes += 1
            # responses keep their order, as on one AXI ID
            due = max([now + self.rng.randrange(*self.dram_latency)] + [item[0] for item in self.bresps])
            self.bresps.append((due, command["tag"], resp))

    # checks

    def check_counts(self, skip=()):
        for key, value in self.counts.values.items():
            if key in skip:
                continue
            assert self.dram_count(*key) == value, f"read count of block {key}: {self.dram_count(*key)} != {value}"

    def bad_words(self):
        return {address: word for address, word in self.mem.items()
                if BBT_BASE <= address < BBT_BASE + 0x8000}
