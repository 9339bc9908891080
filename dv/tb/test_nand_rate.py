import pytest

from tb.formats import Ppa
from tb.ideal import CLOCK_HZ, IN_FLIGHT, IdealFtl, load_nand, placement, rate_workload
from tb.model import Geometry
from tb.nand import CAPACITY, CHANNELS, NOMINAL, NandArray

CAPACITY_FLOOR = 4.5e6
GEOMETRY = Geometry.full()


def nand_with(slots):
    nand = NandArray(GEOMETRY.dies, GEOMETRY.planes, GEOMETRY.sbs, GEOMETRY.wls)
    load_nand(nand, slots)
    return nand


def completions(slots, trace, timing):
    ideal = IdealFtl(GEOMETRY, nand_with(slots), slots, timing)
    return ideal.run(trace)


@pytest.fixture(scope="module")
def workload():
    lbas, trace, window = rate_workload(GEOMETRY)
    slots = placement(GEOMETRY, lbas)
    return slots, nand_with(slots), trace, window


# NAND model timing, one die at a time


def test_single_read_takes_array_time_and_one_transfer():
    slots = {7: Ppa(5, 2, 2, 4, 1)}
    assert completions(slots, [7], NOMINAL) == [NOMINAL.read + NOMINAL.transfer]


def test_reads_on_one_plane_run_one_after_another():
    slots = {1: Ppa(3, 1, 2, 0, 0), 2: Ppa(3, 1, 2, 1, 0)}
    assert completions(slots, [1, 2], NOMINAL) == [NOMINAL.read + NOMINAL.transfer, 2 * NOMINAL.read + NOMINAL.transfer]


def test_reads_on_planes_of_one_die_overlap_and_share_the_channel():
    slots = {1: Ppa(3, 0, 2, 0, 0), 2: Ppa(3, 3, 2, 0, 0)}
    assert completions(slots, [1, 2], NOMINAL) == [NOMINAL.read + NOMINAL.transfer, NOMINAL.read + 2 * NOMINAL.transfer]


def test_dies_share_a_channel_only_sixteen_apart():
    shared = {1: Ppa(4, 0, 2, 0, 0), 2: Ppa(4 + CHANNELS, 0, 2, 0, 0)}
    assert completions(shared, [1, 2], NOMINAL) == [NOMINAL.read + NOMINAL.transfer, NOMINAL.read + 2 * NOMINAL.transfer]
    separate = {1: Ppa(4, 0, 2, 0, 0), 2: Ppa(5, 0, 2, 0, 0)}
    assert completions(separate, [1, 2], NOMINAL) == [NOMINAL.read + NOMINAL.transfer] * 2


def test_die_starts_reads_in_arrival_order():
    # the third read's plane is free, but it waits behind the second, whose plane is busy
    slots = {1: Ppa(6, 0, 2, 0, 0), 2: Ppa(6, 0, 2, 1, 0), 3: Ppa(6, 2, 2, 0, 0)}
    done = completions(slots, [1, 2, 3], NOMINAL)
    assert done == [NOMINAL.read + NOMINAL.transfer, 2 * NOMINAL.read + NOMINAL.transfer, 2 * NOMINAL.read + 2 * NOMINAL.transfer]


# the rate workload


def test_placement_fills_one_die_word_line_on_every_die(workload):
    slots, _, trace, _ = workload
    per_plane = {}
    for ppa in slots.values():
        per_plane[(ppa.die, ppa.plane)] = per_plane.get((ppa.die, ppa.plane), 0) + 1
        assert ppa.wl == 0
    assert len(per_plane) == GEOMETRY.dies * GEOMETRY.planes

    # the top position of every die word line is its summary slot
    top = GEOMETRY.planes - 1
    assert all(count == (11 if plane == top else 12) for (_, plane), count in per_plane.items())
    assert set(trace) <= set(slots)


@pytest.mark.parametrize("name, timing", [("nominal", NOMINAL), ("capacity", CAPACITY)])
def test_ideal_rate_within_array_and_channel_bounds(workload, name, timing):
    slots, nand, trace, window = workload
    ideal = IdealFtl(GEOMETRY, nand, slots, timing)
    done = ideal.run(trace)
    rate = window.rate(done)
    print(f"ideal FTL, {name} timings: {rate}")

    planes = GEOMETRY.dies * GEOMETRY.planes
    bound = min(planes / timing.read, CHANNELS / timing.transfer) * CLOCK_HZ
    assert rate.per_second <= bound
    assert all(end - start >= timing.read + timing.transfer for start, end in zip(ideal.issued, done))

    # Little's law over the window, where every one of the reads in flight is kept busy
    latencies = [end - start for start, end in zip(ideal.issued, done)]
    middle = latencies[window.warmup : window.warmup + window.reads]
    expected = IN_FLIGHT / (sum(middle) / len(middle)) * CLOCK_HZ
    assert abs(rate.per_second - expected) < 0.05 * expected


def test_capacity_timing_lifts_the_nand_above_the_floor(workload):
    slots, nand, trace, window = workload
    rate = window.rate(IdealFtl(GEOMETRY, nand, slots, CAPACITY).run(trace))
    print(f"ideal FTL, {CAPACITY.read}-cycle array time: {rate}")
    assert rate.per_second > CAPACITY_FLOOR
