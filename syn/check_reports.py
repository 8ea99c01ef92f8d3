#!/usr/bin/env python3
# =============================================================================
# check_reports.py
# Checks a synthesis or layout timing summary
# =============================================================================

import argparse
import math
import os
import re
import sys

NAME = r"\S+"
NUMBER = r"-?\d+(?:\.\d+)?"
# The timer reports a slack of about 1e30 when it finds no constrained path
NO_PATH = 1e20

CORNERS = ("WC", "BC")

# Line forms of each section, tried in turn
LINE_FORMS = {
    "design": [rf"(name|variant|stage|period_ps|runtime_s)\s+({NAME})"],
    "cells": [rf"(cells|cell_area_um2|macro_area_um2|area_um2|macro_types)\s+({NUMBER})"],
    "macros": [rf"({NAME})\s+(\d+)"],
    "ports": [rf"(inputs|outputs|input_no_min|input_no_max|output_no_min|output_no_max)\s+(\d+)"],
    "route": [rf"(unrouted_nets|drc_violations)\s+(\d+)"],
    "clock": [rf"(WC|BC)\s+(estimate|min|max|midpoint|used)\s+({NUMBER})"],
    "slack": [rf"(WC|BC)\s+(setup|hold)\s+({NUMBER})"],
    "paths": [rf"({NUMBER})\s+({NAME})\s+({NAME})"],
    "reset": [r"(none)",
              r"(outputs|stray)\s+(\d+)",
              rf"(WC|BC)\s+(setup|hold)\s+(no_path)",
              rf"(WC|BC)\s+(setup|hold)\s+({NUMBER})\s+({NAME})"],
}

REQUIRED = {
    "design": {"name", "variant", "stage", "period_ps", "runtime_s"},
    "cells": {"cells", "cell_area_um2", "macro_area_um2", "area_um2", "macro_types"},
    "ports": {"inputs", "outputs", "input_no_min", "input_no_max", "output_no_min",
              "output_no_max"},
    "slack": {("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")},
}

PATH_SECTIONS = ("paths WC setup", "paths BC hold")

CLOCK_KEYS = ("estimate", "min", "max", "midpoint", "used")

# The clock section holds figures of two decimals
CLOCK_TOLERANCE = 0.011

# The block's outputs are read from the port list of its top, so that the
# lists of the constraint file and the timing script are checked against the
# RTL. The tracking engine is a block of its own.
RTL = os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "rtl")
ENGINE_TOP = "nyl_trk_top"
OUTPUT_PORT = re.compile(r"^\s*output\s+logic\b[^/\n]*?(\w+)\s*,?\s*(?://.*)?$", re.MULTILINE)

# Sections of a routed design only. Before the tree the clock is ideal, the
# ports are timed against the estimate of the constraints and the clear arcs
# of the flops are not timed.
ROUTE_SECTIONS = ("route", "clock", "reset")

# Before the clock tree the clock is ideal and no net is buffered, so a hold
# figure there only compares a flop's clock-to-output delay with the hold
# time of the pin it drives. The flow repairs hold after the clock tree, and
# the routed design is judged on it. After synthesis hold is reported but not
# judged.
UNJUDGED = {"synth": {"hold"}}


def below_zero(value):
    """A slack rounded to -0.0 in the summary was below zero."""
    return math.copysign(1.0, value) < 0


def read_text(path):
    """A file's text, or None and the reason it could not be read."""
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read(), None
    except OSError as error:
        return None, error.strerror


def parse(path):
    sections = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            header = re.fullmatch(r"== (\w+(?: \w+ \w+)?)", line)
            if header:
                current = header.group(1)
                if current.split()[0] not in LINE_FORMS:
                    raise ValueError(f"line {number}: unknown section '{current}'")
                if current in sections:
                    raise ValueError(f"line {number}: section '{current}' repeated")
                sections[current] = []
                continue
            kind = current.split()[0] if current else None
            for form in LINE_FORMS.get(kind, []):
                match = re.fullmatch(form, line.strip())
                if match:
                    sections[current].append(match.groups())
                    break
            else:
                raise ValueError(f"line {number}: cannot parse '{line}'")
    return sections


