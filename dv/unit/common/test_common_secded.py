import itertools
import random
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

from tb.runner import run_unit

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS

# Hsiao code: data bit j takes the j-th weight-3 column in increasing order,
# check bit r the weight-1 column 1 << r.
DATA_COLUMNS = [value for value in range(1 << CHECK_BITS) if bin(value).count("1") == 3][:DATA_BITS]
CODE_COLUMNS = DATA_COLUMNS + [1 << row for row in range(CHECK_BITS)]


def encode(data):
    check = 0
    for bit in range(DATA_BITS):
        if (data >> bit) & 1:
            check ^= DATA_COLUMNS[bit]
    return (check << DATA_BITS) | data


def syndrome_of(flipped_positions):
    syndrome = 0
    for position in flipped_positions:
        syndrome ^= CODE_COLUMNS[position]
    return syndrome


def data_words():
    rng = random.Random(0x5EC0DED)
    words = [0, 0xFFFFFFFF, 0xAAAAAAAA, 0x55555555]
    words += [1 << bit for bit in range(DATA_BITS)]
    words += [0xFFFFFFFF ^ (1 << bit) for bit in range(DATA_BITS)]
    words += [rng.getrandbits(DATA_BITS) for _ in range(16)]
    return words


async def apply(dut, data, flip):
    dut.i_data.value = data
    dut.i_flip.value = flip
    await Timer(1, unit="ns")


def mask_of(positions):
    mask = 0
    for position in positions:
        mask |= 1 << position
    return mask


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def clean_words(dut):
    for data in data_words():
        await apply(dut, data, 0)
        assert int(dut.o_code.value) == encode(data), f"code of {data:#010x}"
        assert int(dut.o_data.value) == data
        assert int(dut.o_syndrome.value) == 0
        assert not dut.o_single.value and not dut.o_double.value, f"error flagged on {data:#010x}"


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def every_single_error(dut):
    checked = 0
    for data in data_words():
        for position in range(CODE_BITS):
            await apply(dut, data, 1 << position)
            where = f"data {data:#010x} bit {position}"
            assert int(dut.o_syndrome.value) == syndrome_of([position]), where
            assert int(dut.o_data.value) == data, where
            assert dut.o_single.value == 1, where
            assert dut.o_double.value == 0, where
            checked += 1
    assert checked == len(data_words()) * CODE_BITS


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def every_double_error(dut):
    pairs = list(itertools.combinations(range(CODE_BITS), 2))
    assert len(pairs) == 741
    for data in data_words():
        for pair in pairs:
            await apply(dut, data, mask_of(pair))
            where = f"data {data:#010x} bits {pair}"
            assert int(dut.o_syndrome.value) == syndrome_of(pair), where
            assert dut.o_double.value == 1, where
            assert dut.o_single.value == 0, where


def test_secded():
    here = Path(__file__).resolve().parent
    run_unit(
        top="tb_dcf_secded",
        test_module="test_common_secded",
        build_name="unit_common/secded",
        extra=[here / "tb_dcf_secded.sv"],
    )
