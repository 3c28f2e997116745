from pathlib import Path

from dv.common.runner import RTL, run

HERE = Path(__file__).parent
SEND = RTL / "send"


def test_timer_wheel():
    run(
        "timer_wheel",
        "thr_timer_wheel",
        "cocotb_timer_wheel",
        filelists=[RTL / "thr_common.f"],
        sources=[RTL / "thr_pkg.sv", SEND / "thr_send_pkg.sv", SEND / "thr_timer_wheel.sv"],
        parameters={"STREAMS": 64},
        module_dir=HERE,
        build_args=["-j", "2"],
    )
