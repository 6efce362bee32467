#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def parse_data(path):
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise SystemExit(f"{path}:{number}: unparsed line: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise SystemExit(f"{path}:{number}: unparsed field: {item[:40]}")
            fields[key] = value
        for key in ("f", "l", "t", "o", "h"):
            if key not in fields:
                raise SystemExit(f"{path}:{number}: point without field {key}")
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        raise SystemExit(f"{path}: no coverage points")
    return points


def parse_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise SystemExit(f"{path}:{number}: expected file, construct and reason separated by tabs")
        pattern, construct, reason = (field.strip() for field in fields)
        kind, _, text = construct.partition(":")
        kind, _, arm = kind.partition("/")
        if kind == "line":
            selector = (kind, re.compile(text))
        elif kind == "cover":
            selector = (kind, re.compile(text))
        elif kind == "range":
            start, separator, end = text.partition(" .. ")
            if not separator:
                raise SystemExit(f"{path}:{number}: a range is written 'range:<start> .. <end>'")
            selector = (kind, re.compile(start), re.compile(end))
        else:
            raise SystemExit(f"{path}:{number}: unknown construct {kind}")
        rules.append({"number": number, "pattern": pattern, "selector": selector, "arm": arm, "reason": reason,
                      "used": 0})
    return rules


def excluded_lines(rule, source):
    selector = rule["selector"]
    lines = set()
    if selector[0] == "line":
        for number, text in enumerate(source, 1):
            if selector[1].search(text):
                lines.add(number)
    else:
        start = None
        for number, text in enumerate(source, 1):
            if start is None and selector[1].search(text):
                start = number
            if start is not None:
                lines.add(number)
                if number != start and selector[2].search(text):
                    start = None
    return lines


def unit_of(path):
    parts = Path(path).parts
    return "rtl" if len(parts) == 2 else "/".join(parts[:2])


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point figures from merged Verilator data.")
    parser.add_argument("data", help="merged coverage data (verilator_coverage --write)")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--checkers", default="dv/sva/cw_sva.f", help="file list of the bound checkers")
    parser.add_argument("--missed", help="write every missed point here")
    args = parser.parse_args()

    points = parse_data(Path(args.data))
    rules = parse_exclusions(ROOT / args.exclusions)

    # code points of rtl files, merged over instances and builds
    code = {}
    covers = defaultdict(int)
    for point in points:
        kind = point["t"]
        if kind == "user":
            covers[point["o"]] += point["count"]
            continue
        if kind not in ("line", "branch"):
            raise SystemExit(f"unexpected coverage type {kind} in {args.data}")
        if not point["f"].startswith("rtl/"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), kind, point["o"])
        code[key] = code.get(key, 0) + point["count"]

    # exclusions by construct, each must still match some point
    sources = {}
    excluded = set()
    for path in sorted({key[0] for key in code}):
        if not (ROOT / path).exists():
            raise SystemExit(f"{path}: named in the data but not found")
        sources[path] = (ROOT / path).read_text().splitlines()
    for rule in rules:
        if rule["selector"][0] == "cover":
            continue
        for path, source in sources.items():
            if not fnmatch.fnmatch(path, rule["pattern"]):
                continue
            lines = excluded_lines(rule, source)
            for key in code:
                if key[0] == path and key[1] in lines and rule["arm"] in ("", key[4]):
                    excluded.add(key)
                    rule["used"] += 1

    # figures per unit folder
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in code.items():
        if key in excluded:
            continue
        figures = table[unit_of(key[0])][key[3]]
        figures[1] += 1
        if count:
            figures[0] += 1
        else:
            missed.append(key)
    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'unit':<16} {'lines':>17} {'branches':>17}")
    for unit in sorted(table):
        row = table[unit]
        cells = []
        for kind in ("line", "branch"):
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:>5}/{count:<5} {100.0 * hit / count if count else 0:5.1f}%")
        print(f"{unit:<16} {cells[0]:>17} {cells[1]:>17}")
    result = {}
    cells = []
    for kind in ("line", "branch"):
        hit, count = total[kind]
        if not count:
            raise SystemExit(f"no {kind} points in the rtl files")
        result[kind] = 100.0 * hit / count
        cells.append(f"{hit:>5}/{count:<5} {result[kind]:5.1f}%")
    print(f"{'total':<16} {cells[0]:>17} {cells[1]:>17}")
    print(f"excluded: {len(excluded)} points by {len(rules)} rules")

    # cover points of the bound checkers
    names = []
    for line in (ROOT / args.checkers).read_text().split():
        names += COVER_LABEL.findall((ROOT / line).read_text())
    if not names:
        raise SystemExit(f"no cover points in the checkers of {args.checkers}")
    if len(set(names)) != len(names):
        raise SystemExit("cover point names are not unique")
    # a cover point is excluded by its name in a checker file of the pattern
    excluded_covers = {}
    for rule in rules:
        if rule["selector"][0] != "cover":
            continue
        for line in (ROOT / args.checkers).read_text().split():
            if not fnmatch.fnmatch(line, rule["pattern"]):
                continue
            for name in COVER_LABEL.findall((ROOT / line).read_text()):
                if rule["selector"][1].fullmatch(name):
                    excluded_covers[name] = rule
                    rule["used"] += 1
    stale = [rule for rule in rules if not rule["used"]]
    for rule in stale:
        print(f"exclusion {rule['number']} ({rule['pattern']}) matches no point")

    print("cover points:")
    unhit = []
    contradicted = []
    for name in names:
        if name in excluded_covers:
            if covers.get(name):
                print(f"  {name:<28} {covers[name]}, but excluded by rule {excluded_covers[name]['number']}")
                contradicted.append(name)
            else:
                print(f"  {name:<28} excluded: {excluded_covers[name]['reason']}")
        elif name not in covers:
            print(f"  {name:<28} missing from the data")
            unhit.append(name)
        elif covers[name]:
            print(f"  {name:<28} {covers[name]}")
        else:
            print(f"  {name:<28} not hit")
            unhit.append(name)
    unknown = sorted(set(covers) - set(names))
    for name in unknown:
        print(f"  {name:<28} in the data but not in the checkers")

    if args.missed:
        with open(args.missed, "w") as out:
            for key in sorted(missed):
                line = sources[key[0]][key[1] - 1].strip() if key[1] <= len(sources[key[0]]) else ""
                out.write(f"{key[0]}:{key[1]} {key[3]} {key[4]}: {line}\n")

    failed = False
    for kind in ("line", "branch"):
        verdict = "met" if result[kind] >= TARGET else "missed"
        print(f"{kind} coverage {result[kind]:.1f}% (target {TARGET:.0f}%, {verdict})")
        failed |= result[kind] < TARGET
    hit = len(names) - len(unhit) - len(excluded_covers)
    print(f"cover points: {hit} of {len(names)} hit, {len(excluded_covers)} excluded")
    return 1 if failed or unhit or stale or unknown or contradicted else 0


if __name__ == "__main__":
    sys.exit(main())
