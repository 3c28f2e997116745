from test_top import run_pair


def test_top_model_cases():
    run_pair("cocotb_top_model_cases")
