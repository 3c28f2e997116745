from pathlib import Path

from dv.common.runner import ROOT, read_filelist, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"


def unit_sources(filelist):
    """A unit list names files relative to rtl/."""
    lines = [line.strip() for line in filelist.read_text().splitlines() if line.strip()]
    return [RTL / line for line in lines]


def test_assembler():
    common, _, _ = read_filelist(RTL / "thr_common.f")
    run(
        "assembler",
        "thr_assembler",
        "cocotb_assembler",
        sources=[RTL / "thr_pkg.sv", *common, RTL / "mcast" / "thr_lane_fifo.sv",
                 *unit_sources(RTL / "assembler" / "thr_assembler.f")],
        module_dir=HERE,
        build_args=["-j", "2"],
    )
