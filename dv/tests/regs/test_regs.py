import re
import subprocess
from pathlib import Path

import pytest

from dv.common.runner import ROOT, RTL, run
from regs_model import CAUSES, INT_BITS, LOG_DEPTH, NUM_STATS, SIZES, STAT_NAMES, register_map

HERE = Path(__file__).parent
HEADER = ROOT / "include" / "thr_regs.h"
SOURCES = [
    RTL / "thr_pkg.sv",
    RTL / "common" / "thr_fifo.sv",
    RTL / "regs" / "thr_err_log.sv",
    RTL / "regs" / "thr_stats.sv",
    RTL / "regs" / "thr_regs.sv",
    HERE / "tb_regs.sv",
]
BUILD_ARGS = ["-j", "2"]


@pytest.mark.parametrize("size", ["full", "layout"])
def test_regs(size):
    run(
        f"regs_{size}",
        "tb_regs",
        "cocotb_regs",
        sources=SOURCES,
        defines={"THR_LAYOUT_SIZE": 1} if size == "layout" else {},
        module_dir=HERE,
        build_args=BUILD_ARGS,
        extra_env={"THR_REGS_SIZE": size},
    )


def test_header_compiles():
    subprocess.run(
        ["cc", "-std=c99", "-Wall", "-Werror", "-fsyntax-only", "-x", "c", str(HEADER)],
        check=True,
    )


def c_name(name):
    return re.sub(r"\[\d+\]$", "", name)


@pytest.mark.parametrize("size", ["full", "layout"])
def test_header_matches_model(size, tmp_path):
    """Offsets, field masks and shifts and reset values of the header equal the model's."""
    regs = register_map(size)
    lines = ["#include <stdio.h>", '#include "thr_regs.h"', "int main(void) {"]
    expected = []

    def emit(expr, value, label):
        lines.append(f'  printf("%s %lu\\n", "{label}", (unsigned long)({expr}));')
        expected.append(f"{label} {value}")

    for name, reg in regs.items():
        base = c_name(name)
        if reg.array:
            emit(f"THR_REG_{base}({reg.index})", reg.offset, name)
        else:
            emit(f"THR_REG_{base}", reg.offset, name)
        if reg.array and reg.index > 0:
            continue
        if reg.fields and reg.access != "WO":
            emit(f"THR_{base}_RESET", reg.reset, f"{base} reset")
        for f in reg.fields:
            emit(f"THR_{base}_{f.name}_SHIFT", f.lsb, f"{base}.{f.name} shift")
            emit(f"THR_{base}_{f.name}_MASK", f.mask, f"{base}.{f.name} mask")
    for bit_name, bit in INT_BITS.items():
        emit(f"THR_INT_{bit_name}", bit, f"int {bit_name}")
    for cause, number in CAUSES.items():
        emit(f"THR_CAUSE_{cause}", number, f"cause {cause}")
    for index, stat in enumerate(STAT_NAMES):
        emit(f"THR_STAT_IDX_{stat}", index, f"stat {stat}")
    emit("THR_NUM_STATS", NUM_STATS, "stats")
    emit("THR_LOG_DEPTH", LOG_DEPTH, "log depth")
    emit("THR_NUM_CORES", SIZES[size]["cores"], "cores")
    emit("THR_NUM_ENDPOINTS", SIZES[size]["endpoints"], "endpoints")
    emit("THR_TBL_ENTRIES", SIZES[size]["table_entries"], "table entries")
    lines += ["  return 0;", "}"]
    source = tmp_path / "offsets.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "offsets"
    defines = ["-DTHR_LAYOUT_SIZE"] if size == "layout" else []
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", *defines, f"-I{HEADER.parent}",
                    str(source), "-o", str(binary)], check=True)
    got = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.split("\n")
    mismatches = [(g, e) for g, e in zip(got, expected) if g != e]
    assert not mismatches, mismatches[:10]
    assert len(got) - 1 == len(expected)
