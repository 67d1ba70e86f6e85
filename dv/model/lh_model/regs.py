"""Register offsets and fields, taken from the C register header."""

import os
import re

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "lh_tsu_regs.h")

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s*(.*?)\s*$")
_LITERAL = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)([uUlL]+)\b")
_CAST = re.compile(r"\(\s*(?:const\s+)?(?:unsigned|signed|u?int(?:8|16|32|64)_t|long|int|char|short)"
                   r"(?:\s+(?:long|int))*\s*\)")


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _to_python(body):
    body = _CAST.sub("", body)
    body = _LITERAL.sub(r"\1", body)
    body = body.replace("&&", " and ").replace("||", " or ")
    body = re.sub(r"!(?!=)", " not ", body)
    return body


class RegisterMap:
    """Every macro of the header, evaluated. Plain macros become ints, function macros callables."""

    def __init__(self, path=HEADER):
        self.path = os.path.abspath(path)
        self.values = {}
        self.unparsed = []
        scope = {"__builtins__": {}}
        with open(self.path, encoding="ascii") as handle:
            text = _strip_comments(handle.read())
        text = text.replace("\\\n", " ")
        for line in text.splitlines():
            match = _DEFINE.match(line)
            if not match:
                continue
            name, has_args, args, body = match.groups()
            if not body:
                continue
            expr = _to_python(body)
            if has_args:
                params = [a.strip() for a in args.split(",") if a.strip()]
                try:
                    func = eval(f"lambda {', '.join(params)}: {expr}", scope)  # noqa: S307
                except SyntaxError:
                    self.unparsed.append(line.strip())
                    continue
                self.values[name] = scope[name] = func
            else:
                try:
                    value = eval(expr, scope)  # noqa: S307
                except Exception:  # a macro that is not a number (include guards, strings, types)
                    self.unparsed.append(line.strip())
                    continue
                if isinstance(value, int) or callable(value):
                    self.values[name] = scope[name] = value
                else:
                    self.unparsed.append(line.strip())

    def __getattr__(self, name):
        try:
            return self.__dict__["values"][name]
        except KeyError:
            raise AttributeError(f"{name} is not defined in the register header") from None

    def __contains__(self, name):
        return name in self.values

    def names(self, prefix=""):
        return sorted(n for n in self.values if n.startswith(prefix))


_MAP = None


def regs():
    global _MAP
    if _MAP is None:
        _MAP = RegisterMap()
    return _MAP
