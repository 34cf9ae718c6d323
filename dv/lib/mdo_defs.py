"""Shared constants read from the localparam include files."""

import re
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include"
FILES = ("mdo_limits.vh", "mdo_formats.vh", "mdo_msg.vh", "mdo_regs.vh")

_PARAM = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d+)?'([bdhBDH])([0-9a-fA-F_]+)$")


def _value(text):
    text = text.strip().replace("_", "") if "'" in text else text.strip()
    match = _SIZED.match(text)
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
        return int(match.group(3).replace("_", ""), base)
    return int(text.replace("_", ""), 0)


class Defs:
    """Attribute view of every MDO_ localparam, with the MDO_ prefix dropped."""

    def __init__(self, files=FILES):
        self.values = {}
        for name in files:
            for line in (INCLUDE / name).read_text().splitlines():
                match = _PARAM.match(line)
                if not match:
                    continue
                key = match.group(1)
                try:
                    value = _value(match.group(2))
                except ValueError:
                    continue
                self.values[key[4:] if key.startswith("MDO_") else key] = value

    def __getattr__(self, name):
        try:
            return self.values[name]
        except KeyError as exc:
            raise AttributeError(name) from exc

    def names(self, prefix):
        """Map value -> name for every constant that starts with prefix."""
        return {
            value: key[len(prefix):]
            for key, value in self.values.items()
            if key.startswith(prefix) and key[len(prefix):] != "W"
        }


D = Defs()

STATUS_NAMES = D.names("ST_")
ERROR_NAMES = D.names("ERR_")


def status_name(code):
    return STATUS_NAMES.get(code, f"0x{code:02x}")


def error_name(code):
    return ERROR_NAMES.get(code, f"0x{code:02x}")
