import random

import cocotb
from cocotb.triggers import Timer

# minimum SECDED check bits per data width (Hsiao), with 57 data bits raised to 8
CHECK_W = {64: 8, 57: 8, 56: 7, 39: 7, 26: 6, 12: 6, 11: 5, 9: 5, 4: 4, 1: 3}


async def encode(dut, data):
    dut.enc_data_i.value = data
    await Timer(1, "ns")
    return int(dut.enc_code_o.value)


async def decode(dut, code):
    dut.dec_code_i.value = code
    await Timer(1, "ns")
    return int(dut.dec_data_o.value), int(dut.dec_err_cor_o.value), int(dut.dec_err_unc_o.value)


@cocotb.test()
async def secded_single_and_double(dut):
    data_w = len(dut.enc_data_i)
    code_w = len(dut.enc_code_o)
    assert code_w - data_w == CHECK_W[data_w], f"check width {code_w - data_w}"
    rng = random.Random(7 + data_w)
    mask = (1 << data_w) - 1

    assert await encode(dut, 0) == 0, "zero data must encode to a zero code word"
    assert await decode(dut, 0) == (0, 0, 0)

    words = [0, mask] + [rng.getrandbits(data_w) for _ in range(6)]
    for data in words:
        code = await encode(dut, data)
        assert code & mask == data, "data bits are stored in place"
        assert await decode(dut, code) == (data, 0, 0)

        for i in range(code_w):
            got = await decode(dut, code ^ (1 << i))
            assert got == (data, 1, 0), f"single error at bit {i}: {got}"

    # every double error on a few words, one pair set on the rest
    for data in words[:3]:
        code = await encode(dut, data)
        for i in range(code_w):
            for j in range(i + 1, code_w):
                _, cor, unc = await decode(dut, code ^ (1 << i) ^ (1 << j))
                assert (cor, unc) == (0, 1), f"double error at bits {i},{j}"
    for data in words[3:]:
        code = await encode(dut, data)
        for _ in range(200):
            i, j = rng.sample(range(code_w), 2)
            _, cor, unc = await decode(dut, code ^ (1 << i) ^ (1 << j))
            assert (cor, unc) == (0, 1), f"double error at bits {i},{j}"


@cocotb.test()
async def secded_linear(dut):
    data_w = len(dut.enc_data_i)
    rng = random.Random(11 + data_w)
    for _ in range(200):
        a = rng.getrandbits(data_w)
        b = rng.getrandbits(data_w)
        assert await encode(dut, a ^ b) == (await encode(dut, a)) ^ (await encode(dut, b))
