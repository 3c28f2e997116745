import os
from pathlib import Path

from dv.common.runner import RTL, run

HERE = Path(__file__).parent
SOURCES = [RTL / "thr_pkg.sv", RTL / "common" / "thr_fifo.sv"] + [
    RTL / line.strip() for line in (RTL / "ingress" / "thr_ingress.f").read_text().splitlines() if line.strip()
]
BUILD_ARGS = ["-j", "2"]


def test_holdback():
    run(
        "ingress_holdback",
        "tb_ingress_holdback",
        "cocotb_ingress_holdback",
        sources=SOURCES + [HERE / "tb_ingress_holdback.sv"],
        module_dir=HERE,
        build_args=BUILD_ARGS + ["-O3"],
        extra_env={"THR_HOLDBACK_SCALE": os.environ.get("THR_HOLDBACK_SCALE", "1")},
        # one long run, so its code is worth the longer build
        opt_fast="-O2",
    )


def test_ingress():
    run(
        "ingress",
        "tb_ingress",
        "cocotb_ingress",
        sources=SOURCES + [HERE / "tb_ingress.sv"],
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )


def test_knockout():
    run(
        "ingress_knockout",
        "thr_knockout",
        "cocotb_knockout",
        sources=[RTL / "ingress" / "thr_knockout.sv"],
        module_dir=HERE,
        build_args=BUILD_ARGS,
    )
