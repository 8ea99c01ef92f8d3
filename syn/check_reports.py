#!/usr/bin/env python3
# =============================================================================
# check_reports.py
# Checks a synthesis or layout timing summary
# =============================================================================

import argparse
import re
import sys

NAME = r"\S+"
NUMBER = r"-?\d+(?:\.\d+)?"
# The timer reports a slack of about 1e30 when it finds no constrained path
NO_PATH = 1e20

LINE_FORMS = {
    "design": rf"(name|variant|stage|period_ps|runtime_s)\s+({NAME})",
    "cells": rf"(cells|cell_area_um2|macro_area_um2|area_um2)\s+({NUMBER})",
    "macros": rf"({NAME})\s+(\d+)",
    "route": rf"(unrouted_nets|drc_violations)\s+(\d+)",
    "slack": rf"(WC|BC)\s+(setup|hold)\s+({NUMBER})",
    "paths": rf"({NUMBER})\s+({NAME})\s+({NAME})",
}

REQUIRED = {
    "design": {"name", "variant", "stage", "period_ps", "runtime_s"},
    "cells": {"cells", "cell_area_um2", "macro_area_um2", "area_um2"},
    "slack": {("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")},
}

PATH_SECTIONS = ("paths WC setup", "paths BC hold")


def parse(path):
    sections = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            header = re.fullmatch(r"== (\w+(?: \w+ \w+)?)", line)
            if header:
                current = header.group(1)
                if current in sections:
                    raise ValueError(f"line {number}: section '{current}' repeated")
                sections[current] = []
                continue
            kind = current.split()[0] if current else None
            match = re.fullmatch(LINE_FORMS[kind], line.strip()) if kind in LINE_FORMS else None
            if not match:
                raise ValueError(f"line {number}: cannot parse '{line}'")
            sections[current].append(match.groups())
    return sections


def check(sections):
    errors = []

    def need(name):
        if name not in sections:
            errors.append(f"missing section '{name}'")
            return []
        return sections[name]

    design = dict(need("design"))
    cells = dict(need("cells"))
    macros = need("macros")
    slack = {(corner, kind): float(value) for corner, kind, value in need("slack")}

    for name, keys in REQUIRED.items():
        found = {"design": design, "cells": cells, "slack": slack}[name]
        for key in sorted(keys - set(found)):
            label = " ".join(key) if isinstance(key, tuple) else key
            errors.append(f"section '{name}' lacks {label}")

    if not macros:
        errors.append("no macros in the netlist")

    for key, value in sorted(slack.items()):
        if value >= NO_PATH:
            errors.append(f"{key[0]} {key[1]}: no constrained path")
        elif value < 0:
            errors.append(f"{key[0]} {key[1]}: negative slack {value:.1f} ps")

    for name in PATH_SECTIONS:
        rows = need(name)
        if not rows:
            errors.append(f"section '{name}' is empty")
        for value, start, end in rows:
            if float(value) < 0:
                errors.append(f"{name[6:]}: negative slack {value} ps from {start} to {end}")

    if design.get("stage") == "route":
        route = dict(need("route"))
        for key in ("unrouted_nets", "drc_violations"):
            if key not in route:
                errors.append(f"section 'route' lacks {key}")
            elif int(route[key]) != 0:
                errors.append(f"{key}: {route[key]}")
    elif design.get("stage") != "synth":
        errors.append(f"unknown stage '{design.get('stage')}'")

    return errors


def show(sections):
    design = dict(sections.get("design", []))
    cells = dict(sections.get("cells", []))
    print(f"{design.get('name')} {design.get('variant')} after {design.get('stage')}, "
          f"clock {design.get('period_ps')} ps, flow time {design.get('runtime_s')} s")
    print(f"  cells {cells.get('cells')}, area {cells.get('area_um2')} um2 "
          f"(cells {cells.get('cell_area_um2')}, macros {cells.get('macro_area_um2')})")
    for name, count in sections.get("macros", []):
        print(f"  {count:>5} x {name}")
    for name, value in sections.get("route", []):
        print(f"  {name} {value}")
    for corner, kind, value in sections.get("slack", []):
        print(f"  worst {kind:<5} slack {corner} {float(value):9.1f} ps")
    for name in PATH_SECTIONS:
        rows = sections.get(name, [])
        if rows:
            print(f"  worst path {name[6:]}: {rows[0][0]} ps, {rows[0][1]} -> {rows[0][2]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("summary", help="summary written by the timing script")
    args = parser.parse_args()

    try:
        sections = parse(args.summary)
    except (OSError, ValueError) as error:
        print(f"check_reports: {args.summary}: {error}")
        return 1

    show(sections)
    errors = check(sections)
    for error in errors:
        print(f"check_reports: FAIL {error}")
    if not errors:
        print("check_reports: pass")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
