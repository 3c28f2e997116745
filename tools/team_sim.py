"""Run one cocotb test module on the team simulator (poppy)."""

import os
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.config
import find_libpython


def run(top, sources, includes, defines, parameters, test_module, build_dir, env, seed,
        testcase=None, plusargs=()):
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()

    command = ["poppy", "sim", "--top", top, "--timescale", "1ns/1ps",
               "-vpi", cocotb_tools.config.lib_name_path("vpi", "icarus"),
               "--seed", str(seed)]
    command += [f"-I{path}" for path in includes]
    command += [f"-D{name}={value}" for name, value in defines.items()]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    command += [str(source) for source in sources]
    command += list(plusargs)

    run_env = dict(os.environ)
    run_env.update(env)
    run_env.update({
        "COCOTB_TEST_MODULES": test_module,
        "COCOTB_TOPLEVEL": top,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RANDOM_SEED": str(seed),
        "COCOTB_RESULTS_FILE": str(results),
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": ";".join([find_libpython.find_libpython(),
                               cocotb_tools.config.pygpi_entry_point()]),
    })
    if testcase:
        run_env["COCOTB_TEST_FILTER"] = testcase
    log = build_dir / "sim.log"
    with open(log, "w") as handle:
        code = subprocess.call(command, cwd=build_dir, env=run_env, stdout=handle,
                               stderr=subprocess.STDOUT)

    # the simulator exits 0 on a failed cocotb test, so the results decide
    if not results.exists():
        raise RuntimeError(f"no results from the simulator, see {log}")
    failed = 0
    total = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        total += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
    if code != 0 or total == 0 or failed:
        raise RuntimeError(f"{failed} of {total} failed (exit {code}), see {log}")
