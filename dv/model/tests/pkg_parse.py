"""Reads the field layout of the shared package's packed structures, to cross-check the model's formats."""

import os
import re

PKG = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "pkg", "lh_pkg.sv")


def _eval(expr, params):
    expr = expr.replace("$clog2", "_clog2")
    expr = re.sub(r"(?<![/])/(?![/])", "//", expr)
    return eval(expr, {"_clog2": lambda v: max(0, (int(v) - 1).bit_length())}, params)  # noqa: S307


def _range_width(text, params):
    width = 1
    for msb, lsb in re.findall(r"\[([^:\]]+):([^\]]+)\]", text):
        width *= abs(_eval(msb, params) - _eval(lsb, params)) + 1
    return width


def parse_package(path=PKG):
    with open(path, encoding="ascii") as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    params = {}
    for name, expr in re.findall(r"localparam\s+(?:int|logic\s*(?:\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);", text):
        expr = re.sub(
            r"\d+'s?([dhb])([0-9A-Fa-f_]+)",
            lambda m: str(int(m.group(2).replace("_", ""), {"d": 10, "h": 16, "b": 2}[m.group(1)])),
            expr,
        )
        try:
            params[name] = _eval(expr, params)
        except Exception:
            pass
    types = {"logic": 1}
    structs = {}
    for match in re.finditer(
        r"typedef\s+(struct\s+packed\s*\{(.*?)\}|enum\s+logic\s*(\[[^\]]*\])?\s*\{.*?\}|logic\s+(?:signed\s+)?"
        r"((?:\[[^\]]*\])+))\s*(\w+)\s*;",
        text,
        re.S,
    ):
        body_struct, enum_range, logic_range, name = match.group(2), match.group(3), match.group(4), match.group(5)
        if body_struct is not None:
            fields = []
            for decl in body_struct.split(";"):
                decl = decl.strip()
                if not decl:
                    continue
                field_match = re.match(r"(\w+)\s*(?:signed\s*)?((?:\[[^\]]*\])*)\s*(\w+)$", decl, re.S)
                base, ranges, fname = field_match.groups()
                width = types[base] * (_range_width(ranges, params) if ranges else 1)
                fields.append((fname, width))
            offset = 0
            layout = {}
            for fname, width in reversed(fields):
                layout[fname] = (offset, width)
                offset += width
            structs[name] = layout
            types[name] = offset
        elif logic_range is not None:
            types[name] = _range_width(logic_range, params)
        else:
            types[name] = _range_width(enum_range, params) if enum_range else 1
    return params, types, structs
