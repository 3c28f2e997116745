import random
import zlib

import cocotb
from cocotb.triggers import Timer


async def step(dut, crc, chunk):
    dut.crc_i.value = crc
    dut.data_i.value = int.from_bytes(chunk, "little")
    await Timer(1, "ns")
    return int(dut.crc_o.value)


@cocotb.test()
async def crc_single_blocks(dut):
    nbytes = len(dut.data_i) // 8
    rng = random.Random(3 + nbytes)
    blocks = [bytes(nbytes), b"\xff" * nbytes] + [rng.randbytes(nbytes) for _ in range(300)]
    for block in blocks:
        got = await step(dut, 0xFFFFFFFF, block)
        assert got ^ 0xFFFFFFFF == zlib.crc32(block), block.hex()


@cocotb.test()
async def crc_chained(dut):
    nbytes = len(dut.data_i) // 8
    rng = random.Random(5 + nbytes)
    for _ in range(50):
        message = rng.randbytes(nbytes * rng.randint(1, 9))
        crc = 0xFFFFFFFF
        for offset in range(0, len(message), nbytes):
            crc = await step(dut, crc, message[offset : offset + nbytes])
        assert crc ^ 0xFFFFFFFF == zlib.crc32(message)


@cocotb.test()
async def crc_arbitrary_seed(dut):
    nbytes = len(dut.data_i) // 8
    rng = random.Random(9 + nbytes)
    for _ in range(100):
        head = rng.randbytes(rng.randint(1, 40))
        block = rng.randbytes(nbytes)
        seed = zlib.crc32(head) ^ 0xFFFFFFFF
        got = await step(dut, seed, block)
        assert got ^ 0xFFFFFFFF == zlib.crc32(head + block)
