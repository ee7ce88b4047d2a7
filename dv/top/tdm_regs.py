"""Register map read from the C header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "include" / "tdm_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+TDM_(\w+)\s+(.+?)\s*(?:/\*.*)?$")


def _value(text):
    # Turn C integer suffixes into plain Python integers
    text = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b", r"\1", text)
    if not re.fullmatch(r"[\s0-9a-fA-FxX()<>*+|&-]+", text):
        return None
    return int(eval(text, {"__builtins__": {}}))


def _load():
    table = {}
    for line in HEADER.read_text().splitlines():
        match = _DEFINE.match(line)
        if not match or "(" in match.group(1):
            continue
        value = _value(match.group(2))
        if value is not None:
            table[match.group(1)] = value
    return table


REG = _load()


def __getattr__(name):
    try:
        return REG[name]
    except KeyError:
        raise AttributeError(name) from None


def _event_count_layout():
    text = HEADER.read_text()
    match = re.search(r"#define\s+TDM_EVENT_COUNT\(k\)\s+\((\w+)\s*\+\s*(\w+)\s*\*", text)
    return _value(match.group(1)), _value(match.group(2))


_EVENT_BASE, _EVENT_STRIDE = _event_count_layout()


def event_count(k):
    return _EVENT_BASE + _EVENT_STRIDE * k


def field(value, name):
    return (value >> REG[f"{name}_SHIFT"]) & ((1 << REG[f"{name}_WIDTH"]) - 1)


def put(value, name):
    width = REG[f"{name}_WIDTH"]
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name} value {value} does not fit {width} bits")
    return value << REG[f"{name}_SHIFT"]
