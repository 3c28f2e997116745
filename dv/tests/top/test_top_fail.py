import pytest

from test_top import run_pair


FAIL_TESTS = ["test_policer", "test_peer_timeout", "test_stream_failure", "test_late_skip",
              "test_stale_sack_after_reset",
              "test_resync_one_side", "test_resync_own_traffic", "test_resync_lost_ack", "test_resync_lost_conf",
              "test_resync_both_reset", "test_resync_second_reset",
              "test_resync_two_resets_half_up", "test_log_overflow_and_masks", "test_ecc_single_bit",
              "test_ecc_double_bit_retx_data", "test_resync_stale_data",
              "test_resync_software_crossing",
              "test_resync_late_request",
              "test_resync_stale_data_new_epoch", "test_resync_epoch_wrap",
              "test_resync_old_epoch_two_resets", "test_resync_old_epoch_resync_write",
              "test_resync_old_epoch_both_reset"]


@pytest.mark.parametrize("name", FAIL_TESTS)
def test_top_fail(name):
    run_pair("cocotb_top_fail", layout=False, testcase=name, extra_env={"THR_LAYOUT": "0"},
             folder=f"fail_{name}")


SILENT_TESTS = ["test_silent_endpoint_subscribed", "test_silent_endpoint_peer",
                "test_silent_endpoint_never_up"]


@pytest.mark.parametrize("name", SILENT_TESTS)
def test_top_silent(name):
    run_pair("cocotb_top_silent", layout=False, testcase=name, extra_env={"THR_LAYOUT": "0"},
             folder=f"silent_{name}")
