"""Run one cocotb test module on the team simulator (poppy)."""

import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.config
import find_libpython
import pytest

# known failures, each with its reason, as listed in tools/README.rst; any other failure
# in the same run still fails it
KNOWN_FAILURES = {
}

KNOWN_ASSERTIONS = {
}


def cocotb_filter(testcase):
    """The filter that cocotb's own runner sets for one name, a comma list or a list."""
    if isinstance(testcase, str):
        names = [name.strip() for name in testcase.split(",") if name.strip()]
    else:
        names = list(testcase)
    return r"\.(" + "|".join(rf".*{re.escape(name)}" for name in names) + ")$"


def translate_plusargs(top, plusargs, seed):
    """Verilator's start-state plusargs become the simulator's two-state options."""
    kept, reset, start_seed, notes = [], None, seed, []
    for arg in plusargs:
        if arg.startswith("+verilator+rand+reset+"):
            reset = arg[len("+verilator+rand+reset+"):]
        elif arg.startswith("+verilator+seed+"):
            start_seed = int(arg[len("+verilator+seed+"):])
        elif arg.startswith("+verilator+"):
            notes.append(f"dropped {arg}: no counterpart")
        else:
            kept.append(arg)
    options = []
    # verilator under --x-initial unique: 0 zeros, 1 ones, 2 random; the whole design is two-state
    if reset == "0":
        options = ["--two-state=0"]
    elif reset == "1":
        options = ["--two-state=1"]
    elif reset == "2":
        options = [f"--two-state=random:{start_seed}"]
    elif reset is not None:
        notes.append(f"dropped +verilator+rand+reset+{reset}: unknown mode")
    if options:
        options += ["--two-state-module", top]
    return options + kept, notes


def run(top, sources, includes, defines, parameters, test_module, build_dir, env, seed,
        testcase=None, plusargs=()):
    """Run one test module; returns the path of its results file."""
    # one folder a test module and filter, so that runs of one build keep their logs
    build_dir = Path(build_dir) / test_module
    if testcase:
        names = [testcase] if isinstance(testcase, str) else list(testcase)
        build_dir = build_dir.with_name(build_dir.name + "-" + "-".join(names).replace(",", "-"))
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
    start, notes = translate_plusargs(top, plusargs, seed)
    # a netlist runs on the cell models without their timing
    if env.get("THR_GATE") == "1":
        start = ["-nospecify"] + start
    command = [str(part) for part in command + start]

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
        run_env["COCOTB_TEST_FILTER"] = cocotb_filter(testcase)
    log = build_dir / "sim.log"
    with open(log, "w") as handle:
        for note in notes:
            handle.write(f"team_sim: {note}\n")
        handle.write("team_sim: " + " ".join(command) + "\n")
        handle.flush()
        code = subprocess.call(command, cwd=build_dir, env=run_env, stdout=handle,
                               stderr=subprocess.STDOUT)

    # the simulator exits 0 on a failed cocotb test, so the results decide
    if not results.exists():
        raise RuntimeError(f"no results from the simulator, see {log}")
    names, failed = [], []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        names.append(name)
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(name)
    if code != 0 or not names or failed:
        message = f"{len(failed)} of {len(names)} failed (exit {code}), see {log}"
        errors = [line for line in log.read_text(errors="replace").splitlines()
                  if line.startswith("ERROR:")]
        asserted = sorted({name for name in KNOWN_ASSERTIONS for line in errors
                           if line.endswith(f": assertion {name} failed")})
        unknown_errors = [line for line in errors if not any(
            line.endswith(f": assertion {name} failed") for name in KNOWN_ASSERTIONS)]

        # a run with only known failures is reported as an expected failure, not a pass
        exit_known = code == 0 or (code == 1 and errors and not unknown_errors)
        if names and exit_known and all(name in KNOWN_FAILURES for name in failed):
            known = [f"{name} ({KNOWN_FAILURES[name]})" for name in failed]
            known += [f"assertion {name} ({KNOWN_ASSERTIONS[name]})" for name in asserted]
            pytest.xfail(message + ", known: " + "; ".join(known))
        raise RuntimeError(message)
    return results
