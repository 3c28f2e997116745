from test_top import run_pair


def test_top_basic():
    run_pair("cocotb_top_basic")
