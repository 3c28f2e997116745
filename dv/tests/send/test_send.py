from pathlib import Path

import pytest

from dv.common.runner import RTL, read_filelist, run, split_tests

HERE = Path(__file__).parent


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_send.py"))
def test_send(name):
    send_sources, _, _ = read_filelist(RTL / "send" / "thr_send.f")
    run(
        "send",
        "thr_send",
        "cocotb_send",
        filelists=[RTL / "thr_common.f"],
        sources=[RTL / "thr_pkg.sv", *send_sources],
        testcase=name,
        module_dir=HERE,
        build_args=["-j", "2"],
    )


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_send_ctx_cases.py"))
def test_send_ctx_cases(name):
    send_sources, _, _ = read_filelist(RTL / "send" / "thr_send.f")
    run(
        "send",
        "thr_send",
        "cocotb_send_ctx_cases",
        filelists=[RTL / "thr_common.f"],
        sources=[RTL / "thr_pkg.sv", *send_sources],
        testcase=name,
        module_dir=HERE,
        build_args=["-j", "2"],
    )
