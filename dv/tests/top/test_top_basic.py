import pytest

from dv.common.runner import split_tests
from test_top import HERE, run_pair


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_top_basic.py"))
def test_top_basic(name):
    run_pair("cocotb_top_basic", testcase=name, folder=f"basic_{name}" if name else None)
