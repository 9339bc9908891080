from collections import deque
from dataclasses import dataclass, field

HANDLES = 1 << 16


class BufferError(AssertionError):
    pass


@dataclass(frozen=True)
class SlotData:
    """Content of a 4 KiB buffer or NAND slot: a host data tag or raw bytes."""

    tag: int | None = None
    payload: bytes | None = None

    def as_bytes(self):
        if self.payload is not None:
            return self.payload
        return tag_bytes(self.tag)


def tag_bytes(tag):
    return (tag & ((1 << 64) - 1)).to_bytes(8, "little") * 512


@dataclass
class Buffer:
    handle: int
    data: SlotData
    generation: int
    host_refs: int = 0
    block_refs: int = 0
    channel_refs: int = 0
    history: list = field(default_factory=list)
    from_die: bool = False
    retains: int = 0
    results: int = 0

    @property
    def refs(self):
        return self.host_refs + self.block_refs + self.channel_refs


class BufferManager:
    """Reference counts of every buffer, split by holder: NVMe controller, block, channel controller."""

    def __init__(self, log=None, handles=HANDLES):
        self.log = log
        self.live = {}
        self.free = deque(range(1, handles))
        self.generation = 0
        self.errors = []
        self.released = 0
        self.retained = 0

    def fail(self, message):
        self.errors.append(message)
        raise BufferError(message)

    def _alloc(self, data):
        if not self.free:
            self.fail("buffer manager ran out of handles")
        handle = self.free.popleft()
        self.generation += 1
        buffer = Buffer(handle, data, self.generation)
        self.live[handle] = buffer
        return buffer

    def _drop_if_free(self, buffer):
        if buffer.refs == 0:
            del self.live[buffer.handle]
            self.free.append(buffer.handle)

    def _get(self, handle, action):
        buffer = self.live.get(handle)
        if buffer is None:
            self.fail(f"{action} of handle {handle:#06x}, which is not allocated")
        return buffer

    # host side
    def alloc_host(self, tag):
        buffer = self._alloc(SlotData(tag=tag))
        buffer.host_refs = 1
        return buffer.handle

    def give_to_block(self, handle):
        buffer = self._get(handle, "write handle transfer")
        if buffer.host_refs == 0:
            self.fail(f"host gave handle {handle:#06x} without holding it")
        buffer.host_refs -= 1
        buffer.block_refs += 1

    def host_release(self, handle):
        buffer = self._get(handle, "host release")
        if buffer.host_refs == 0:
            self.fail(f"host released handle {handle:#06x} without holding it")
        buffer.host_refs -= 1
        self._drop_if_free(buffer)

    # channel controller side
    def alloc_channel(self, data):
        buffer = self._alloc(data)
        buffer.from_die = True
        buffer.channel_refs = 1
        return buffer.handle

    def channel_to_block(self, handle):
        buffer = self._get(handle, "read status transfer")
        buffer.channel_refs -= 1
        buffer.block_refs += 1

    def channel_drop(self, handle):
        buffer = self._get(handle, "discarded read status")
        buffer.channel_refs -= 1
        self._drop_if_free(buffer)

    def fetch(self, handle):
        buffer = self.live.get(handle)
        if buffer is None:
            self.fail(f"use after free: a program fetched handle {handle:#06x}, which is not allocated")
        if buffer.block_refs == 0:
            self.fail(f"use after free: a program fetched handle {handle:#06x}, which the block does not hold")
        return buffer.data

    # buffer port
    def retain(self, handle):
        buffer = self._get(handle, "retain")
        if buffer.block_refs == 0:
            self.fail(f"retain of handle {handle:#06x}, which the block does not hold")
        buffer.block_refs += 1
        buffer.retains += 1
        self.retained += 1

    def release(self, handle):
        buffer = self.live.get(handle)
        if buffer is None:
            self.fail(f"release of handle {handle:#06x}, which is not allocated (double release or unknown)")
        if buffer.block_refs == 0:
            self.fail(f"release of handle {handle:#06x}, which the block does not hold")
        buffer.block_refs -= 1
        self.released += 1
        self._drop_if_free(buffer)

    # read result hands one reference to the host
    def result_to_host(self, handle):
        buffer = self._get(handle, "read result")
        if buffer.block_refs == 0:
            self.fail(f"read result names handle {handle:#06x}, which the block does not hold")
        if not buffer.from_die and buffer.retains <= buffer.results:
            self.fail(f"read result names write handle {handle:#06x} before a retain for it has transferred")
        buffer.results += 1
        buffer.block_refs -= 1
        buffer.host_refs += 1
        return buffer.data

    def data(self, handle):
        return self._get(handle, "data access").data

    def block_held(self):
        return {handle: buffer.block_refs for handle, buffer in self.live.items() if buffer.block_refs}

    def forfeit(self):
        """Reset: the block's references return to the buffer manager without releases."""
        for buffer in list(self.live.values()):
            buffer.block_refs = 0
            self._drop_if_free(buffer)

    def power_cut(self):
        self.live.clear()
        self.free = deque(range(1, HANDLES))
