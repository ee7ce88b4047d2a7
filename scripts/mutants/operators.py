#!/usr/bin/env python3
"""Mutant operators."""

import random
import re
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = (
    "# Deliberate test bugs. Each row is one fault applied to a copy of the RTL, never to the product.\n"
    "# Rows are drawn by scripts/mutants/draw.sh. A row leaves only if it does not build or its line is gone.\n"
    "id\tunit\tclass\tfile\tline\told\tnew\ttest\toperator\n"
)

# Fixed list of operators, tried in a seeded order on each drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r" > ", " >= "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-bitwise-not", r"~(?=[\w(])", ""),
    ("drop-logical-not", r"!(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
]


# Unit test folders of each unit
TEST_FOLDERS = {
    "ctl": ["ctl"],
    "ingest": ["ingest"],
    "qr": ["qr", "recompute"],
    "lll": ["lll", "recompute"],
    "state_buf": ["state_buf"],
    "search": ["fe"],
    "search_pipe": ["stages"],
    "llr": ["llr"],
    "out": ["out"],
}
PIPE_LIST = ROOT / "rtl/search/tdm_search_pipe.f"


def unit_tests():
    tests = {}
    for unit, folders in TEST_FOLDERS.items():
        for folder in folders:
            manifest = ROOT / "dv/unit" / folder / "tests.toml"
            if manifest.exists():
                for entry in tomllib.loads(manifest.read_text()).get("test", []):
                    tests.setdefault(unit, []).append(entry["name"])
    return tests


def split_code(text):
    """Code part of a line, without its trailing comment."""
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def in_width_cast(code, position):
    """True when the operator sits in the width of a cast such as (W + 1)'(x)."""
    close = code.find(")", position)
    opening = code.find("(", position)
    return close >= 0 and (opening < 0 or close < opening) and code[close + 1: close + 2] == "'"


def mutate(text, rng):
    code, comment = split_code(text)
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        # Skip the nonblocking assignment and compare operators inside it
        assign = re.search(r"<=|(?<![=!<>])=(?!=)", code)
        start = assign.end() if assign else 0
        matches = [found for found in re.compile(pattern).finditer(code, start)
                   if not in_width_cast(code, found.end())]
        match = matches[0] if matches else None
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new + comment
    return None, None


def main():
    table = ROOT / sys.argv[1]
    quotas = [(Path(sys.argv[index]), int(sys.argv[index + 1])) for index in range(2, len(sys.argv), 2)]
    rng = random.Random(20261220)
    tests = unit_tests()
    if not table.exists():
        table.write_text(HEADER)
    rows = [line for line in table.read_text().splitlines() if line and not line.startswith(("#", "id\t"))]
    taken = {(row.split("\t")[3], row.split("\t")[5]) for row in rows}

    # Number on after every row ever drawn, retired rows included
    retired = table.with_name("retired.tsv")
    old_rows = [line for line in retired.read_text().splitlines()
                if line and not line.startswith(("#", "id\t"))] if retired.exists() else []
    numbers = [int(row.split("\t")[0][1:]) for row in rows + old_rows]
    next_id = max(numbers, default=0) + 1
    with table.open("a") as out:
        for drawn, quota in quotas:
            added = 0
            for line in drawn.read_text().splitlines():
                if added == quota:
                    break
                row = make_row(line, rng, tests, taken, next_id)
                if row:
                    out.write(row)
                    next_id += 1
                    added += 1
            print(f"draw: {added} rows from {drawn.name}")


def make_row(line, rng, tests, taken, next_id):
    kind, unit, path, rest = line.split("\t", 3)
    number, text = rest.split(":", 1)
    old = text.strip()
    if (path, old) in taken:
        return None
    name, new = mutate(text, rng)
    if name is None:
        return None
    if unit == "search" and path in PIPE_LIST.read_text().split():
        unit = "search_pipe"
    test = ",".join(tests.get(unit, [])) or "none"
    taken.add((path, old))
    return f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{old}\t{new.strip()}\t{test}\t{name}\n"


if __name__ == "__main__":
    main()
