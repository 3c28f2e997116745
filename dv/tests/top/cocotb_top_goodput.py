import cocotb

from goodput import SHORT_WINDOW, assert_goodput, goodput_run


@cocotb.test()
async def test_goodput_lossy_short(dut):
    _, rows, _ = await goodput_run(dut, "lossy_short", 53, SHORT_WINDOW, lossy=True,
                                   title="goodput, 540-cycle round trip, one flit in 1,000 corrupted")
    assert_goodput(rows)
