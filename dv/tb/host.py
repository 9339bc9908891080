import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event

from .formats import (
    BUFFER_MSG,
    BUFFER_RELEASE,
    BUFFER_RETAIN,
    COMPLETION,
    HOST_CMD,
    OP_FLUSH,
    OP_READ,
    OP_TRIM,
    OP_WRITE,
    READ_RESULT,
    STATUS_DUPLICATE_TAG,
    STATUS_LBA_RANGE,
    STATUS_NOT_READY,
    STATUS_OK,
    STATUS_POISONED,
    STATUS_UNCORRECTABLE,
    STATUS_ZERO_LENGTH,
    WRITE_HANDLE,
)

TAGS = 256
OP_NAMES = {OP_READ: "read", OP_WRITE: "write", OP_TRIM: "trim", OP_FLUSH: "flush"}


class HostError(AssertionError):
    pass


@dataclass(eq=False)
class HostCommand:
    op: int
    lba: int
    nlb: int
    cold: bool = False
    tag: int | None = None
    forced_tag: bool = False
    handles: list = field(default_factory=list)
    data_tags: list = field(default_factory=list)
    handles_sent: int = 0
    waited: bool = False
    accepted: int | None = None
    expected_status: int | None = None
    versions: list = field(default_factory=list)
    results: dict = field(default_factory=dict)
    result_cycles: list = field(default_factory=list)
    completed: int | None = None
    status: int | None = None
    flush_token: object = None
    done: Event = field(default_factory=Event)

    def overlaps(self, other):
        return self.lba < other.lba + other.nlb and other.lba < self.lba + self.nlb

    def describe(self):
        return f"{OP_NAMES[self.op]} tag {self.tag} lba {self.lba:#x} nlb {self.nlb}"


class ValidMonitor:
    """Checks that an output holds valid and its payload until the transfer."""

    def __init__(self, name, fail):
        self.name = name
        self.fail = fail
        self.pending = None

    def sample(self, valid, ready, payload):
        if self.pending is not None:
            if not valid:
                self.fail(f"{self.name}: valid dropped before the transfer")
            elif payload != self.pending:
                self.fail(f"{self.name}: payload changed while waiting for ready")
        self.pending = payload if valid and not ready else None

    def reset(self):
        self.pending = None


