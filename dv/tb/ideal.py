import random
from dataclasses import dataclass

from .buffers import BufferManager, SlotData
from .formats import DIE_OK, DIE_READ, UNIT_FRONTEND, position_ppa
from .model import WriteAmplificationRun
from .nand import ChannelControllers, DieCommand

CLOCK_HZ = 1e9 / 3
IN_FLIGHT = 256
TRACE_READS = 2_048
LBA_SEED = 1
TRACE_SEED = 2


@dataclass(frozen=True)
class Rate:
    reads: int
    cycles: int

    @property
    def per_second(self):
        return self.reads * CLOCK_HZ / self.cycles

    def __str__(self):
        return f"{self.per_second / 1e6:.2f} M reads/s ({self.reads} reads in {self.cycles} cycles)"


@dataclass(frozen=True)
class Window:
    """Completions counted after a warm-up, ending well before the trace runs dry."""

    warmup: int
    reads: int

    def rate(self, completion_cycles):
        cycles = sorted(completion_cycles)
        if len(cycles) < self.warmup + self.reads + 1:
            raise AssertionError(f"{len(cycles)} completions, the window needs {self.warmup + self.reads + 1}")
        start = cycles[self.warmup]
        end = cycles[self.warmup + self.reads]
        return Rate(self.reads, end - start)


def placement(geometry, lbas):
    """Slot of each LBA after one write of each in this order on a fresh drive, by the model's allocation rules."""
    run = WriteAmplificationRun(geometry)
    for lba in lbas:
        run.write(lba)
    slots = {}
    for lba in lbas:
        sb, dwl_index, position = run.mapping[lba]
        wl, die = divmod(dwl_index, geometry.dies)
        slots[lba] = position_ppa(die, sb, wl, position)
    return slots


def scattered_lbas(geometry, count, seed):
    return random.Random(seed).sample(range(geometry.lbas), count)


def read_trace(lbas, count, seed):
    rng = random.Random(seed)
    return [rng.choice(lbas) for _ in range(count)]


def rate_workload(geometry):
    """The mapped LBAs, one full die word line of data per die scattered over the LBA range, the read trace and its window."""
    lbas = scattered_lbas(geometry, geometry.dies * (12 * geometry.planes - 1), LBA_SEED)
    trace = read_trace(lbas, TRACE_READS, TRACE_SEED)
    return lbas, trace, Window(warmup=512, reads=1_024)


def load_nand(nand, slots):
    """Stores each LBA's data at its slot, as the writes would have left it."""
    for sequence, (lba, ppa) in enumerate(slots.items(), start=1):
        nand.store(ppa, SlotData(tag=sequence), lba, sequence)


class IdealFtl:
    """Issues each read to its die in the cycle it arrives and takes each status in the cycle it is posted."""

    def __init__(self, geometry, nand, slots, timing, in_flight=IN_FLIGHT):
        self.channels = ChannelControllers(geometry, nand, BufferManager(), None, timing)
        self.slots = slots
        self.in_flight = in_flight
        self.traced = {}
        self.issued = []

    def issue(self, index, lba, cycle):
        ppa = self.slots[lba]
        header = {
            "kind": DIE_READ,
            "die": ppa.die,
            "unit": UNIT_FRONTEND,
            "index": index & 0x1FFF,
            "priority_read": 1,
            "to_dram": 0,
            "planes": 1 << ppa.plane,
            "block": ppa.block,
            "page": ppa.page,
            "slots": 1 << ppa.slot,
            "dram_addr": 0,
            "reserved": 0,
        }
        command = DieCommand(header, cycle, self.channels.epoch)
        self.traced[id(command)] = index
        self.issued.append(cycle)
        self.channels.cycle = cycle
        self.channels.enqueue(command)

    def run(self, trace):
        """Returns the completion cycle of every read of the trace."""
        channels = self.channels
        completions = [None] * len(trace)
        following = min(self.in_flight, len(trace))
        for index in range(following):
            self.issue(index, trace[index], 0)

        while channels.events:
            channels.advance(channels.events[0][0])
            statuses, channels.statuses = channels.statuses, []
            for status in statuses:
                command = status.command
                index = self.traced.pop(id(command))
                fields = status.fields
                if fields["result"] != DIE_OK or fields["oob_lba"] != trace[index]:
                    raise AssertionError(f"ideal read {index} of LBA {trace[index]:#x} gave result {fields['result']}, out-of-band LBA {fields['oob_lba']:#x}")
                command.status_pending -= 1
                channels.die_state[command.die].statuses -= 1
                channels.buffers.channel_drop(fields["handle"])
                completions[index] = channels.cycle
                if following < len(trace):
                    self.issue(following, trace[following], channels.cycle)
                    following += 1

        if None in completions:
            raise AssertionError(f"ideal run ended with read {completions.index(None)} not completed")
        return completions
