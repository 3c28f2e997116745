import pytest

from dv.common.runner import split_tests
from test_top import HERE, run_pair


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_top_model_cases.py"))
def test_top_model_cases(name):
    run_pair("cocotb_top_model_cases", testcase=name, folder=f"model_cases_{name}" if name else None)
