from pathlib import Path

import pytest

from dv.common.runner import ROOT, run, split_tests

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
COMMON_F = RTL / "thr_common.f"
BUILD_ARGS = ["-j", "2"]


def reorder_sources():
    """The package and the unit's own list, whose paths are relative to rtl/."""
    lines = (RTL / "reorder" / "thr_reorder.f").read_text().split()
    return [RTL / "thr_pkg.sv"] + [RTL / line for line in lines]


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_reorder.py"))
def test_reorder(name):
    run(
        "reorder",
        "tb_reorder",
        "cocotb_reorder",
        sources=reorder_sources() + [HERE / "tb_reorder.sv"],
        filelists=[COMMON_F],
        testcase=name,
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )
