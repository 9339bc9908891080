import random
from collections import defaultdict, deque

from cocotb.triggers import FallingEdge, ReadOnly

READ, WRITE, TRIM, FLUSH = range(4)
OP_NAMES = {READ: "read", WRITE: "write", TRIM: "trim", FLUSH: "flush"}

OK = 0
UNWRITTEN = 1
POISONED = 2
UNCORRECTABLE = 3
LBA_RANGE = 4
ZERO_LENGTH = 5
DUPLICATE_TAG = 6
NOT_READY = 7

MAP_LOOKUP, MAP_UPDATE, MAP_CAS, MAP_TRIM = range(4)
DIE_READ = 0
DIE_OK, DIE_UNCORRECTABLE, DIE_ERASED = 0, 3, 4
STREAM_HOT, STREAM_COLD = 0, 1

QUERY_LATENCY = 2
# retains the allocator can hold before their retain_sent pulse
RETAIN_LIMIT = 8
LINE = 16
TAGS = 256
POISON_BIT = 1 << 31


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


CMD = [("op", 2), ("tag", 8), ("lba", 32), ("nlb", 16), ("cold", 1)]
HANDLE = [("tag", 8), ("handle", 16)]
RESULT = [("tag", 8), ("offset", 16), ("handle", 16), ("status", 4)]
CPL = [("tag", 8), ("status", 4)]
MAP_REQ = [("op", 2), ("client", 2), ("id", 16), ("lba", 31), ("last", 4), ("expected", 32),
           ("desired", 32)]
MAP_RESP = [("client", 2), ("id", 16), ("changed", 1), ("seq", 32), ("previous", 32)]
WRITE_BLOCK = [("tag", 8), ("offset", 16), ("lba", 31), ("handle", 16), ("stream", 2)]
ANSWER = [("hit", 1), ("handle", 16)]
DIE_BEAT = [("die", 6), ("first", 1), ("last", 1), ("data", 128)]
BUFFER = [("op", 1), ("handle", 16)]
BUFFER_RELEASE = 1
DIE_HEADER = [("kind", 2), ("die", 6), ("unit", 3), ("index", 13), ("priority", 1), ("to_dram", 1),
              ("planes", 4), ("block", 10), ("page", 11), ("slots", 4), ("dram_addr", 34),
              ("reserved", 39)]
DIE_STATUS = [("unit", 3), ("index", 13), ("die", 6), ("result", 3), ("slot", 2), ("last", 1),
              ("failed", 4), ("corrected", 8), ("handle", 16), ("oob_lba", 32), ("oob_seq", 32)]
POISON = [("lba", 31), ("ppa", 31)]
PPA = [("die", 6), ("plane", 2), ("block", 10), ("page", 11), ("slot", 2)]


# statistics outputs, one cycle after the transfer they count
STAT_OUTPUTS = ("o_stat_read", "o_stat_write", "o_stat_trim", "o_stat_flush", "o_stat_read_block")
STAT_OF_OP = {READ: "o_stat_read", WRITE: "o_stat_write", TRIM: "o_stat_trim",
              FLUSH: "o_stat_flush"}


class Knobs:
    """Traffic mix and port behaviour of one run."""

    def __init__(self, **overrides):
        self.cmd_rate = 0.5
        self.op_weights = {READ: 4, WRITE: 4, TRIM: 1, FLUSH: 1}
        self.hot_span = 64
        self.hot_share = 0.5
        self.long_share = 0.05
        self.long_nlb = 300
        self.error_share = 0.04
        self.dup_share = 0.02
        self.cold_share = 0.3
        self.handle_rate = 0.7
        self.block_rate = 0.8
        self.map_rate = 0.8
        self.query_rate = 0.8
        self.die_rate = 0.8
        self.die_busy_rate = 0.005
        self.die_busy_len = (5, 60)
        self.barrier_rate = 0.8
        self.result_rate = 0.7
        self.cpl_rate = 0.7
        self.update_delay = (1, 30)
        self.confirm_delay = (0, 200)
        self.map_delay = (2, 40)
        self.map_miss_share = 0.1
        self.die_delay = (3, 60)
        self.barrier_delay = (1, 50)
        self.foreign_resp_share = 0.1
        self.buffer_rate = 0.7
        self.retain_delay = (1, 12)
        self.retain_stall_share = 0.05
        self.retain_stall_len = (20, 120)
        self.epoch_period = 700
        self.max_live = 200
        self.credit_pool = 56
        self.credit_delay = (2, 60)
        for name, value in overrides.items():
            assert hasattr(self, name), name
            setattr(self, name, value)


class Command:
    def __init__(self, order, op, tag, lba, nlb, cold, cycle):
        self.order = order
        self.op = op
        self.tag = tag
        self.lba = lba
        self.nlb = nlb
        self.cold = cold
        self.accept_cycle = cycle
        self.expect = OK
        self.handles = []
        self.blocks = 0
        self.blocks_done = 0
        self.ppas = {}
        self.results = {}
        self.trimmed = set()
        self.trim_responses = 0
        self.max_seq = None
        self.start_cycle = None
        self.target = None
        self.required = None
        self.barrier_done = False

    @property
    def end(self):
        return self.lba + self.nlb

    def modifies(self):
        return self.op in (WRITE, TRIM)

    def conflicts(self, other):
        if self.op == FLUSH or other.op == FLUSH:
            return False
        if not (self.modifies() or other.modifies()):
            return False
        return self.lba < other.end and other.lba < self.end

    def __repr__(self):
        return f"{OP_NAMES[self.op]}#{self.order}(tag {self.tag}, lba {self.lba}, nlb {self.nlb})"


