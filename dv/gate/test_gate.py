import os
from pathlib import Path

import pytest

from dv.common.runner import ROOT, SIM, run

TOP_TESTS = ROOT / "dv" / "tests" / "top"
NETLIST = os.environ.get("THR_GATE_NETLIST", "")
CELLS = os.environ.get("THR_GATE_CELLS", "").split()
MODULE = os.environ.get("THR_GATE_MODULE", "cocotb_gate_short")
CASES = os.environ.get("THR_GATE_CASES", "")
LABEL = os.environ.get("THR_GATE_LABEL", "synth")


def test_top_gate():
    """Layout-size pair tests on a netlist in place of the RTL of both instances."""
    # a netlist or cell model that is not there fails the run, never skips it
    if SIM != "team":
        pytest.fail(f"gate-level runs are set up for the team simulator, not {SIM}")

    # THR_GATE_NETLIST=rtl runs the same cases on the RTL, to try a case before a long netlist run
    if NETLIST == "rtl":
        run(
            f"top_gate_rtl_{MODULE}",
            "tb_pair",
            MODULE,
            sources=[TOP_TESTS / "tb_pair.sv"],
            filelists=[ROOT / "rtl" / "thr_layout.f"],
            defines={"THR_LAYOUT_SIZE": 1},
            testcase=CASES or None,
            extra_env={"THR_LAYOUT": "1"},
            module_dir=Path(__file__).parent,
        )
        return

    netlist = Path(NETLIST).resolve()
    if not NETLIST or not netlist.is_file():
        pytest.fail(f"no netlist at '{NETLIST}' (THR_GATE_NETLIST)")
    if not CELLS:
        pytest.fail("no cell models given (THR_GATE_CELLS)")
    missing = [cell for cell in CELLS if not Path(cell).is_file()]
    if missing:
        pytest.fail("cell models not found: " + " ".join(missing))

    # the macros are the behavioural models that the RTL runs use
    macros = sorted((ROOT / "rtl" / "macros").glob("*.sv"))
    sources = [ROOT / "rtl" / "thr_pkg.sv", *macros, *CELLS, netlist, TOP_TESTS / "tb_pair.sv"]
    run(
        f"top_gate_{LABEL}",
        "tb_pair",
        MODULE,
        sources=sources,
        defines={"THR_LAYOUT_SIZE": 1},
        testcase=CASES or None,
        extra_env={"THR_LAYOUT": "1", "THR_GATE": "1"},
        module_dir=Path(__file__).parent,
    )
