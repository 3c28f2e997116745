from pathlib import Path

from dv.common.runner import ROOT, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"
BUILD_ARGS = ["-j", "2"]


def test_top_model_cases():
    # own build folder, so that it can run beside the other pair tests
    run(
        "top_model_cases_layout",
        "tb_pair",
        "cocotb_top_model_cases",
        sources=[HERE / "tb_pair.sv"],
        filelists=[RTL / "thr_layout.f"],
        defines={"THR_LAYOUT_SIZE": 1},
        extra_env={"THR_LAYOUT": "1"},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )
