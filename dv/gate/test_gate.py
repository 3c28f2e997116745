import os
import re
from pathlib import Path

import pytest

from dv.common.runner import ROOT, SIM, run

TOP_TESTS = ROOT / "dv" / "tests" / "top"
NETLIST = os.environ.get("THR_GATE_NETLIST", "")
CELLS = os.environ.get("THR_GATE_CELLS", "").split()
MODULE = os.environ.get("THR_GATE_MODULE", "cocotb_gate_short")
CASES = os.environ.get("THR_GATE_CASES", "")
LABEL = os.environ.get("THR_GATE_LABEL", "synth")
PAIR = os.environ.get("THR_GATE_PAIR", "one")
PREFIX = "gate_"


def renamed_netlist(netlist, folder):
    """A copy of the netlist with its own modules renamed, so that the RTL can run beside it."""
    text = netlist.read_text()
    names = re.findall(r"^module\s+(\w+)", text, re.MULTILINE)
    if "thr_top" not in names:
        pytest.fail(f"no module thr_top in {netlist}")
    pattern = "|".join(re.escape(name) for name in names)
    text = re.sub(rf"^(\s*module\s+|\s*)({pattern})(?=\s*\(|\s+[\w\\])", rf"\1{PREFIX}\2",
                  text, flags=re.MULTILINE)
    copy = folder / netlist.name
    copy.write_text(text)
    return copy


def mixed_bench(folder):
    """The pair testbench with the netlist in instance a and the RTL in instance b."""
    text = (TOP_TESTS / "tb_pair.sv").read_text()
    if text.count("thr_top u_a (") != 1:
        pytest.fail("the pair testbench no longer instantiates thr_top as u_a")
    copy = folder / "tb_pair.sv"
    copy.write_text(text.replace("thr_top u_a (", f"{PREFIX}thr_top u_a ("))
    return copy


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
    filelists = []
    if PAIR == "both":
        sources = [ROOT / "rtl" / "thr_pkg.sv", *macros, *CELLS, netlist, TOP_TESTS / "tb_pair.sv"]
    elif PAIR == "one":
        # instance b runs the RTL, which halves the cells simulated and checks the netlist
        # against the RTL across the link
        folder = ROOT / "build" / "gate" / LABEL
        folder.mkdir(parents=True, exist_ok=True)
        sources = [*CELLS, renamed_netlist(netlist, folder), mixed_bench(folder)]
        filelists = [ROOT / "rtl" / "thr_layout.f"]
    else:
        pytest.fail(f"THR_GATE_PAIR is '{PAIR}', not one or both")
    run(
        f"top_gate_{LABEL}_{PAIR}",
        "tb_pair",
        MODULE,
        sources=sources,
        filelists=filelists,
        defines={"THR_LAYOUT_SIZE": 1},
        testcase=CASES or None,
        extra_env={"THR_LAYOUT": "1", "THR_GATE": "1"},
        module_dir=Path(__file__).parent,
    )
