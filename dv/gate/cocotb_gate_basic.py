import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))
import cocotb_top_basic  # noqa: E402

# a netlist runs far slower than the RTL, so the run reports its progress
REPORT_US = 1


async def report_progress(dut):
    while True:
        await Timer(REPORT_US, "us")
        dut._log.info(f"simulated {get_sim_time('us'):.0f} us")


def on_netlist(original):
    async def run(dut):
        cocotb.start_soon(report_progress(dut))
        await original.func(dut)

    run.__name__ = run.__qualname__ = original.name
    return cocotb.test(run)


# the basic tests, each run unchanged with its own scoreboard and counter checks
for _name, _test in vars(cocotb_top_basic).copy().items():
    if isinstance(_test, cocotb._decorators.TestGenerator):
        globals()[_name] = on_netlist(_test)
del _name, _test
