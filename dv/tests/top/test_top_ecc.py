import pytest

from test_top import run_pair


ECC_TESTS = ["test_ecc_double_bit_mcast", "test_ecc_double_bit_retx_desc",
             "test_ecc_double_bit_send_ctx", "test_ecc_double_bit_wheel_head",
             "test_ecc_double_bit_wheel_link", "test_ecc_double_bit_rx_ctx",
             "test_ecc_double_bit_tick_req", "test_ecc_double_bit_rob_data",
             "test_ecc_double_bit_rob_link", "test_ecc_double_bit_retx_data_rows",
             "test_ecc_double_bit_send_words", "test_ecc_double_bit_rob_rows",
             "test_ecc_double_bit_rob_free_list", "test_ecc_double_bit_rx_ctx_stream",
             "test_stream_clear_under_traffic"]


@pytest.mark.parametrize("name", ECC_TESTS)
def test_top_ecc(name):
    run_pair("cocotb_top_ecc", testcase=name, folder=f"ecc_{name}")