def check_clock(rows):
    """Each corner must be timed against the midpoint of its measured tree."""
    errors = []
    values = {}
    for corner, key, value in rows:
        if (corner, key) in values:
            errors.append(f"clock: {corner} {key} repeated")
        values[(corner, key)] = float(value)
    for corner in CORNERS:
        missing = [key for key in CLOCK_KEYS if (corner, key) not in values]
        if missing:
            errors.append(f"clock: {corner} lacks {', '.join(missing)}")
            continue
        low, high = values[(corner, "min")], values[(corner, "max")]
        midpoint, used = values[(corner, "midpoint")], values[(corner, "used")]
        if low > high:
            errors.append(f"clock: {corner} minimum latency {low} ps above the maximum {high} ps")
        if abs(midpoint - (low + high) / 2) > CLOCK_TOLERANCE:
            errors.append(f"clock: {corner} midpoint {midpoint} ps is not halfway between "
                          f"{low} ps and {high} ps")
        if abs(used - midpoint) > CLOCK_TOLERANCE:
            errors.append(f"clock: {corner} ports timed against {used} ps, not the measured "
                          f"midpoint {midpoint} ps")
    return errors


def check_reset(rows):
    """Reset assertion must reach the block's outputs in time, and no other."""
    if rows == [("none",)]:
        return []
    errors = []
    counts = {}
    slacks = {}
    for row in rows:
        if row[0] == "none":
            errors.append("reset: 'none' beside other lines")
        elif row[0] in ("outputs", "stray"):
            if row[0] in counts:
                errors.append(f"reset: {row[0]} repeated")
            counts[row[0]] = int(row[1])
        else:
            if row[:2] in slacks:
                errors.append(f"reset: {row[0]} {row[1]} repeated")
            slacks[row[:2]] = row[2:]
    for key in ("outputs", "stray"):
        if key not in counts:
            errors.append(f"reset: no {key} line")
    if counts.get("outputs") == 0:
        errors.append("reset: no block output in the design, but the section is not 'none'")
    if counts.get("stray", 0):
        errors.append(f"reset: rst_n reaches {counts['stray']} outputs that are not the "
                      "block's on a timed path")
    if not counts.get("outputs"):
        return errors
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            found = slacks.get((corner, kind))
            if found is None:
                errors.append(f"reset: no {corner} {kind} line")
            elif found[0] == "no_path":
                errors.append(f"reset: {corner} {kind}: no timed path from rst_n to the "
                              "block's outputs")
            elif float(found[0]) >= NO_PATH:
                errors.append(f"reset: {corner} {kind}: no constrained path")
            elif below_zero(float(found[0])):
                errors.append(f"reset: {corner} {kind}: negative slack {found[0]} ps "
                              f"from rst_n to {found[1]}")
    return errors


