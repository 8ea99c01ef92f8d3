#!/usr/bin/env python3
# ==============================================================================
# coverage_report.py
# Coverage figures per RTL file and cover point check
# ==============================================================================
"""Report line, branch and cover point coverage from a merged Verilator data file."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Verilator reports most if-else and ?: arms as branch points, and statement
# blocks, case arms and the arms of else-if chains as line points. Every line
# point counts as a line. Branch points and the line points of decision arms
# count as branches.
LINE_TYPES = ("line",)
BRANCH_TYPES = ("branch",)
BRANCH_ARMS = ("if", "else", "elsif", "case")
COVER_TYPES = ("user", "covergroup")
KINDS = ("line", "branch", "both", "function")
PROCESS = re.compile(r"^\s*(always\w*|assign)\b")
ENTRY = re.compile(r"^C '(.*)' (\d+)$")
COVER_PROPERTY = re.compile(r"\bcover\s+property\b")


class DataError(Exception):
    pass


def parse_data(path):
    """Yield the key map and count of every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, raw in enumerate(data, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = ENTRY.match(line)
            if not match:
                raise DataError(f"{path}:{number}: unparsed line")
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                name, _, value = field.partition("\x02")
                keys[name] = value
            if "t" not in keys or "f" not in keys or "l" not in keys:
                raise DataError(f"{path}:{number}: point without type, file or line")
            yield keys, int(match.group(2))


def parse_exclusions(path):
    """Read '[<file list>:]<file> | <kind> | <text on the line> | <reason>' lines."""
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or not all(fields) or fields[1] not in KINDS:
            raise DataError(f"{path}:{number}: expected '<file> | <kind> | <text> | <reason>'")
        scope, _, name = fields[0].rpartition(":")
        rules.append({"number": number, "scope": scope, "file": name, "kind": fields[1],
                      "text": fields[2], "reason": fields[3], "points": 0})
    return rules


def kinds_of(key):
    """Figures a point counts in, from its type and comment."""
    kinds = []
    if key[3] in LINE_TYPES:
        kinds.append("line")
    if key[3] in BRANCH_TYPES or key[4] in BRANCH_ARMS:
        kinds.append("branch")
    return kinds


def read_list(path):
    """File names of a Verilator file list, options left out."""
    listed = set()
    for line in path.read_text().splitlines():
        entry = line.split("//", 1)[0].split("#", 1)[0].strip()
        if entry and not entry.startswith(("+", "-")):
            listed.add(Path(entry).name)
    return listed


def cover_name(keys, checker):
    """Cover point name within the cover module, or within the checker for a
    checker's point, so that the instances of a checker are merged."""
    name = keys.get("h", keys.get("o", "")).replace("__DOT__", ".")
    if checker:
        return name.rsplit(".", 1)[-1] if "." in name else name
    name = name.split("u_cover.", 1)[-1]
    for top in ("nyl_tb.", "nyl_trk_tb."):
        if name.startswith(top):
            name = name[len(top):]
    return name


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    parser.add_argument("--left-out", action="append", default=[])
    parser.add_argument("--file-list", type=Path, required=True,
                        help="file list of rtl/ naming the counted sources")
    parser.add_argument("--cover-dir", type=Path, action="append", default=[],
                        help="testbench folder whose cover points count, dv/tb unless given")
    parser.add_argument("--checker-list", type=Path,
                        help="file list of rtl/ naming the checkers whose cover points count")
    args = parser.parse_args()

    rtl = (args.root / "rtl").resolve()
    cover_dirs = [(args.root / folder).resolve() for folder in args.cover_dir or [Path("dv/tb")]]
    errors = []

    # Counted sources: the design files of one block's file list, and the
    # checkers of its checker list, both read at every run
    try:
        listed = read_list(args.file_list)
        checkers = read_list(args.checker_list) if args.checker_list else set()
    except (OSError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 2
    if not listed:
        print(f"coverage: no source in {args.file_list}")
        return 2
    if args.checker_list and not checkers:
        print(f"coverage: no checker in {args.checker_list}")
        return 2

    # Points merged over instances and builds by source position
    points = {}
    covers = {}
    try:
        for keys, count in parse_data(args.data):
            source = Path(keys["f"]).resolve()
            point_type = keys["t"]
            if point_type in LINE_TYPES + BRANCH_TYPES:
                if source.parent != rtl or source.name not in listed or \
                        source.name.endswith("_checker.sv"):
                    continue
                key = (source.name, int(keys["l"]), keys.get("n", ""), point_type,
                       keys.get("o", ""))
                points[key] = points.get(key, 0) + count
            elif point_type in COVER_TYPES:
                checker = source.parent == rtl and source.name in checkers
                if not checker and not any(folder in source.parents for folder in cover_dirs):
                    continue
                key = (source.name, cover_name(keys, checker))
                covers[key] = covers.get(key, 0) + count
        rules = parse_exclusions(args.exclusions)
    except (OSError, UnicodeDecodeError, DataError) as error:
        print(f"coverage: {error}")
        return 2
    if not points:
        print("coverage: no RTL line or branch points in the data")
        return 2

    # Source text of each counted file
    sources = {}
    for name in sorted(listed):
        path = rtl / name
        if not path.is_file():
            errors.append(f"{args.file_list.name} names {name}, which is not in rtl/")
            continue
        if not name.endswith("_checker.sv"):
            sources[name] = path.read_text().splitlines()

    # Exclusions, each naming exactly one source line
    excluded = {}
    for rule in rules:
        text = sources.get(rule["file"])
        where = f"{args.exclusions.name}:{rule['number']}"
        # The exclusions of both blocks share one file, so a rule on another
        # block's source, or scoped to another block's file list, is passed
        # over, but only when that source and list exist
        if rule["scope"] and not (rtl / rule["scope"]).is_file():
            errors.append(f"{where}: no file list {rule['scope']} in rtl/")
            continue
        if not (rtl / rule["file"]).is_file():
            errors.append(f"{where}: no RTL file {rule['file']}")
            continue
        if rule["scope"] and rule["scope"] != args.file_list.name or \
                text is None and rule["file"] not in listed:
            continue
        if text is None:
            errors.append(f"{where}: no counted RTL file {rule['file']}")
            continue
        lines = [index + 1 for index, source in enumerate(text) if rule["text"] in source]
        if len(lines) != 1:
            errors.append(f"{where}: '{rule['text']}' is on {len(lines)} lines of {rule['file']}")
            continue
        # A function rule takes every point from its line to the endfunction
        last = lines[0]
        if rule["kind"] == "function":
            while last < len(text) and text[last - 1].strip() != "endfunction":
                last += 1
        for key in points:
            if key[0] == rule["file"] and lines[0] <= key[1] <= last and \
                    (rule["kind"] in ("both", "function") or rule["kind"] in kinds_of(key)):
                excluded[key] = rule
                rule["points"] += 1
        if rule["points"] == 0:
            errors.append(f"{where}: no {rule['kind']} point on {rule['file']}:{lines[0]}")

    # Figures per file
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    for key, count in points.items():
        row = table[key[0]]
        if key in excluded:
            row["excluded"] += 1
            continue
        for kind in kinds_of(key):
            row[kind][1] += 1
            row[kind][0] += count > 0
    for name, text in sources.items():
        if name not in table and any(PROCESS.match(line) for line in text):
            errors.append(f"no points recorded for {name}")

    print(f"Line and branch coverage of {args.file_list.name}, checkers excluded")
    print(f"{'file':<24} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for name in sorted(table):
        row = table[name]
        for kind in ("line", "branch"):
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        total["excluded"] += row["excluded"]
        print(f"{name:<24} {row['line'][0]:>7}/{row['line'][1]:<7} "
              f"{percent(*row['line']):>6.1f} {row['branch'][0]:>7}/{row['branch'][1]:<7} "
              f"{percent(*row['branch']):>6.1f} {row['excluded']:>9}")
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    print(f"{'total':<24} {total['line'][0]:>7}/{total['line'][1]:<7} {line_figure:>6.1f} "
          f"{total['branch'][0]:>7}/{total['branch'][1]:<7} {branch_figure:>6.1f} "
          f"{total['excluded']:>9}")

    # Points not hit
    print("\nPoints not hit")
    for key in sorted(points):
        if points[key] == 0 and key not in excluded:
            text = sources.get(key[0], [])
            source = text[key[1] - 1].strip() if key[1] <= len(text) else ""
            print(f"  {key[0]}:{key[1]} {'/'.join(kinds_of(key)):<11} {key[4]:<9} {source}")

    # Cover points of the test plan
    print("\nCover points of the testbench" + (" and checkers" if checkers else ""))
    unhit = 0
    for key in sorted(covers):
        print(f"  {covers[key]:>10}  {key[0]} {key[1]}")
        unhit += covers[key] == 0
        # The simulator merges the instances of a cover in a generate loop
        if "*" in key[1]:
            errors.append(f"cover point {key[1]} of {key[0]} merges the instances of a loop")
    if not covers:
        errors.append("no testbench cover points in the data")

    # A checker or cover module must have left a point for each of its cover
    # properties
    expected = {(rtl / name) for name in checkers}
    for folder in cover_dirs:
        expected.update(folder.glob("*.sv"))
    for path in sorted(expected):
        try:
            text = "\n".join(line.split("//", 1)[0] for line in path.read_text().splitlines())
        except OSError as error:
            errors.append(f"{path.name}: {error}")
            continue
        properties = len(COVER_PROPERTY.findall(text))
        recorded = sum(1 for key in covers if key[0] == path.name)
        if recorded < properties:
            errors.append(f"{path.name} holds {properties} cover properties and left {recorded} "
                          "points")

    for run in args.left_out:
        print(f"left out: run {run}, listed as known to fail")

    if line_figure < args.min_lines:
        errors.append(f"line coverage {line_figure:.1f} % is below {args.min_lines:.0f} %")
    if branch_figure < args.min_branches:
        errors.append(f"branch coverage {branch_figure:.1f} % is below {args.min_branches:.0f} %")
    if unhit:
        errors.append(f"{unhit} of {len(covers)} cover points not hit")
    print()
    for error in errors:
        print(f"coverage: {error}")
    print("coverage: " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
