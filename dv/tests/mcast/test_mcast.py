from pathlib import Path

from dv.common.runner import ROOT, read_filelist, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"


def unit_sources(filelist):
    """A unit list names files relative to rtl/."""
    lines = [line.strip() for line in filelist.read_text().splitlines() if line.strip()]
    return [RTL / line for line in lines]


def test_mcast():
    common, _, _ = read_filelist(RTL / "thr_common.f")
    run(
        "mcast",
        "thr_mcast",
        "cocotb_mcast",
        sources=[RTL / "thr_pkg.sv", *common, *unit_sources(RTL / "mcast" / "thr_mcast.f")],
        module_dir=HERE,
        build_args=["-j", "2"],
    )