def check(sections):
    errors = []

    def need(name):
        if name not in sections:
            errors.append(f"missing section '{name}'")
            return []
        return sections[name]

    design = dict(need("design"))
    cells = dict(need("cells"))
    ports = dict(need("ports"))
    macros = need("macros")
    slack = {(corner, kind): float(value) for corner, kind, value in need("slack")}

    for name, keys in REQUIRED.items():
        found = {"design": design, "cells": cells, "ports": ports, "slack": slack}[name]
        for key in sorted(keys - set(found)):
            label = " ".join(key) if isinstance(key, tuple) else key
            errors.append(f"section '{name}' lacks {label}")

    # A configuration that lists macros must find them in the netlist
    listed = int(float(cells.get("macro_types", "0")))
    if listed and not macros:
        errors.append("no macros in the netlist")
    elif not listed and macros:
        errors.append("macros in the netlist that the configuration does not list")

    for direction in ("input", "output"):
        if int(ports.get(f"{direction}s", "0")) == 0:
            errors.append(f"no {direction} ports found")
        for min_max in ("min", "max"):
            count = int(ports.get(f"{direction}_no_{min_max}", "0"))
            if count:
                errors.append(f"{count} {direction} ports without a {min_max} delay")

    unjudged = UNJUDGED.get(design.get("stage"), set())
    for key, value in sorted(slack.items()):
        if value >= NO_PATH:
            errors.append(f"{key[0]} {key[1]}: no constrained path")
        elif below_zero(value) and key[1] not in unjudged:
            errors.append(f"{key[0]} {key[1]}: negative slack {value:.1f} ps")

    for name in PATH_SECTIONS:
        rows = need(name)
        if not rows:
            errors.append(f"section '{name}' is empty")
        if name.split()[2] in unjudged:
            continue
        for value, start, end in rows:
            if below_zero(float(value)):
                errors.append(f"{name[6:]}: negative slack {value} ps from {start} to {end}")

    if design.get("stage") == "route":
        route = dict(need("route"))
        for key in ("unrouted_nets", "drc_violations"):
            if key not in route:
                errors.append(f"section 'route' lacks {key}")
            elif int(route[key]) != 0:
                errors.append(f"{key}: {route[key]}")
        if "clock" in sections:
            errors += check_clock(sections["clock"])
        else:
            errors.append("missing section 'clock'")
        if "reset" in sections:
            errors += check_reset(sections["reset"])
        else:
            errors.append("missing section 'reset'")
    elif design.get("stage") == "synth":
        for name in ROUTE_SECTIONS:
            if name in sections:
                errors.append(f"section '{name}' after synthesis, which has no clock tree")
    else:
        errors.append(f"unknown stage '{design.get('stage')}'")

    return errors


def check_reports(folder, stage):
    """The timer's own reports must be present and hold a slack line."""
    errors = []
    names = [(f"nyl_{stage}_{corner}_{kind}.rpt", kind)
             for corner in ("WC", "BC") for kind in ("setup", "hold")]
    for name, kind in names:
        path = os.path.join(folder, name)
        text, reason = read_text(path)
        if text is None:
            errors.append(f"report {path}: {reason}")
            continue
        if not re.search(rf"^\s*{NUMBER}\s+slack \((MET|VIOLATED)\)", text, re.MULTILINE):
            errors.append(f"report {path}: no slack line")
        elif "VIOLATED" in text and kind not in UNJUDGED.get(stage, set()):
            errors.append(f"report {path}: violated path")
    ports = os.path.join(folder, f"nyl_{stage}_ports.rpt")
    if not os.path.isfile(ports):
        errors.append(f"report {ports}: missing")
    return errors


def check_reset_outputs(folder, sections):
    """The reset section must count the block outputs that the constraints hold."""
    path = os.path.join(folder, "nyl_route_ports.sdc")
    text, reason = read_text(path)
    if text is None:
        return [f"report {path}: {reason}"]
    outputs = set()
    for names in re.findall(r"^set_output_delay .*\[get_ports \{(.*)\}\]$", text, re.MULTILINE):
        outputs.update(names.split())
    if not outputs:
        return [f"report {path}: no output delay"]

    name = dict(sections.get("design", [])).get("name")
    top = os.path.join(RTL, (ENGINE_TOP if name == ENGINE_TOP else "nyl_top") + ".sv")
    text, reason = read_text(top)
    if text is None:
        return [f"block top {top}: {reason}"]
    listed = set(OUTPUT_PORT.findall(text))
    if not listed:
        return [f"block top {top}: no output port"]
    held = sum(1 for port in outputs if re.sub(r"\[\d+\]$", "", port) in listed)
    rows = sections.get("reset", [])
    if rows == [("none",)]:
        if held:
            return [f"reset: 'none', but the design holds {held} outputs of the block"]
        return []
    counts = [int(row[1]) for row in rows if row[0] == "outputs"]
    if len(counts) == 1 and counts[0] != held:
        return [f"reset: {counts[0]} outputs of the block timed, but the design holds {held}"]
    return []


