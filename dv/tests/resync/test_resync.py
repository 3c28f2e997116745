import re
import xml.etree.ElementTree as ET
from pathlib import Path

from dv.common.runner import BUILD, ROOT, SIM, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"


def test_resync():
    lines = (RTL / "resync" / "thr_resync.f").read_text().split()
    run(
        "resync_unit",
        "tb_resync",
        "cocotb_resync",
        sources=[RTL / "thr_pkg.sv"] + [RTL / line for line in lines] + [HERE / "tb_resync.sv"],
        module_dir=HERE,
        build_args=["-j", "2"],
    )
    # the team simulator's hook checks its own results file
    if SIM != "verilator":
        return
    # a module that fails to import leaves an empty result, which must not pass
    declared = len(re.findall(r"^@cocotb\.test\(", (HERE / "cocotb_resync.py").read_text(), re.M))
    results = ET.parse(BUILD / "sim" / "resync_unit" / "test_resync.result.xml")
    cases = results.getroot().findall(".//testcase")
    assert len(cases) == declared, f"{len(cases)} of {declared} test cases ran"
    failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    assert not failed, f"{len(failed)} test cases failed"
