"""Constants read from the shared RTL include files, so the model never copies a field position."""
import os
import re

REPO_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
INCLUDE_DIR = os.path.join(REPO_ROOT, "rtl", "include")
INCLUDE_FILES = ("mch_defs.vh", "mch_desc.vh", "mch_report.vh", "mch_regs.vh", "mch_ctx.vh", "mch_ctrl.vh")

_LOCALPARAM = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"(\d+)?'([hdb])([0-9a-fA-F_]+)")


def _python_expression(text):
    def sized(match):
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return str(int(match.group(3).replace("_", ""), base))
    return _SIZED.sub(sized, text.strip())


def load(include_dir=INCLUDE_DIR):
    values = {}
    for name in INCLUDE_FILES:
        path = os.path.join(include_dir, name)
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in _LOCALPARAM.finditer(text):
            expression = _python_expression(match.group(2))
            values[match.group(1)] = int(eval(expression, {"__builtins__": {}}, dict(values)))
    return values


DEFS = load()
globals().update(DEFS)
