"""Parameters and packed struct layouts read from thr_pkg.sv."""

import math
import re
from pathlib import Path

PKG = Path(__file__).resolve().parents[3] / "rtl" / "thr_pkg.sv"


def _clog2(value):
    return max(0, math.ceil(math.log2(value))) if value > 1 else 0


def _strip_layout(text, layout):
    """Keep the branch of each `ifdef THR_LAYOUT_SIZE block that applies."""
    out, keep = [], [True]
    for line in text.splitlines():
        s = line.strip()
        if s.startswith("`ifdef THR_LAYOUT_SIZE"):
            keep.append(layout)
        elif s.startswith("`else") and len(keep) > 1:
            keep[-1] = not keep[-1]
        elif s.startswith("`endif") and len(keep) > 1:
            keep.pop()
        elif all(keep):
            out.append(line)
    return "\n".join(out)


class Package:
    def __init__(self, layout=False):
        text = _strip_layout(PKG.read_text(), layout)
        text = re.sub(r"//.*", "", text)
        self.params = {}
        self.widths = {}
        self.enums = {}
        self.structs = {}
        pattern = re.compile(
            r"parameter\s+int\s+unsigned\s+(?P<pname>\w+)\s*=\s*(?P<pexpr>[^;]+);"
            r"|typedef\s+enum\s+logic\s*\[(?P<erng>[^\]]+)\]\s*\{(?P<ebody>[^}]*)\}\s*(?P<ename>\w+)\s*;"
            r"|typedef\s+enum\s+int\s+unsigned\s*\{[^}]*\}\s*\w+\s*;"
            r"|typedef\s+struct\s+packed\s*\{(?P<sbody>[^}]*)\}\s*(?P<sname>\w+)\s*;"
        )
        for m in pattern.finditer(text):
            if m.group("pname"):
                self.params[m.group("pname")] = self._eval(m.group("pexpr"))
            elif m.group("ename"):
                self._enum(m.group("erng"), m.group("ebody"), m.group("ename"))
            elif m.group("sname"):
                self._struct(m.group("sbody"), m.group("sname"))

    def _enum(self, rng, body, name):
        self.widths[name] = self._range(rng)
        values = {}
        for item in body.split(","):
            key, _, val = item.partition("=")
            base = 16 if "'h" in val else 10
            values[key.strip()] = int(val.strip().split("'")[1][1:], base)
        self.enums[name] = values

    def _struct(self, body, name):
        fields = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            m = re.match(r"logic\s*((?:\[[^\]]+\])*)\s*(\w+)$", decl)
            if m:
                width = 1
                for rng in re.findall(r"\[([^\]]+)\]", m.group(1)):
                    width *= self._range(rng)
                fields.append((m.group(2), width))
                continue
            typ, fname = decl.split()
            fields.append((fname, self.widths[typ]))
        self.structs[name] = fields
        self.widths[name] = sum(w for _, w in fields)

    def _eval(self, expr):
        expr = re.sub(r"\$bits\((\w+)\)", lambda m: str(self.widths[m.group(1)]), expr)
        expr = expr.replace("$clog2", "_clog2").replace("/", "//")
        return int(eval(expr, {"_clog2": _clog2}, dict(self.params)))

    def _range(self, rng):
        hi, lo = rng.split(":")
        return self._eval(hi) - self._eval(lo) + 1

    def __getattr__(self, name):
        try:
            return self.__dict__["params"][name]
        except KeyError:
            raise AttributeError(name) from None

    def pack(self, struct, **values):
        """Pack named fields, declaration order from the most significant end."""
        word = 0
        for name, width in self.structs[struct]:
            value = values.pop(name, 0)
            assert 0 <= value < (1 << width), (struct, name, value)
            word = (word << width) | value
        assert not values, values
        return word

    def unpack(self, struct, word):
        out = {}
        for name, width in reversed(self.structs[struct]):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out
