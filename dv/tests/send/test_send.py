from pathlib import Path

from dv.common.runner import RTL, read_filelist, run

HERE = Path(__file__).parent


def test_send():
    send_sources, _, _ = read_filelist(RTL / "send" / "thr_send.f")
    run(
        "send",
        "thr_send",
        "cocotb_send",
        filelists=[RTL / "thr_common.f"],
        sources=[RTL / "thr_pkg.sv", *send_sources],
        module_dir=HERE,
        build_args=["-j", "2"],
    )


def test_send_ctx_cases():
    send_sources, _, _ = read_filelist(RTL / "send" / "thr_send.f")
    run(
        "send",
        "thr_send",
        "cocotb_send_ctx_cases",
        filelists=[RTL / "thr_common.f"],
        sources=[RTL / "thr_pkg.sv", *send_sources],
        module_dir=HERE,
        build_args=["-j", "2"],
    )
