from test_top import run_pair


def test_top_corner():
    run_pair("cocotb_top_corner")
