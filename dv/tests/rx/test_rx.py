from pathlib import Path

import pytest

from dv.common.runner import ROOT, run, split_tests

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
BUILD_ARGS = ["-j", "2"]

# the unit's list names its files relative to rtl/
RX_SOURCES = [RTL / line.strip() for line in (RTL / "rx" / "thr_rx.f").read_text().splitlines()
              if line.strip()]


def run_rx(test_module, testcase=None, full=False):
    run(
        "rx_full" if full else "rx_layout",
        "thr_rx",
        test_module,
        sources=[RTL / "thr_pkg.sv", *RX_SOURCES],
        filelists=[RTL / "thr_common.f"],
        defines={} if full else {"THR_LAYOUT_SIZE": 1},
        testcase=testcase,
        extra_env={"THR_RX_SIZE": "full" if full else "layout"},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


def test_rx_parser():
    run_rx("cocotb_rx_parser")


# the due scan at both sizes and the receiver-not-ready scan at the layout size
@pytest.mark.parametrize("entries,group", [(256, 32), (64, 8), (32, 8)])
@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_rx_scan.py"))
def test_rx_scan(name, entries, group):
    run(
        f"rx_scan_{entries}x{group}",
        "thr_rx_scan",
        "cocotb_rx_scan",
        sources=[RTL / "rx" / "thr_rx_scan.sv"],
        filelists=[RTL / "thr_common.f"],
        parameters={"ENTRIES": entries, "GROUP": group},
        testcase=name,
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_rx.py"))
def test_rx_contexts(name):
    run_rx("cocotb_rx", testcase=name)


def test_rx_full_size():
    # records of up to four rows only exist with 32 cores, and a restart walks every core
    run_rx("cocotb_rx", testcase=["rx_tick_close_every_core", "rx_tick_close",
                                  "rx_tick_close_back_to_back", "rx_context_ecc",
                                  "rx_context_ecc_injection", "rx_control_epoch_and_peer_requests",
                                  "rx_stream_skip", "rx_restart", "rx_sack_burst_every_core"],
           full=True)


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_rx_fair.py"))
def test_rx_fairness(name):
    run_rx("cocotb_rx_fair", testcase=name)
