"""Utilisation of every handshake in both instances of the pair, layout-size build.

Run from the repository root: python3 -m dv.perf.run [testcase]
"""
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from dv.common.runner import ROOT, run

HERE = Path(__file__).parent
NAME = "perf_pair_layout"


def main():
    sys.path[:0] = [str(ROOT), str(HERE)]
    report = run(NAME, "tb_pair", "cocotb_perf_probe",
        sources=[ROOT / "dv/tests/top/tb_pair.sv", HERE / "thr_perf_mon.sv", HERE / "thr_perf_bind.sv"],
        filelists=[ROOT / "rtl/thr_layout.f"], defines={"THR_LAYOUT_SIZE": 1},
        testcase=sys.argv[1] if len(sys.argv) > 1 else None,
        extra_env={"THR_LAYOUT": "1"}, module_dir=HERE, build_args=["-j", "4"])
    results = ElementTree.parse(report).getroot()
    failed = [c.get("name") for c in results.iter("testcase")
              if c.find("failure") is not None or c.find("error") is not None]
    if failed:
        sys.exit(f"failed: {', '.join(failed)}")


if __name__ == "__main__":
    main()
