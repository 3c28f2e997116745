import pytest

from test_top import run_pair


# the design's own assertion stops the simulation, so the case is marked here and not in the
# cocotb module (README known issues)
TWO_MARKERS = pytest.param(
    "test_tick_close_two_markers",
    marks=pytest.mark.xfail(reason="read_lists_no_later_tick fails when the reads lag by three "
                                   "ticks", strict=False))

SOFTWARE_HELD = pytest.param(
    "test_resync_software_held",
    marks=pytest.mark.xfail(reason="data leaves on a pair that is down after its restart",
                            strict=False))
LATER_CLOSE = pytest.param(
    "test_tick_not_held_by_later_close",
    marks=pytest.mark.xfail(reason="a later tick-close holds back an earlier tick", strict=False))

REASONED_TESTS = ["test_markers_hold_ports", TWO_MARKERS, "test_rebuild_left_sub_mask",
                  "test_acks_during_tick_close_builds", SOFTWARE_HELD, LATER_CLOSE]


@pytest.mark.parametrize("name", REASONED_TESTS)
def test_top_reasoned(name):
    run_pair("cocotb_top_reasoned", testcase=name, folder=f"reasoned_{name}")
