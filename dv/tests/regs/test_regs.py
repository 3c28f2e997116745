import re
import subprocess
import sys
from pathlib import Path

import pytest

sys.path[:0] = [str(Path(__file__).resolve().parent), str(Path(__file__).resolve().parents[3])]

from dv.common.runner import ROOT, RTL, run  # noqa: E402
from regs_model import (  # noqa: E402
    CAUSES,
    INT_BITS,
    LOG_DEPTH,
    MEMS,
    NUM_STATS,
    SIZES,
    STAT_NAMES,
    WO,
    register_map,
)

HERE = Path(__file__).parent
HEADER = ROOT / "include" / "thr_regs.h"
SOURCES = [
    RTL / "thr_pkg.sv",
    RTL / "common" / "thr_fifo.sv",
    RTL / "regs" / "thr_err_log.sv",
    RTL / "regs" / "thr_stats.sv",
    RTL / "regs" / "thr_regs_pkg.sv",
    RTL / "regs" / "thr_regs_decode.sv",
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


def define_lines(pairs):
    """#define lines with the values aligned."""
    if not pairs:
        return []
    width = max(len(name) for name, _ in pairs)
    return [f"#define {name.ljust(width)} {value}" for name, value in pairs]


def sized(pairs_of):
    """Defines of both sizes, the ones that differ inside one #ifdef block."""
    full, layout = pairs_of("full"), pairs_of("layout")
    same = [pair for pair in full if pair in layout]
    lines = define_lines(same) if same else []
    if len(same) < len(full):
        lines += ["#ifdef THR_LAYOUT_SIZE"]
        lines += define_lines([pair for pair in layout if pair not in same])
        lines += ["#else"]
        lines += define_lines([pair for pair in full if pair not in same])
        lines += ["#endif"]
    return lines


def header_text():
    """The register header, generated from the register model."""
    out = [
        "#ifndef THR_REGS_H",
        "#define THR_REGS_H",
        "",
        "/* Generated from dv/tests/regs/regs_model.py by dv/tests/regs/test_regs.py. Do not edit. */",
        "",
        "/* sizes, the layout build defines THR_LAYOUT_SIZE */",
    ]
    out += sized(lambda size: [
        ("THR_NUM_CORES", f"{SIZES[size]['cores']}u"),
        ("THR_NUM_ENDPOINTS", f"{SIZES[size]['endpoints']}u"),
        ("THR_TBL_ENTRIES", f"{SIZES[size]['table_entries']}u"),
    ])
    out += define_lines([("THR_NUM_STATS", f"{NUM_STATS}u"), ("THR_LOG_DEPTH", f"{LOG_DEPTH}u"),
                         ("THR_NUM_MEMS", f"{len(MEMS)}u")])

    regs = register_map("full")
    arrays = {}
    for reg in regs.values():
        if reg.array:
            arrays.setdefault(reg.array, []).append(reg)
    out += ["", "/* register offsets */"]
    out += define_lines([(f"THR_REG_{r.name}", f"0x{r.offset:03x}u")
                         for r in regs.values() if not r.array])
    out += ["", "/* per-core and per-counter arrays, c below THR_NUM_CORES, i below THR_NUM_STATS */"]
    macros = []
    for name, members in arrays.items():
        stride = members[1].offset - members[0].offset
        arg = "i" if name == "STAT" else "c"
        macros.append((f"THR_REG_{name}({arg})",
                       f"(0x{members[0].offset:03x}u + {stride}u * (unsigned)({arg}))"))
    out += define_lines(macros)

    def fields_of(name):
        def pairs(size):
            reg = register_map(size)[name]
            result = []
            for f in reg.fields:
                result.append((f"THR_{c_name(name)}_{f.name}_SHIFT", f"{f.lsb}u"))
                result.append((f"THR_{c_name(name)}_{f.name}_MASK", f"0x{f.mask:08x}u"))
            if reg.fields and reg.access != WO:
                result.append((f"THR_{c_name(name)}_RESET", f"0x{reg.reset:08x}u"))
            return result
        return pairs

    for name, reg in regs.items():
        if reg.array and reg.index > 0:
            continue
        if not reg.fields:
            continue
        out += ["", f"/* {c_name(name)} */"]
        out += sized(fields_of(name))

    out += ["", "/* interrupt status bits */"]
    out += define_lines([(f"THR_INT_{name}", f"{bit}u") for name, bit in INT_BITS.items()])
    out += ["", "/* logged causes */"]
    out += define_lines([(f"THR_CAUSE_{name}", f"{number}u") for name, number in CAUSES.items()])
    out += ["", "/* statistics indices */"]
    out += define_lines([(f"THR_STAT_IDX_{name}", f"{i}u") for i, name in enumerate(STAT_NAMES)])
    out += ["", "/* memories in ECC_INJECT.MEM */"]
    out += define_lines([(f"THR_MEM_{name}", f"{i}u") for i, name in enumerate(MEMS)])
    out += ["", "#endif", ""]
    return "\n".join(out)


def test_header_is_generated():
    """The committed header is the generator's output; rewrite it with this file as a script."""
    assert HEADER.read_text() == header_text(), "include/thr_regs.h is stale"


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
    for number, mem in enumerate(MEMS):
        emit(f"THR_MEM_{mem}", number, f"mem {mem}")
    emit("THR_NUM_MEMS", len(MEMS), "mems")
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


if __name__ == "__main__":
    HEADER.write_text(header_text())
