import pytest

from dv.common.runner import split_tests
from test_top import HERE, run_pair


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_top_corner.py"))
def test_top_corner(name):
    run_pair("cocotb_top_corner", testcase=name, folder=f"corner_{name}" if name else None)