class NvmeHost:
    """NVMe controller model on the host command, write handle, read result and completion ports."""

    def __init__(self, geometry, model, buffers, rng=None, log=None):
        self.geometry = geometry
        self.model = model
        self.buffers = buffers
        self.rng = rng or random.Random(3)
        self.log = log
        self.queue = deque()
        self.presenting = None
        self.handle_presenting = None
        self.stray_handle = None
        self.stray_tag = None
        self.in_flight = {}
        self.error_pending = {}
        self.freed = {}
        self.handle_order = []
        self.handle_script = deque()
        self.mounted = False
        self.interleave = False
        self.command_probability = 1.0
        self.handle_probability = 1.0
        self.result_probability = 1.0
        self.completion_probability = 1.0
        self.buffer_probability = 1.0
        self.result_ready = 1
        self.cpl_ready = 1
        self.buffer_ready = 1
        self.next_data_tag = 1
        self.cycle = 0
        self.errors = []
        self.completed = []
        self.tally = {"reads": 0, "writes": 0, "trims": 0, "flushes": 0, "read_blocks": 0, "write_blocks": 0}
        self.result_monitor = ValidMonitor("read result port", self.fail)
        self.cpl_monitor = ValidMonitor("completion port", self.fail)
        self.buffer_monitor = ValidMonitor("buffer port", self.fail)
        self.result_listeners = []
        self.completion_listeners = []

    def fail(self, message):
        self.errors.append(message)
        raise HostError(message)

    # submission
    def submit(self, op, lba, nlb, cold=False, tag=None):
        command = HostCommand(op, lba, nlb, cold, tag=tag, forced_tag=tag is not None)
        if op == OP_WRITE:
            for _ in range(nlb):
                data_tag = self.next_data_tag
                self.next_data_tag += 1
                command.data_tags.append(data_tag)
                command.handles.append(self.buffers.alloc_host(data_tag))
        self.queue.append(command)
        return command

    def busy(self):
        return bool(self.queue or self.presenting or self.in_flight or any(self.error_pending.values()) or self.handle_order)

    def free_tag(self):
        used = set(self.in_flight) | {tag for tag, pending in self.error_pending.items() if pending}
        if self.presenting is not None:
            used.add(self.presenting.tag)
        if self.stray_handle is not None:
            used.add(self.stray_tag)
        free = [tag for tag in range(TAGS) if tag not in used]
        return self.rng.choice(free) if free else None

    # command port
    def drive_command(self):
        if self.presenting is None and self.queue and self.rng.random() < self.command_probability:
            command = self.queue[0]
            if not command.forced_tag:
                command.tag = self.free_tag()
                if command.tag is None:
                    return 0, 0
            self.presenting = self.queue.popleft()
        if self.presenting is None:
            return 0, 0
        command = self.presenting
        word = HOST_CMD.pack(op=command.op, tag=command.tag, lba=command.lba & 0xFFFF_FFFF, nlb=command.nlb, cold=int(command.cold))
        return 1, word

    def sample_command(self, ready):
        if self.presenting is None or not ready:
            return
        command = self.presenting
        self.presenting = None
        command.accepted = self.cycle
        expected = self.immediate_status(command)
        if expected is not None:
            command.expected_status = expected
            self.error_pending.setdefault(command.tag, deque()).append(command)
            for handle in command.handles:
                self.buffers.host_release(handle)
            command.handles = []
            return
        if command.op == OP_WRITE:
            # a write that waits on any older command sends its handles after every older write's
            command.waited = any(older.op != OP_FLUSH and older.overlaps(command)
                                 for older in self.in_flight.values())
        self.in_flight[command.tag] = command
        if command.op == OP_WRITE:
            command.versions = self.model.accept_write(command.lba, command.data_tags)
            self.handle_order.append(command)
        elif command.op == OP_TRIM:
            command.versions = self.model.accept_trim(command.lba, command.nlb)
        elif command.op == OP_READ:
            command.versions = self.model.accept_read(command.lba, command.nlb)
        else:
            command.flush_token = self.model.accept_flush(self.cycle)

    def immediate_status(self, command):
        if self.mounted is False:
            return STATUS_NOT_READY
        # a command rejected at once keeps its tag in flight until its completion transfers, and a
        # tag stays in flight in the cycle its completion transfers
        if command.tag in self.in_flight or self.error_pending.get(command.tag) or self.freed.get(command.tag) == self.cycle:
            return STATUS_DUPLICATE_TAG
        if command.op != OP_FLUSH:
            if command.nlb == 0:
                return STATUS_ZERO_LENGTH
            if command.lba + command.nlb > self.geometry.lbas:
                return STATUS_LBA_RANGE
        return None

    # write handle port
    def drive_handle(self):
        if self.handle_presenting is None and self.stray_handle is not None:
            self.handle_presenting = self.stray_handle
        if self.handle_presenting is None and self.handle_script and self.rng.random() < self.handle_probability:
            command = self.handle_script[0]
            if command in self.handle_order:
                self.handle_presenting = (command, command.handles[command.handles_sent])
        if self.handle_presenting is None and self.handle_order and not self.handle_script and self.rng.random() < self.handle_probability:
            candidates = []
            for index, command in enumerate(self.handle_order):
                blocked = index > 0 and command.waited
                if not blocked:
                    candidates.append(command)
                if not self.interleave:
                    break
            if candidates:
                command = self.rng.choice(candidates)
                self.handle_presenting = (command, command.handles[command.handles_sent])
        if self.handle_presenting is None:
            return 0, 0
        command, handle = self.handle_presenting
        tag = command.tag if command is not None else self.stray_tag
        return 1, WRITE_HANDLE.pack(tag=tag, handle=handle)

    def sample_handle(self, ready):
        if self.handle_presenting is None or not ready:
            return
        command, handle = self.handle_presenting
        self.handle_presenting = None
        self.buffers.give_to_block(handle)
        if command is None:
            self.stray_handle = None
            return
        command.handles_sent += 1
        if self.handle_script and self.handle_script[0] is command:
            self.handle_script.popleft()
        if command.handles_sent == command.nlb:
            self.handle_order.remove(command)

    def script_handles(self, commands):
        """Sends one handle of each listed write in this order, ahead of the usual choice."""
        self.handle_script.extend(commands)

    def send_stray_handle(self, tag):
        """A handle whose tag names no write that expects one; the block must release it at once."""
        self.stray_tag = tag
        self.stray_handle = (None, self.buffers.alloc_host(0))

    # read result port
    def drive_result_ready(self):
        self.result_ready = int(self.rng.random() < self.result_probability)
        return self.result_ready

    def sample_result(self, valid, word):
        if not valid and self.result_monitor.pending is None:
            return
        self.result_monitor.sample(valid, self.result_ready, word)
        if not (valid and self.result_ready):
            return
        result = READ_RESULT.unpack(word)
        command = self.in_flight.get(result.tag)
        if command is None or command.op != OP_READ:
            self.fail(f"read result for tag {result.tag}, which has no read in flight{self.rejected_note(result.tag)}")
        if result.offset >= command.nlb or result.offset in command.results:
            self.fail(f"{command.describe()}: result for offset {result.offset} repeated or out of range")
        data_tag = None
        if result.status == STATUS_OK:
            data = self.buffers.result_to_host(result.handle)
            data_tag = data.tag
        version = command.versions[result.offset]
        self.model.check_result(version, result.status, data_tag, f"{command.describe()} offset {result.offset}")
        self.model.settle(command.lba + result.offset, result.status, data_tag)
        command.results[result.offset] = (result.status, data_tag)
        command.result_cycles.append(self.cycle)
        if result.status == STATUS_OK:
            self.buffers.host_release(result.handle)
        for listener in self.result_listeners:
            listener(command, result, self.cycle)

    # completion port
    def drive_cpl_ready(self):
        self.cpl_ready = int(self.rng.random() < self.completion_probability)
        return self.cpl_ready

    def sample_completion(self, valid, word):
        if not valid and self.cpl_monitor.pending is None:
            return
        self.cpl_monitor.sample(valid, self.cpl_ready, word)
        if not (valid and self.cpl_ready):
            return
        completion = COMPLETION.unpack(word)
        pending = self.error_pending.get(completion.tag, ())
        rejected = next((command for command in pending if command.expected_status == completion.status), None)
        if rejected is not None:
            pending.remove(rejected)
            self.finish(rejected, completion.status)
            return
        command = self.in_flight.get(completion.tag)
        if command is None:
            self.fail(
                f"completion for tag {completion.tag} with status {completion.status}, which is not in flight"
                f"{self.rejected_note(completion.tag)}"
            )
        expected = STATUS_OK
        if command.op == OP_READ:
            if len(command.results) != command.nlb:
                self.fail(f"{command.describe()}: completion after {len(command.results)} of {command.nlb} results")
            statuses = {status for status, _ in command.results.values()}
            if STATUS_UNCORRECTABLE in statuses:
                expected = STATUS_UNCORRECTABLE
            elif STATUS_POISONED in statuses:
                expected = STATUS_POISONED
        elif command.op == OP_WRITE and command.handles_sent != command.nlb:
            self.fail(f"{command.describe()}: completion after {command.handles_sent} of {command.nlb} handles")
        if completion.status != expected:
            self.fail(f"{command.describe()}: completion status {completion.status}, expected {expected}")
        del self.in_flight[completion.tag]
        if command.op in (OP_WRITE, OP_TRIM):
            self.model.complete(command.versions, self.cycle)
        elif command.op == OP_FLUSH:
            self.model.flush_done(command.flush_token)
        self.finish(command, completion.status)

    def rejected_note(self, tag):
        pending = self.error_pending.get(tag)
        if not pending:
            return ""
        return " (its commands await the completions " + ", ".join(str(command.expected_status) for command in pending) + ")"

    def finish(self, command, status):
        self.freed[command.tag] = self.cycle
        command.completed = self.cycle
        command.status = status
        if status not in (STATUS_NOT_READY, STATUS_DUPLICATE_TAG, STATUS_ZERO_LENGTH, STATUS_LBA_RANGE):
            key = {OP_READ: "reads", OP_WRITE: "writes", OP_TRIM: "trims", OP_FLUSH: "flushes"}[command.op]
            self.tally[key] += 1
            if command.op == OP_READ:
                self.tally["read_blocks"] += command.nlb
            if command.op == OP_WRITE:
                self.tally["write_blocks"] += command.nlb
        self.completed.append(command)
        command.done.set()
        for listener in self.completion_listeners:
            listener(command, self.cycle)

    # buffer port
    def drive_buffer_ready(self):
        self.buffer_ready = int(self.rng.random() < self.buffer_probability)
        return self.buffer_ready

    def sample_buffer(self, valid, word):
        if not valid and self.buffer_monitor.pending is None:
            return
        self.buffer_monitor.sample(valid, self.buffer_ready, word)
        if not (valid and self.buffer_ready):
            return
        message = BUFFER_MSG.unpack(word)
        if message.op == BUFFER_RETAIN:
            self.buffers.retain(message.handle)
        elif message.op == BUFFER_RELEASE:
            self.buffers.release(message.handle)

    # reset
    def reset(self):
        """Commands in flight are dropped without completion; unsent handles go back to the host's pool."""
        for command in list(self.in_flight.values()):
            for handle in command.handles[command.handles_sent :]:
                if self.handle_presenting is not None and self.handle_presenting[1] == handle:
                    continue
                self.buffers.host_release(handle)
        if self.handle_presenting is not None and self.handle_presenting[0] is not None:
            command, handle = self.handle_presenting
            self.stray_tag = command.tag
            self.stray_handle = (None, handle)
            self.handle_presenting = None
        self.in_flight.clear()
        self.error_pending.clear()
        self.freed.clear()
        self.handle_order.clear()
        self.handle_script.clear()
        self.mounted = False
        for monitor in (self.result_monitor, self.cpl_monitor, self.buffer_monitor):
            monitor.reset()
