from test_top import run_pair


def test_top_goodput():
    run_pair("cocotb_top_goodput")