class FrontendEnv:
    """Host, map cache, allocator, die port and journal stand-ins around dcf_cmd_frontend, with the
    expected behaviour worked out from the host port rules, never from the design."""

    def __init__(self, dut, num_lbas, knobs, seed):
        self.dut = dut
        self.num_lbas = num_lbas
        self.knobs = knobs
        self.rng = random.Random(seed)
        self.cycle = 0
        self.order = 0
        self.mounted = True
        self.in_reset = False
        self.stats = defaultdict(int)
        self.seq_next = 1
        self.seq_driven = 1
        self.next_ppa_block = 2
        self.next_handle = 1
        self.next_die_handle = 0x8000
        self.map = {}
        self.bad = {}
        self.die_handle_ppa = {}
        self.hit_answers = set()
        self.scripted = deque()
        self.throttle = False
        self.hold_handles = set()
        self.hooks = {}
        self.completed_at = {}
        self.accept_log = []
        self.on_complete = None
        self.extra_handles = deque()
        self.expected_releases = defaultdict(int)
        self.epoch = 0
        self.held_dies = set()
        self.die_busy_until = [0] * 64
        self.die_ready = 0
        self.die_read_log = []
        self.preload()
        self.clear_flight()

    # ---- state -------------------------------------------------------------------------------

    def fresh_ppa(self, die=None):
        rng = self.rng
        block = self.next_ppa_block
        self.next_ppa_block += 1
        die = rng.randrange(64) if die is None else die
        return pack(PPA, {"die": die, "plane": rng.randrange(4),
                          "block": block % 1024 or 2, "page": (block // 1024) % 2046,
                          "slot": rng.randrange(4)})

    def preload(self):
        for lba in range(self.num_lbas):
            roll = self.rng.random()
            if roll < 0.4:
                continue
            ppa = self.fresh_ppa()
            if roll < 0.5:
                self.map[lba] = POISON_BIT | ppa
            else:
                self.map[lba] = ppa
                if self.rng.random() < 0.04:
                    self.bad[ppa] = self.rng.choice([DIE_UNCORRECTABLE, DIE_ERASED])
        self.reference = {}
        self.resync_reference()

    def resync_reference(self):
        # the expected contents follow the map whenever nothing is in flight
        self.reference = {}
        for lba in range(self.num_lbas):
            entry = self.map.get(lba, 0)
            if entry == 0:
                self.reference[lba] = ("unwritten",)
            elif entry & POISON_BIT:
                self.reference[lba] = ("poisoned",)
            else:
                self.reference[lba] = ("data", entry, None)

    def clear_flight(self):
        self.live = {}
        self.errors = defaultdict(deque)
        self.retired_tags = set()
        self.offered = None
        self.pending_writes = []
        self.handle_offer = None
        self.block_updates = []
        self.block_done_queue = deque()
        self.unconfirmed = {}
        self.answers = {}
        self.retains = deque()
        self.last_retain = 0
        self.retained = defaultdict(deque)
        self.missed = defaultdict(int)
        self.die_pending = []
        self.die_offer = None
        self.map_lines = defaultdict(deque)
        self.map_req_count = 0
        self.flush_queue = deque()
        self.barrier_pending = deque()
        self.barrier_due = deque()
        self.poison_seen = defaultdict(int)
        self.completed_max_seq = 0
        self.epoch_reads = [0, 0]
        self.extra_offer = None
        self.credit = self.knobs.credit_pool
        self.credit_due = []
        self.credit_takes = deque()
        self.unchanged_due = 0
        self.stat_due = dict.fromkeys(STAT_OUTPUTS, 0)
        self.handles_accepted = 0
        self.handles_taken = 0
        self.blocks_sent = 0

    # ---- host commands -----------------------------------------------------------------------

    def free_tags(self):
        busy = set(self.live) | {tag for tag, queue in self.errors.items() if queue}
        return [tag for tag in range(TAGS) if tag not in busy]

    def random_range(self, op):
        rng, knobs = self.rng, self.knobs
        if rng.random() < knobs.hot_share:
            lba = rng.randrange(knobs.hot_span)
        else:
            lba = rng.randrange(self.num_lbas)
        if op == READ and rng.random() < knobs.long_share:
            nlb = rng.randint(knobs.long_nlb // 2, knobs.long_nlb)
        elif rng.random() < 0.2:
            nlb = rng.randint(9, 40)
        else:
            nlb = rng.randint(1, 8)
        nlb = min(nlb, self.num_lbas - lba)
        return lba, max(nlb, 1)

    def new_command(self):
        rng, knobs = self.rng, self.knobs
        if self.scripted:
            return self.scripted.popleft()
        if rng.random() < knobs.dup_share and self.live:
            tag = rng.choice(sorted(self.live))
            op = rng.choice([READ, FLUSH])
            lba, nlb = self.random_range(READ)
            return (op, tag, lba, nlb, 0)
        tags = self.free_tags()
        if not tags or len(self.live) >= knobs.max_live:
            return None
        tag = rng.choice(tags)
        ops = list(knobs.op_weights)
        op = rng.choices(ops, weights=[knobs.op_weights[o] for o in ops])[0]
        lba, nlb = self.random_range(op)
        if rng.random() < knobs.error_share:
            kind = rng.randrange(4)
            if kind == 0:
                nlb = 0
            elif kind == 1:
                lba = self.num_lbas - rng.randint(0, 3)
                nlb = rng.randint(4, 9)
            elif kind == 2:
                lba = rng.choice([self.num_lbas, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF])
                nlb = rng.randint(1, 0xFFFF)
            else:
                lba = 0xFFFFFFF0
                nlb = 0x20
        return (op, tag, lba, nlb, int(rng.random() < knobs.cold_share))

    def tag_in_flight(self, tag):
        # a rejected command holds its tag until its completion transfers, a duplicate holds none
        return tag in self.live or any(command.owns_tag for command in self.errors.get(tag, ()))

    def expected_status(self, command):
        if not self.mounted:
            return NOT_READY
        if not command.owns_tag:
            return DUPLICATE_TAG
        if command.op == FLUSH:
            return OK
        if command.nlb == 0:
            return ZERO_LENGTH
        if command.lba + command.nlb > self.num_lbas:
            return LBA_RANGE
        return OK

    def release_handles(self, tag):
        self.live[tag].held = False
        self.hold_handles.discard(tag)

    def accept(self, fields):
        op, tag, lba, nlb, cold = fields
        command = Command(self.order, op, tag, lba, nlb, cold, self.cycle)
        self.order += 1
        command.owns_tag = not self.tag_in_flight(tag)
        command.expect = self.expected_status(command)
        self.accept_log.append((self.cycle, fields, command.expect))
        self.stats["accepted"] += 1
        if command.expect != OK:
            self.errors[tag].append(command)
            self.stats[f"expect_{command.expect}"] += 1
            return
        self.live[tag] = command
        self.stats[f"live_{OP_NAMES[op]}"] += 1
        command.free_at_accept = not any(older.conflicts(command) for older in self.live.values()
                                         if older is not command)
        if not command.free_at_accept:
            self.stats["conflicting_accepts"] += 1
        if op == WRITE:
            command.held = tag in self.hold_handles
            self.pending_writes.append(command)
        if op == FLUSH:
            command.target = self.seq_driven
            command.required = self.completed_max_seq + 1
            self.flush_queue.append(command)

    def may_run(self, command):
        return not any(older.order < command.order and older.conflicts(command)
                       for older in self.live.values())

    def check_start(self, command, what):
        # a command starts only when every older conflicting command has completed
        for older in self.live.values():
            if older.order < command.order and older.conflicts(command):
                raise AssertionError(f"cycle {self.cycle}: {what} of {command} while older "
                                     f"conflicting {older} is still in flight")
        if command.start_cycle is None:
            command.start_cycle = self.cycle
            overtaken = [older for older in self.live.values()
                         if older.order < command.order and older.op != FLUSH]
            if overtaken:
                self.stats["overtakes"] += 1

    def complete(self, tag, status):
        where = f"cycle {self.cycle}: completion tag {tag} status {status}"
        if status >= LBA_RANGE or tag not in self.live:
            queue = self.errors.get(tag)
            assert queue, f"{where}: no command expects it"
            command = queue.popleft()
            assert status == command.expect, f"{where}: expected {command.expect} for {command}"
            self.stats[f"status_{status}"] += 1
            if self.on_complete is not None:
                self.on_complete(self, tag, status)
            return
        command = self.live.pop(tag)
        self.completed_at[command.order] = self.cycle
        if command.op == WRITE:
            assert command.blocks_done == command.nlb, f"{where}: {command} has blocks in flight"
            for offset in range(command.nlb):
                self.reference[command.lba + offset] = ("data", command.ppas[offset],
                                                        command.handles[offset])
        elif command.op == READ:
            assert len(command.results) == command.nlb, f"{where}: {command} misses results"
            statuses = {result["status"] for result in command.results.values()}
            worst = UNCORRECTABLE if UNCORRECTABLE in statuses else \
                POISONED if POISONED in statuses else OK
            assert status == worst, f"{where}: {command} completes with {status}, expected {worst}"
        elif command.op == TRIM:
            assert command.trim_responses == command.nlb, f"{where}: {command} misses responses"
            for lba in range(command.lba, command.end):
                self.reference[lba] = ("unwritten",)
        else:
            assert command.barrier_done, f"{where}: {command} before its barrier is done"
        if command.max_seq is not None:
            self.completed_max_seq = max(self.completed_max_seq, command.max_seq)
        younger_done = [other for other in self.live.values() if other.order < command.order]
        if younger_done:
            self.stats["completed_ahead"] += 1
        self.stats["status_0"] += 1
        self.stats[f"done_{OP_NAMES[command.op]}"] += 1

    def running(self, tag, op, where):
        command = self.live.get(tag)
        assert command is not None and command.op == op, \
            f"cycle {self.cycle}: {where} for tag {tag} with no {OP_NAMES[op]} in flight"
        return command

    # ---- drive and sample --------------------------------------------------------------------

    def drive_reset_values(self):
        dut = self.dut
        for name in ("i_cmd_valid", "i_handle_valid", "i_result_ready", "i_cpl_ready",
                     "i_buffer_ready", "i_read_epoch",
                     "i_map_req_ready", "i_map_resp_valid", "i_write_block_ready",
                     "i_block_done_valid", "i_query_ready", "i_query_answer_valid", "i_retain_sent",
                     "i_die_ready", "i_die_read_ready", "i_die_status_valid", "i_barrier_req_ready",
                     "i_barrier_done", "i_poison_req_ready"):
            getattr(dut, name).value = 0
        for name in ("i_cmd", "i_handle", "i_map_resp", "i_block_done", "i_query_answer",
                     "i_die_status"):
            getattr(dut, name).value = 0
        dut.i_seq_next.value = self.seq_next
        dut.i_mounted.value = int(self.mounted)
        dut.i_throttle.value = 0
        dut.i_trim_credit.value = 0
        self.die_ready = 0

    def drive_credit(self):
        # the journal gives a record's credit back once the record leaves its side queue
        back = [due for due in self.credit_due if due <= self.cycle]
        for due in back:
            self.credit_due.remove(due)
        self.credit += len(back)
        assert self.credit <= self.knobs.credit_pool, f"cycle {self.cycle}: credits above the pool"
        self.dut.i_trim_credit.value = self.credit
        if self.credit == 0:
            self.stats["credit_empty"] += 1

    def drive(self, allow_commands):
        dut, rng, knobs = self.dut, self.rng, self.knobs
        dut.i_mounted.value = int(self.mounted)
        dut.i_throttle.value = int(self.throttle)
        hook = self.hooks.pop(self.cycle, None)
        if hook is not None:
            hook(self)
        flushes = len(self.flush_queue) + len(self.barrier_pending)
        self.stats["most_flushes"] = max(self.stats["most_flushes"], flushes)

        # host command, held until taken
        if self.offered is None and allow_commands and (self.scripted or rng.random() < knobs.cmd_rate):
            self.offered = self.new_command()
        if self.offered is not None:
            op, tag, lba, nlb, cold = self.offered
            dut.i_cmd.value = pack(CMD, {"op": op, "tag": tag, "lba": lba, "nlb": nlb, "cold": cold})
        dut.i_cmd_valid.value = int(self.offered is not None)

        # Write handles go in acceptance order, except that a write which conflicted with nothing
        # in flight when it was accepted may go ahead. A write that waits can wait on a read that
        # waits on any older write, so its handles must follow every older write's handles.
        if self.extra_offer is None and self.extra_handles and self.handle_offer is None:
            self.extra_offer = self.extra_handles.popleft()
        if self.extra_offer is not None:
            tag, handle = self.extra_offer
            dut.i_handle.value = pack(HANDLE, {"tag": tag, "handle": handle})
            dut.i_handle_valid.value = 1
        elif self.handle_offer is None and self.pending_writes and rng.random() < knobs.handle_rate:
            candidates = [write for index, write in enumerate(self.pending_writes)
                          if not write.held and (index == 0 or write.free_at_accept)]
            write = rng.choice(candidates[:4]) if candidates else None
            if write is not None:
                handle = self.next_handle
                self.next_handle = self.next_handle % 0xFFFF + 1
                self.handle_offer = (write, handle)
        if self.extra_offer is None:
            if self.handle_offer is not None:
                write, handle = self.handle_offer
                dut.i_handle.value = pack(HANDLE, {"tag": write.tag, "handle": handle})
            dut.i_handle_valid.value = int(self.handle_offer is not None)

        # block done, one a cycle
        due = [item for item in self.block_updates if item[0] <= self.cycle]
        for item in due:
            self.block_updates.remove(item)
            self.apply_update(*item[1:])
        if self.block_done_queue and rng.random() < 0.8:
            tag = self.block_done_queue.popleft()
            dut.i_block_done.value = tag
            dut.i_block_done_valid.value = 1
            self.running(tag, WRITE, "block done").blocks_done += 1
        else:
            dut.i_block_done_valid.value = 0
        for ppa in [ppa for ppa, (_, until) in self.unconfirmed.items() if until < self.cycle]:
            del self.unconfirmed[ppa]

        # query answers, exactly QUERY_LATENCY after the query
        answer = self.answers.pop(self.cycle, None)
        dut.i_query_answer_valid.value = int(answer is not None)
        dut.i_query_answer.value = pack(ANSWER, answer or {})
        if answer is not None and answer["hit"]:
            self.queue_retain(answer)

        # retain_sent pulses in answer order, once the buffer port takes each retain
        if self.retains and self.retains[0][0] <= self.cycle:
            _, ppa, handle, answered = self.retains.popleft()
            self.retained[(ppa, handle)].append((answered, self.cycle))
            dut.i_retain_sent.value = 1
            self.stats["retains_sent"] += 1
        else:
            dut.i_retain_sent.value = 0

        # die status
        if self.die_offer is None:
            ready = [item for item in self.die_pending if item[0] <= self.cycle]
            if ready:
                item = rng.choice(ready)
                self.die_pending.remove(item)
                self.die_offer = item[1]
        dut.i_die_status_valid.value = int(self.die_offer is not None)
        dut.i_die_status.value = pack(DIE_STATUS, self.die_offer or {})

        # map response, out of order across lines and in order within one
        self.drive_map_response()
        self.drive_credit()

        # barrier done pulses in order
        if self.barrier_due and self.barrier_due[0] <= self.cycle:
            self.barrier_due.popleft()
            command = self.barrier_pending.popleft()
            command.barrier_done = True
            dut.i_barrier_done.value = 1
        else:
            dut.i_barrier_done.value = 0

        dut.i_result_ready.value = int(rng.random() < knobs.result_rate)
        dut.i_cpl_ready.value = int(rng.random() < knobs.cpl_rate)
        dut.i_map_req_ready.value = int(rng.random() < knobs.map_rate)
        dut.i_write_block_ready.value = int(rng.random() < knobs.block_rate)
        # Like the allocator, a query is taken only while the retains waiting for their pulse and
        # the answers still to come leave room for one more retain.
        room = len(self.retains) + len(self.answers) < RETAIN_LIMIT
        dut.i_query_ready.value = int(room and rng.random() < knobs.query_rate)
        if not room:
            self.stats["retain_full"] += 1
        self.drive_die_ready()
        # the die port takes a ready host read unless another client holds that die
        dut.i_die_read_ready.value = int(rng.random() < knobs.die_rate)
        dut.i_barrier_req_ready.value = int(rng.random() < knobs.barrier_rate)
        dut.i_poison_req_ready.value = int(rng.random() < 0.6)
        dut.i_buffer_ready.value = int(rng.random() < knobs.buffer_rate)
        if self.cycle % knobs.epoch_period == 0:
            self.epoch ^= 1
        dut.i_read_epoch.value = self.epoch

        # sequence number after this cycle's map changes
        self.seq_driven = self.seq_next
        dut.i_seq_next.value = self.seq_next & 0xFFFFFFFF

    def queue_retain(self, answer):
        # The buffer port takes retains in order after a random delay, with a long stall now
        # and then. The pulse follows in the cycle after the transfer.
        rng, knobs = self.rng, self.knobs
        delay = rng.randint(*knobs.retain_delay)
        if rng.random() < knobs.retain_stall_share:
            delay += rng.randint(*knobs.retain_stall_len)
        pulse = max(self.cycle + 1 + delay, self.last_retain + 1)
        self.last_retain = pulse
        self.retains.append((pulse, answer["ppa"], answer["handle"], self.cycle))
        self.stats["most_retains"] = max(self.stats["most_retains"], len(self.retains))

    def drive_die_ready(self):
        # a channel controller queue fills for a spell now and then, and held dies stay full
        rng, knobs = self.rng, self.knobs
        mask = 0
        for die in range(64):
            if self.die_busy_until[die] <= self.cycle and rng.random() < knobs.die_busy_rate:
                self.die_busy_until[die] = self.cycle + rng.randint(*knobs.die_busy_len)
            if die not in self.held_dies and self.die_busy_until[die] <= self.cycle:
                mask |= 1 << die
        self.die_ready = mask
        self.dut.i_die_ready.value = mask
        if mask != (1 << 64) - 1:
            self.stats["die_busy_cycles"] += 1

    def apply_update(self, command, offset, ppa, handle):
        self.map[command.lba + offset] = ppa
        command.max_seq = self.seq_next
        self.seq_next += 1
        self.unconfirmed[ppa] = (handle, self.cycle + self.rng.randint(*self.knobs.confirm_delay))
        self.block_done_queue.append(command.tag)

    def drive_map_response(self):
        dut, rng = self.dut, self.rng
        due = [line for line, queue in self.map_lines.items() if queue and queue[0][0] <= self.cycle]
        if due:
            line = rng.choice(due)
            _, kind, ident, lba, command = self.map_lines[line].popleft()
            previous = self.map.get(lba, 0)
            changed, seq = 0, 0
            if kind == MAP_TRIM:
                command.trim_responses += 1
                if previous != 0:
                    changed, seq = 1, self.seq_next
                    command.max_seq = self.seq_next
                    self.seq_next += 1
                    del self.map[lba]
                    self.credit_due.append(self.cycle + rng.randint(*self.knobs.credit_delay))
                else:
                    self.unchanged_due += 1
            dut.i_map_resp.value = pack(MAP_RESP, {"client": 0, "id": ident, "changed": changed,
                                                   "seq": seq, "previous": previous})
            dut.i_map_resp_valid.value = 1
        elif rng.random() < self.knobs.foreign_resp_share:
            # responses for other clients must be ignored
            dut.i_map_resp.value = pack(MAP_RESP, {"client": rng.randint(1, 2),
                                                   "id": rng.randrange(1 << 16), "changed": 1,
                                                   "seq": rng.randrange(1 << 32),
                                                   "previous": rng.randrange(1 << 32)})
            dut.i_map_resp_valid.value = 1
        else:
            dut.i_map_resp_valid.value = 0

    def sample(self):
        """Handshakes of the coming clock edge, checked against the expected behaviour."""
        dut, rng, knobs = self.dut, self.rng, self.knobs
        where = f"cycle {self.cycle}"
        self.check_stats(where)

        # command accepted before any completion of this edge, as the design sees it
        if self.offered is not None and dut.o_cmd_ready.value:
            self.accept(self.offered)
            self.offered = None

        if (self.extra_offer is not None or self.handle_offer is not None) and \
                dut.o_handle_ready.value:
            self.handles_accepted += 1
        if self.extra_offer is not None:
            if dut.o_handle_ready.value:
                self.expected_releases[self.extra_offer[1]] += 1
                self.extra_offer = None
        elif self.handle_offer is not None and dut.o_handle_ready.value:
            write, handle = self.handle_offer
            write.handles.append(handle)
            if len(write.handles) == write.nlb:
                self.pending_writes.remove(write)
            self.handle_offer = None

        if dut.o_write_block_valid.value and dut.i_write_block_ready.value:
            block = unpack(WRITE_BLOCK, int(dut.o_write_block.value))
            command = self.running(block["tag"], WRITE, "write block")
            offset = block["offset"]
            assert offset == command.blocks, f"{where}: {command} block {offset} out of order"
            assert block["lba"] == command.lba + offset, f"{where}: {command} block lba"
            assert offset < len(command.handles) and block["handle"] == command.handles[offset], \
                f"{where}: {command} block {offset} handle"
            assert block["stream"] == (STREAM_COLD if command.cold else STREAM_HOT), \
                f"{where}: {command} stream"
            self.check_start(command, "write block")
            command.blocks += 1
            ppa = self.fresh_ppa()
            command.ppas[offset] = ppa
            self.block_updates.append((self.cycle + rng.randint(*knobs.update_delay), command,
                                       offset, ppa, block["handle"]))
            self.stats["write_blocks"] += 1
            self.blocks_sent += 1

        # trim credits: taken when an op is formed, given back for entries left unchanged
        take = int(dut.o_trim_credit_take.value)
        if take:
            assert take <= self.credit, f"{where}: {take} trim credits taken, {self.credit} held"
            self.credit -= take
            self.credit_takes.append(take)
            self.stats["credits_taken"] += take
            self.stats["largest_take"] = max(self.stats["largest_take"], take)
        if dut.o_trim_credit_return.value:
            assert self.unchanged_due > 0, f"{where}: trim credit returned with no unchanged entry"
            self.unchanged_due -= 1
            self.credit += 1
            self.stats["credits_returned"] += 1

        lookup_taken = False
        if dut.o_map_req_valid.value and dut.i_map_req_ready.value:
            request = unpack(MAP_REQ, int(dut.o_map_req.value))
            lookup_taken = request["op"] == MAP_LOOKUP
            self.map_request(request, where)

        # read epochs: a read counts from lookup acceptance to its die status or its result
        begin = bool(dut.o_read_begin_valid.value)
        assert begin == lookup_taken, f"{where}: read epoch begin {begin}, lookup taken {lookup_taken}"
        if begin:
            assert int(dut.o_read_begin_epoch.value) == self.epoch, f"{where}: read begins in old epoch"
            self.epoch_reads[self.epoch] += 1
        end_valid, end_epoch = int(dut.o_read_end_valid.value), int(dut.o_read_end_epoch.value)
        assert bool(end_valid & 1) == (self.die_offer is not None), f"{where}: die status read end"
        for port in range(2):
            if end_valid >> port & 1:
                epoch = end_epoch >> port & 1
                self.epoch_reads[epoch] -= 1
                assert self.epoch_reads[epoch] >= 0, f"{where}: more reads end than began in {epoch}"
                self.stats["epoch_ends"] += 1

        if dut.o_buffer_valid.value and dut.i_buffer_ready.value:
            message = unpack(BUFFER, int(dut.o_buffer.value))
            assert message["op"] == BUFFER_RELEASE and \
                self.expected_releases[message["handle"]] > 0, f"{where}: buffer message {message}"
            self.expected_releases[message["handle"]] -= 1
            self.stats["releases"] += 1

        if dut.o_query_valid.value and dut.i_query_ready.value:
            ppa = int(dut.o_query.value)
            held = self.unconfirmed.get(ppa)
            if held is not None:
                self.answers[self.cycle + QUERY_LATENCY] = {"hit": 1, "handle": held[0], "ppa": ppa}
                self.hit_answers.add((ppa, held[0]))
                self.stats["query_hits"] += 1
            else:
                self.answers[self.cycle + QUERY_LATENCY] = {"hit": 0,
                                                            "handle": rng.randrange(1 << 16)}
                self.missed[ppa] += 1

        if dut.o_die_read_valid.value:
            beat = unpack(DIE_BEAT, int(dut.o_die_read.value))
            assert self.die_ready >> beat["die"] & 1, f"{where}: read offered to busy die {beat['die']}"
            if not dut.i_die_read_ready.value:
                self.stats["die_offers_untaken"] += 1
        if dut.o_die_read_valid.value and dut.i_die_read_ready.value:
            beat = unpack(DIE_BEAT, int(dut.o_die_read.value))
            header = unpack(DIE_HEADER, beat["data"])
            assert beat["first"] and beat["last"] and beat["die"] == header["die"], \
                f"{where}: die read beat {beat}"
            self.die_read(header, where)

        if self.die_offer is not None:
            assert dut.o_die_status_ready.value, f"{where}: die status refused"
            self.die_offer = None

        if dut.o_barrier_req_valid.value and dut.i_barrier_req_ready.value:
            target = int(dut.o_barrier_req.value)
            assert self.flush_queue, f"{where}: barrier request with no flush"
            command = self.flush_queue.popleft()
            assert target == command.target, \
                f"{where}: {command} barrier target {target}, seq_next at acceptance {command.target}"
            assert target >= command.required, f"{where}: {command} barrier misses completed writes"
            self.barrier_pending.append(command)
            last = self.barrier_due[-1] if self.barrier_due else self.cycle
            self.barrier_due.append(max(last, self.cycle) + rng.randint(*knobs.barrier_delay))

        if dut.o_poison_req_valid.value and dut.i_poison_req_ready.value:
            poison = unpack(POISON, int(dut.o_poison_req.value))
            self.poison_seen[(poison["lba"], poison["ppa"])] += 1
            self.stats["poisons"] += 1

        # white-box probe for coverage only: every read tracker entry busy
        self.stats["tracker_full"] += int(not dut.alloc_ready.value)

        # counts due next cycle: executed commands by kind and read results sent
        self.stat_due = dict.fromkeys(STAT_OUTPUTS, 0)
        if dut.o_result_valid.value and dut.i_result_ready.value:
            self.stat_due["o_stat_read_block"] = 1
        if dut.o_cpl_valid.value and dut.i_cpl_ready.value:
            cpl = unpack(CPL, int(dut.o_cpl.value))
            if cpl["status"] < LBA_RANGE and cpl["tag"] in self.live:
                self.stat_due[STAT_OF_OP[self.live[cpl["tag"]].op]] = 1

        if dut.o_result_valid.value:
            if dut.i_result_ready.value:
                self.read_result(unpack(RESULT, int(dut.o_result.value)), where)
            else:
                self.stats["result_stalls"] += 1

        if dut.o_cpl_valid.value:
            if dut.i_cpl_ready.value:
                cpl = unpack(CPL, int(dut.o_cpl.value))
                self.complete(cpl["tag"], cpl["status"])
            else:
                self.stats["cpl_stalls"] += 1

    def check_stats(self, where):
        """Statistics outputs against the transfers of the previous cycle. A write handle is
        counted between its acceptance at the port and its write block."""
        dut = self.dut
        for name, value in self.stat_due.items():
            seen = int(getattr(dut, name).value)
            assert seen == value, f"{where}: {name} is {seen}, expected {value}"
            self.stats[name] += seen
        self.handles_taken += int(dut.o_stat_write_block.value)
        self.stats["o_stat_write_block"] += int(dut.o_stat_write_block.value)
        assert self.blocks_sent <= self.handles_taken <= self.handles_accepted, \
            f"{where}: {self.handles_taken} handles taken, {self.handles_accepted} accepted, " \
            f"{self.blocks_sent} write blocks sent"

    def map_request(self, request, where):
        rng, knobs = self.rng, self.knobs
        assert request["client"] == 0 and request["expected"] == 0 and request["desired"] == 0, \
            f"{where}: map request fields {request}"
        lba = request["lba"]
        delay = rng.randint(*knobs.map_delay)
        if rng.random() < knobs.map_miss_share:
            delay += 100
        due = self.cycle + delay
        queue = self.map_lines[lba // LINE]
        if queue:
            due = max(due, queue[-1][0] + 1)
        if request["op"] == MAP_LOOKUP:
            assert request["id"] < 256 and request["last"] == 0, f"{where}: lookup {request}"
            readers = [command for command in self.live.values()
                       if command.op == READ and command.lba <= lba < command.end]
            assert readers, f"{where}: lookup of lba {lba} with no read in flight over it"
            assert any(self.may_run(command) for command in readers), \
                f"{where}: lookup of lba {lba} while every read over it waits, {readers}"
            queue.append((due, MAP_LOOKUP, request["id"], lba, None))
            self.stats["lookups"] += 1
        else:
            assert request["op"] == MAP_TRIM and request["id"] >> 8 == 1, f"{where}: {request}"
            command = self.running(request["id"] & 0xFF, TRIM, "trim request")
            self.check_start(command, "trim")
            last = (lba & ~(LINE - 1)) | request["last"]
            assert command.lba <= lba <= last < command.end, \
                f"{where}: trim {lba}..{last} outside {command}"
            assert self.credit_takes and self.credit_takes[0] == last - lba + 1, \
                f"{where}: trim of {last - lba + 1} entries, credits taken {list(self.credit_takes)[:2]}"
            self.credit_takes.popleft()
            for entry in range(lba, last + 1):
                assert entry not in command.trimmed, f"{where}: {command} trims {entry} twice"
                command.trimmed.add(entry)
                queue.append((due, MAP_TRIM, request["id"], entry, command))
                due += 1
            self.stats["trim_ops"] += 1

    def die_read(self, header, where):
        rng = self.rng
        assert header["kind"] == DIE_READ and header["unit"] == 0 and header["priority"] == 1 \
            and header["to_dram"] == 0, f"{where}: die read header {header}"
        planes, slots = header["planes"], header["slots"]
        assert planes in (1, 2, 4, 8) and slots in (1, 2, 4, 8), f"{where}: die read masks"
        ppa = pack(PPA, {"die": header["die"], "plane": planes.bit_length() - 1,
                         "block": header["block"], "page": header["page"],
                         "slot": slots.bit_length() - 1})
        assert self.missed[ppa] > 0, f"{where}: die read of {ppa:#x} without a query miss"
        self.missed[ppa] -= 1
        result = self.bad.get(ppa, DIE_OK)
        handle = self.next_die_handle
        self.next_die_handle = 0x8000 + (self.next_die_handle + 1) % 0x8000
        self.die_handle_ppa[handle] = ppa
        status = {"unit": 0, "index": header["index"], "die": header["die"], "result": result,
                  "slot": slots.bit_length() - 1, "last": 1, "handle": handle,
                  "corrected": rng.randrange(256), "oob_lba": rng.randrange(1 << 32)}
        self.die_pending.append((self.cycle + rng.randint(*self.knobs.die_delay), status))
        self.die_read_log.append((self.cycle, header["die"]))
        self.stats["die_reads"] += 1

    def read_result(self, result, where):
        command = self.running(result["tag"], READ, "read result")
        offset = result["offset"]
        assert offset < command.nlb and offset not in command.results, \
            f"{where}: {command} result offset {offset}"
        self.check_start(command, "read result")
        lba = command.lba + offset
        expected = self.reference[lba]
        status, handle = result["status"], result["handle"]
        if expected[0] == "unwritten":
            assert (status, handle) == (UNWRITTEN, 0), f"{where}: {command} lba {lba} {result}"
        elif expected[0] == "poisoned":
            assert (status, handle) == (POISONED, 0), f"{where}: {command} lba {lba} {result}"
        else:
            ppa, write_handle = expected[1], expected[2]
            from_die = self.die_handle_ppa.get(handle) == ppa
            if ppa in self.bad:
                assert status == UNCORRECTABLE and from_die, f"{where}: {command} lba {lba} {result}"
                key = (lba, ppa)
                assert self.poison_seen[key] > 0, f"{where}: {command} lba {lba} not poisoned"
                self.poison_seen[key] -= 1
                self.stats["uncorrectable"] += 1
            else:
                from_buffer = write_handle == handle and (ppa, handle) in self.hit_answers
                assert status == OK and (from_die or from_buffer), \
                    f"{where}: {command} lba {lba} {result}, expected ppa {ppa:#x}"
                if from_buffer and not from_die:
                    # the retain of a held handle transfers before the result that names it
                    sent = self.retained[(ppa, handle)]
                    assert sent, f"{where}: {command} lba {lba} result with handle {handle:#x} " \
                        f"before its retain was sent"
                    answered, pulse = sent.popleft()
                    assert pulse < self.cycle, f"{where}: {command} result in the pulse cycle"
                    self.stats["longest_retain_wait"] = max(self.stats["longest_retain_wait"],
                                                            pulse - answered)
                self.stats["from_buffer" if from_buffer and not from_die else "from_die"] += 1
        command.results[offset] = result
        self.stats["results"] += 1

    # ---- reset -------------------------------------------------------------------------------

    def reset_models(self):
        # everything in flight is dropped together with the design
        self.clear_flight()
        self.resync_reference()
        self.expected_releases.clear()
        self.extra_handles.clear()

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("o_cmd_ready", "o_handle_ready", "o_result_valid", "o_cpl_valid",
                     "o_map_req_valid", "o_write_block_valid", "o_query_valid",
                     "o_die_read_valid", "o_die_status_ready", "o_barrier_req_valid",
                     "o_poison_req_valid", "o_buffer_valid", "o_read_begin_valid",
                     "o_read_end_valid", "o_trim_credit_take", "o_trim_credit_return"):
            assert not getattr(dut, name).value, f"cycle {self.cycle}: {name} high in reset"

    def idle(self):
        return (not self.live and not any(self.errors.values()) and self.offered is None
                and not self.scripted and not self.extra_handles and self.extra_offer is None
                and not any(self.expected_releases.values()) and self.unchanged_due == 0
                and not self.credit_due)

    def leftover_poisons(self):
        return {key: count for key, count in self.poison_seen.items() if count}

    async def run(self, cycles, resets=(), first_cycle_command=None, drain=True, unmounted=()):
        dut = self.dut
        resets = dict(resets)
        reset_left = 0
        drain_limit = 20000
        total = 0
        while True:
            await FallingEdge(dut.i_clk)
            if self.cycle in resets:
                reset_left = resets[self.cycle]
            if reset_left > 0:
                held_in_reset = self.in_reset
                self.in_reset = True
                self.offered = None
                self.drive_reset_values()
                dut.i_rst_n.value = 0
                await ReadOnly()
                self.check_reset_outputs()
                if held_in_reset:
                    for name in STAT_OUTPUTS + ("o_stat_write_block",):
                        assert not getattr(dut, name).value, f"cycle {self.cycle}: {name} in reset"
                self.reset_models()
                reset_left -= 1
                self.cycle += 1
                if reset_left == 0:
                    self.stats["resets"] += 1
                    if first_cycle_command is not None:
                        self.scripted.appendleft(first_cycle_command(self))
                        self.stats["first_cycle_commands"] += 1
                continue
            first_cycle = self.in_reset
            self.in_reset = False
            dut.i_rst_n.value = 1
            self.mounted = self.cycle not in unmounted
            self.drive(allow_commands=self.cycle < cycles)
            await ReadOnly()
            if first_cycle and first_cycle_command is not None:
                assert self.offered is not None and dut.o_cmd_ready.value, \
                    f"cycle {self.cycle}: command in the first cycle after reset not taken"
            self.sample()
            self.cycle += 1
            total += 1
            if self.cycle >= cycles and (not drain or self.idle()):
                break
            assert self.cycle < cycles + drain_limit, \
                f"hang: {len(self.live)} commands still in flight, e.g. {list(self.live.values())[:4]}"
        if drain:
            assert not self.live and not any(self.errors.values()), "commands left over"
            assert not self.leftover_poisons(), f"unexplained poison requests {self.leftover_poisons()}"
            assert self.epoch_reads == [0, 0], f"reads left in their epochs {self.epoch_reads}"
            assert not any(self.expected_releases.values()), "unwanted handles not released"
            assert not self.credit_takes and self.credit == self.knobs.credit_pool, \
                f"trim credits unresolved: takes {list(self.credit_takes)}, held {self.credit}"
            assert self.handles_taken == self.blocks_sent, \
                f"{self.handles_taken} handles taken for {self.blocks_sent} write blocks"
        return self.stats


async def start(dut, seed, num_lbas, knobs=None):
    import cocotb
    from cocotb.clock import Clock

    env = FrontendEnv(dut, num_lbas, knobs or Knobs(), seed)
    env.drive_reset_values()
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    # power-up reset from random state, outputs checked from the first cycle
    await ReadOnly()
    env.check_reset_outputs()
    for _ in range(3):
        await FallingEdge(dut.i_clk)
        await ReadOnly()
        env.check_reset_outputs()
    return env
