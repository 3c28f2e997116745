import pytest

from test_top import run_pair


REASONED_TESTS = ["test_markers_hold_ports", "test_tick_close_two_markers",
                  "test_rebuild_left_sub_mask", "test_acks_during_tick_close_builds",
                  "test_resync_software_held", "test_tick_not_held_by_later_close"]


@pytest.mark.parametrize("name", REASONED_TESTS)
def test_top_reasoned(name):
    run_pair("cocotb_top_reasoned", testcase=name, folder=f"reasoned_{name}")
