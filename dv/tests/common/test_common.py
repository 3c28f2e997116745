from pathlib import Path

import pytest

from dv.common.runner import ROOT, run

HERE = Path(__file__).parent
COMMON_F = ROOT / "rtl" / "thr_common.f"
BUILD_ARGS = ["-j", "2"]


@pytest.mark.parametrize("depth,width", [(3, 8), (16, 32)])
def test_fifo(depth, width):
    run(
        f"common_fifo_d{depth}",
        "thr_fifo",
        "cocotb_fifo",
        filelists=[COMMON_F],
        parameters={"DEPTH": depth, "WIDTH": width},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize("nbytes", [16, 12])
def test_crc32_step(nbytes):
    run(
        f"common_crc_b{nbytes}",
        "thr_crc32_step",
        "cocotb_crc",
        filelists=[COMMON_F],
        parameters={"BYTES": nbytes},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize("data_w", [64, 39, 9, 57, 1])
def test_secded(data_w):
    run(
        f"common_secded_w{data_w}",
        "tb_secded",
        "cocotb_secded",
        filelists=[COMMON_F],
        sources=[HERE / "tb_secded.sv"],
        parameters={"DATA_W": data_w},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize("words,width", [(64, 32), (4096, 72), (1024, 24)])
def test_ram_1p(words, width):
    run(
        f"common_ram_1p_{words}x{width}",
        "thr_ram_1p",
        "cocotb_ram",
        filelists=[COMMON_F],
        parameters={"WORDS": words, "WIDTH": width},
        testcase="ram_1p_random",
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize("words,width", [(64, 32), (512, 16), (2048, 144)])
def test_ram_1r1w(words, width):
    run(
        f"common_ram_1r1w_{words}x{width}",
        "thr_ram_1r1w",
        "cocotb_ram",
        filelists=[COMMON_F],
        parameters={"WORDS": words, "WIDTH": width},
        testcase="ram_1r1w_random",
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


@pytest.mark.parametrize(
    "words,width,two_port", [(64, 64, 0), (32, 100, 1), (512, 72, 1), (1024, 39, 0)]
)
def test_ecc_ram(words, width, two_port):
    run(
        f"common_ecc_ram_{words}x{width}_p{two_port + 1}",
        "tb_ecc_ram",
        "cocotb_ecc_ram",
        filelists=[COMMON_F],
        sources=[HERE / "tb_ecc_ram.sv"],
        parameters={"WORDS": words, "WIDTH": width, "TWO_PORT": two_port},
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )
