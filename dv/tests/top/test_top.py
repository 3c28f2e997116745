import os
from pathlib import Path

import pytest

from dv.common.runner import BUILD, ROOT, run, split_tests

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
BUILD_ARGS = ["-j", "4"]
LONG = os.environ.get("THR_LONG") == "1"


def run_pair(module, layout=False, testcase=None, plusargs=(), extra_env=None, folder=None):
    """Run a cocotb module on the pair; every file of one build size shares one build folder."""
    name = "top_pair_layout" if layout else "top_pair_full"
    run(
        name,
        "tb_pair",
        module,
        sources=[HERE / "tb_pair.sv"],
        filelists=[RTL / ("thr_layout.f" if layout else "thr_full.f")],
        defines={"THR_LAYOUT_SIZE": 1} if layout else {},
        testcase=testcase,
        plusargs=plusargs,
        extra_env={"THR_LAYOUT": "1" if layout else "0", **(extra_env or {})},
        module_dir=HERE,
        build_args=BUILD_ARGS,
        test_dir=BUILD / "sim" / name / "runs" / (folder or module),
        # the tests of the top level run far longer than its build, and ran fastest at -O2
        opt_fast="-O2",
    )


# layout size
@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_top_basic.py"))
def test_top_basic_layout(name):
    run_pair("cocotb_top_basic", layout=True, testcase=name,
             folder=f"basic_layout_{name}" if name else None)


def test_top_reset_layout():
    run_pair("cocotb_top_reset", layout=True)


# full size
def test_top_random_init():
    run_pair("cocotb_top_basic", testcase="test_unicast_multicast", folder="random_init",
             plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"])


def test_top_reset():
    run_pair("cocotb_top_reset")


def test_top_full_size():
    run_pair("cocotb_top_full")


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_top_restart.py"))
def test_top_restart(name):
    run_pair("cocotb_top_restart", testcase=name, folder=f"restart_{name}" if name else None)


@pytest.mark.skipif(not LONG, reason="long run, set THR_LONG=1")
def test_top_long():
    run_pair("cocotb_top_long", extra_env={"THR_LONG": "1"})



# rules of the specification checked at the ports
RULES_TESTS = ["test_tick_timeout_lowered", "test_apb_read_across_reset", "test_stale_sack_bitmap",
               "test_empty_map_rate", "test_backlog_bound_held_credits",
               "test_short_resets_mid_traffic", "test_holdback_at_ports",
               "test_holdback_at_ports_high"]


@pytest.mark.parametrize("name", RULES_TESTS)
def test_top_rules(name):
    run_pair("cocotb_top_rules", testcase=name, folder=f"rules_{name}")


@pytest.mark.skipif(not LONG, reason="long run, set THR_LONG=1")
def test_top_rules_long():
    run_pair("cocotb_top_rules", testcase="test_holdback_at_ports", folder="rules_long",
             extra_env={"THR_LONG": "1"})


# acknowledgment latency per receive context and the release under steady traffic
ACK_TESTS = ["test_ack_latency_per_core", "test_ack_latency_heavy", "test_release_steady_load"]


@pytest.mark.parametrize("name", ACK_TESTS)
def test_top_acks(name):
    run_pair("cocotb_top_acks", testcase=name, folder=f"acks_{name}")


def test_top_acks_layout():
    run_pair("cocotb_top_acks", layout=True, testcase="test_ack_latency_per_core_layout",
             folder="acks_layout")


# releases after a peer failure while the reorder buffer is beyond its sizing rule
REJOIN_TESTS = ["test_timeout_release_after_stall", "test_timeout_release_long_stall"]


@pytest.mark.parametrize("name", REJOIN_TESTS)
def test_top_rejoin(name):
    run_pair("cocotb_top_rejoin", testcase=name, folder=f"rejoin_{name}")
