from pathlib import Path

import pytest

from dv.common.runner import ROOT, run, split_tests

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
BUILD_ARGS = ["-j", "2"]


def unit_sources(listing):
    """Files of a unit list, whose paths are relative to rtl/."""
    return [RTL / line.strip() for line in (RTL / listing).read_text().splitlines() if line.strip()]


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_rxpath.py"))
def test_rxpath(name):
    run(
        "rxpath_layout",
        "tb_rxpath",
        "cocotb_rxpath",
        sources=[RTL / "thr_pkg.sv", *unit_sources("rx/thr_rx.f"),
                 *unit_sources("reorder/thr_reorder.f"), HERE / "tb_rxpath.sv"],
        filelists=[RTL / "thr_common.f"],
        defines={"THR_LAYOUT_SIZE": 1},
        testcase=name,
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )
