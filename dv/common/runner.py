import ast
import fcntl
import importlib.util
import xml.etree.ElementTree as ElementTree
import os
import random
import re
import time
from pathlib import Path

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("THR_BUILD", ROOT / "build"))
SIM = os.environ.get("THR_SIM", "verilator")

# a cap on the threads of one build, for small or shared machines
BUILD_JOBS = int(os.environ.get("THR_BUILD_JOBS", "0"))
if BUILD_JOBS:
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# optimization of the model's per-cycle code, given to its make through MAKEFLAGS in place of
# Verilator's -Os. A unit takes longer to build than to test, and -O1 built the resync unit in
# a quarter of the CPU time of -O2, so -O1 is the default; a build whose tests run far longer
# than it builds asks for -O2. THR_OPT_FAST sets one level for every build.
OPT_FAST = os.environ.get("THR_OPT_FAST")

VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-WIDTHEXPAND",
    "-Wno-WIDTHTRUNC",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-Wno-PINCONNECTEMPTY",
    "-Wno-DECLFILENAME",
    "-Wno-GENUNNAMED",
    "--timing",
]


def read_filelist(path, seen=None):
    """Expand a .f list into source files, include dirs and defines."""
    path = Path(path)
    seen = seen if seen is not None else set()
    sources, includes, defines = [], [], {}
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith(("-f ", "-F ")):
            sub = (path.parent / line[3:].strip()).resolve()
            if sub not in seen:
                seen.add(sub)
                s, i, d = read_filelist(sub, seen)
                sources += s
                includes += i
                defines.update(d)
        elif line.startswith("+incdir+"):
            includes.append(str((path.parent / line[8:]).resolve()))
        elif line.startswith("+define+"):
            name, _, value = line[8:].partition("=")
            defines[name] = value if value else 1
        else:
            sources.append(str((path.parent / line).resolve()))
    return sources, includes, defines


def declared_tests(module_file):
    """Names of the cocotb tests that a module declares, in the order of the file."""
    def is_test(decorator):
        target = decorator.func if isinstance(decorator, ast.Call) else decorator
        return (isinstance(target, ast.Attribute) and target.attr == "test"
                and isinstance(target.value, ast.Name) and target.value.id == "cocotb")

    tree = ast.parse(Path(module_file).read_text())
    return [node.name for node in tree.body
            if isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef))
            and any(is_test(decorator) for decorator in node.decorator_list)]


def split_tests(module_file):
    """One pytest parameter a cocotb test of the module, so that the workers share the long
    modules out. The team simulator compiles again for every run, so there the module stays
    one item (None runs all of its tests)."""
    if SIM == "team":
        return [pytest.param(None, id="all")]
    return declared_tests(module_file)


def capped(build_args):
    """Build options with every -j lowered to THR_BUILD_JOBS when it is set."""
    args = list(build_args)
    if BUILD_JOBS:
        for index in range(len(args) - 1):
            if args[index] == "-j":
                args[index + 1] = str(min(int(args[index + 1]), BUILD_JOBS))
    return args


def run(
    name,
    top,
    test_module,
    sources=(),
    filelists=(),
    parameters=None,
    defines=None,
    seed=None,
    testcase=None,
    extra_env=None,
    build_args=(),
    test_dir=None,
    module_dir=None,
    plusargs=(),
    opt_fast="-O1",
):
    """Build a unit and run one cocotb test module against it; returns the results file."""
    all_sources, includes, all_defines = [], [str(RTL)], {}
    for filelist in filelists:
        s, i, d = read_filelist(filelist)
        all_sources += s
        includes += i
        all_defines.update(d)
    all_sources += [str(s) for s in sources]
    all_defines.update(defines or {})
    unique = list(dict.fromkeys(all_sources))

    env = {"PYTHONPATH": os.pathsep.join(
        [str(ROOT), str(ROOT / "dv"), str(module_dir or ROOT / "dv" / "tests"), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    if seed is None:
        seed = int(os.environ.get("THR_SEED", "1"))

    # the team simulator is reached through its hook in tools/
    if SIM == "team":
        hook = importlib.util.spec_from_file_location("team_sim", ROOT / "tools" / "team_sim.py")
        team_sim = importlib.util.module_from_spec(hook)
        hook.loader.exec_module(team_sim)
        return team_sim.run(top, unique, includes, all_defines, parameters or {}, test_module,
                            BUILD / "team_sim" / name, env, seed, testcase, plusargs)

    build_dir = BUILD / "sim" / name
    # runs of one build on several workers at once each keep their own folder
    if test_dir is None and isinstance(testcase, str):
        test_dir = build_dir / "runs" / f"{test_module}-{testcase}"
    runner = get_runner(SIM)
    args = list(VERILATOR_ARGS) if SIM == "verilator" else []
    plusargs = list(plusargs)
    if SIM == "verilator" and os.environ.get("THR_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
        # one data file per run, merged by dv/coverage/report.py
        data = Path(os.environ["THR_COVERAGE"]).resolve()
        data.mkdir(parents=True, exist_ok=True)
        tag = f"{name}-{test_module}-{os.getpid()}-{time.monotonic_ns()}"
        plusargs.append(f"+verilator+coverage+file+{data / tag}.dat")
    # test files of one build run on several workers, so the first one builds and the rest wait
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with (build_dir.parent / f"{name}.lock").open("w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        makeflags = os.environ.get("MAKEFLAGS")
        os.environ["MAKEFLAGS"] = f"OPT_FAST={OPT_FAST or opt_fast}"
        try:
            runner.build(
                sources=unique,
                includes=includes,
                defines=all_defines,
                parameters=parameters or {},
                hdl_toplevel=top,
                build_dir=build_dir,
                build_args=args + capped(build_args),
                always=False,
                timescale=("1ns", "1ps"),
            )
        finally:
            if makeflags is None:
                os.environ.pop("MAKEFLAGS")
            else:
                os.environ["MAKEFLAGS"] = makeflags

    # the mutant judge narrows a module with COCOTB_TEST_FILTER, which would override the
    # filter of a single named test, so such a test outside it is skipped and one inside it
    # runs without it
    narrowed = os.environ.get("COCOTB_TEST_FILTER")
    if narrowed and isinstance(testcase, str):
        if not re.search(narrowed, f"{test_module}.{testcase}"):
            pytest.skip(f"outside COCOTB_TEST_FILTER {narrowed}")
        os.environ.pop("COCOTB_TEST_FILTER")
    # the runner's own filter for a name also takes every test whose name ends in it
    exact = rf"^{re.escape(test_module)}\.{re.escape(testcase)}$" if isinstance(testcase, str) else None
    try:
        results = runner.test(
            hdl_toplevel=top,
            test_module=test_module,
            build_dir=build_dir,
            test_dir=test_dir or build_dir,
            seed=seed,
            testcase=None if exact else testcase,
            test_filter=exact,
            extra_env=env,
            plusargs=plusargs,
        )
    finally:
        if narrowed:
            os.environ["COCOTB_TEST_FILTER"] = narrowed

    # a module that fails to import runs no test and must not pass, and a run of named tests
    # must run each of them
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    if not cases:
        raise RuntimeError(f"{test_module}: no test ran, see {results}")
    if testcase is not None:
        asked = [testcase] if isinstance(testcase, str) else list(testcase)
        missing = set(asked) - {case.get("name") for case in cases}
        if missing:
            raise RuntimeError(f"{test_module}: {', '.join(sorted(missing))} did not run, see {results}")
    return results
