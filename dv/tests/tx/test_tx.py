import re
import xml.etree.ElementTree as ET
from pathlib import Path

from dv.common.runner import BUILD, ROOT, SIM, run

HERE = Path(__file__).parent
RTL = ROOT / "rtl"


def tx_sources():
    """thr_tx.f lists its files relative to rtl/."""
    lines = (RTL / "tx" / "thr_tx.f").read_text().split()
    return [RTL / "thr_pkg.sv", RTL / "common" / "thr_fifo.sv",
            RTL / "common" / "thr_crc32_step.sv"] + [RTL / line for line in lines]


def test_tx():
    run(
        "tx_unit",
        "thr_tx",
        "cocotb_tx",
        sources=tx_sources(),
        module_dir=HERE,
        build_args=["-j", "2"],
    )
    # the team simulator's hook checks its own results file
    if SIM != "verilator":
        return
    # a module that fails to import leaves an empty result, which must not pass
    declared = len(re.findall(r"^@cocotb\.test\(", (HERE / "cocotb_tx.py").read_text(), re.M))
    results = ET.parse(BUILD / "sim" / "tx_unit" / "test_tx.result.xml")
    cases = results.getroot().findall(".//testcase")
    assert len(cases) == declared, f"{len(cases)} of {declared} test cases ran"
