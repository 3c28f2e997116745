import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

from dv.common.runner import ROOT, SIM, run, split_tests

HERE = Path(__file__).parent
RTL = ROOT / "rtl"


@pytest.mark.parametrize("name", split_tests(HERE / "cocotb_resync.py"))
def test_resync(name):
    lines = (RTL / "resync" / "thr_resync.f").read_text().split()
    results = run(
        "resync_unit",
        "tb_resync",
        "cocotb_resync",
        sources=[RTL / "thr_pkg.sv"] + [RTL / line for line in lines] + [HERE / "tb_resync.sv"],
        testcase=name,
        module_dir=HERE,
        build_args=["-j", "2"],
    )
    # the team simulator's hook checks its own results file
    if SIM != "verilator":
        return
    cases = ET.parse(results).getroot().findall(".//testcase")
    assert len(cases) == 1, f"{len(cases)} test cases ran for {name}"
    failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    assert not failed, f"{len(failed)} test cases failed"