def check_cells(stat, limit):
    """Cell count of a synthesized netlist against the layout limit."""
    text, reason = read_text(stat)
    if text is None:
        return None, [f"{stat}: {reason}"]
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
    if len(counts) != 1:
        return None, [f"{stat}: expected one cell count, found {len(counts)}"]
    cells = int(counts[0])
    if cells > limit:
        return cells, [f"{cells} cells after synthesis, above the layout limit of {limit}"]
    return cells, []


def show(sections):
    design = dict(sections.get("design", []))
    cells = dict(sections.get("cells", []))
    print(f"{design.get('name')} {design.get('variant')} after {design.get('stage')}, "
          f"clock {design.get('period_ps')} ps, flow time {design.get('runtime_s')} s")
    print(f"  cells {cells.get('cells')}, area {cells.get('area_um2')} um2 "
          f"(cells {cells.get('cell_area_um2')}, macros {cells.get('macro_area_um2')})")
    for name, count in sections.get("macros", []):
        print(f"  {count:>5} x {name}")
    ports = dict(sections.get("ports", []))
    print(f"  ports {ports.get('inputs')} in, {ports.get('outputs')} out")
    for name, value in sections.get("route", []):
        print(f"  {name} {value}")
    if design.get("stage") == "synth":
        print("  clock ideal before the tree, ports timed against the estimate of the constraints")
    clock = {(corner, key): value for corner, key, value in sections.get("clock", [])}
    for corner in CORNERS:
        if (corner, "used") in clock:
            print(f"  clock {corner}: tree {clock.get((corner, 'min'))} to "
                  f"{clock.get((corner, 'max'))} ps, midpoint {clock.get((corner, 'midpoint'))} ps, "
                  f"ports timed against {clock[(corner, 'used')]} ps "
                  f"(estimate {clock.get((corner, 'estimate'))} ps)")
    unjudged = UNJUDGED.get(design.get("stage"), set())
    for corner, kind, value in sections.get("slack", []):
        note = ", reported, not judged before the clock tree" if kind in unjudged else ""
        print(f"  worst {kind:<5} slack {corner} {float(value):9.1f} ps{note}")
    for name in PATH_SECTIONS:
        rows = sections.get(name, [])
        if rows:
            print(f"  worst path {name[6:]}: {rows[0][0]} ps, {rows[0][1]} -> {rows[0][2]}")
    reset = sections.get("reset", [])
    if reset == [("none",)]:
        print("  reset: no block output in the design")
    for row in reset:
        if row[0] in CORNERS:
            target = f" to {row[3]}" if len(row) > 3 else ""
            print(f"  reset {row[0]} {row[1]}: {row[2]}{target}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("summary", nargs="?", help="summary written by the timing script")
    parser.add_argument("--reports", help="folder holding the timing reports of the summary")
    parser.add_argument("--synth-stat", help="synthesis statistics to check against --max-cells")
    parser.add_argument("--max-cells", type=int, help="most cells a layout run may take")
    args = parser.parse_args()

    if args.synth_stat:
        if args.max_cells is None:
            parser.error("--synth-stat needs --max-cells")
        cells, errors = check_cells(args.synth_stat, args.max_cells)
        if cells is not None:
            print(f"{args.synth_stat}: {cells} cells, limit {args.max_cells}")
        for error in errors:
            print(f"check_reports: FAIL {error}")
        if not errors:
            print("check_reports: pass")
        return 1 if errors else 0

    if not args.summary:
        parser.error("a summary or --synth-stat is needed")

    try:
        sections = parse(args.summary)
    except (OSError, ValueError) as error:
        print(f"check_reports: {args.summary}: {error}")
        return 1

    show(sections)
    errors = check(sections)
    if args.reports:
        stage = dict(sections.get("design", [])).get("stage", "")
        errors += check_reports(args.reports, stage)
        if stage == "route":
            errors += check_reset_outputs(args.reports, sections)
    for error in errors:
        print(f"check_reports: FAIL {error}")
    if not errors:
        print("check_reports: pass")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
