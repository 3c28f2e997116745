from test_top import run_pair


def test_top_recovery():
    run_pair("cocotb_top_recovery")
