from pathlib import Path

import pytest

from dv.common.runner import ROOT, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
BUILD_ARGS = ["-j", "2"]

# the unit's list names its files relative to rtl/
RX_SOURCES = [RTL / line.strip() for line in (RTL / "rx" / "thr_rx.f").read_text().splitlines()
              if line.strip()]


def run_rx(test_module, testcase=None):
    run(
        "rx_layout",
        "thr_rx",
        test_module,
        sources=[RTL / "thr_pkg.sv", *RX_SOURCES],
        filelists=[RTL / "thr_common.f"],
        defines={"THR_LAYOUT_SIZE": 1},
        testcase=testcase,
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


def test_rx_parser():
    run_rx("cocotb_rx_parser")



def test_rx_contexts():
    run_rx("cocotb_rx")
