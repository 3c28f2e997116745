from test_top import run_pair


def test_top_perf():
    run_pair("cocotb_top_perf")
