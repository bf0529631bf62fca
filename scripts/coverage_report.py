#!/usr/bin/env python3
"""Report merged Verilator coverage per RTL file and check it against the exclusions.

Line and branch points are summed over instances and sizes, so a point is hit
when any instance at any size reached it. Every cover statement that the "Cover
points" table of the verification plan names is printed with its hits, every
bin of a named covergroup with its own. The exit status is non-zero on a missed
point that no exclusion lists, on a plan cover point that is missing or never
hit, on an exclusion whose line has no missed point, and on any line of the
data, the plan or the exclusion file that cannot be read.
"""

import argparse
import collections
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"``((?:c|cg)_[^`]+)``")
PLAN_SECTION = "Cover points"
DEFAULT_PLAN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "doc",
                            "verification.rst")
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")


def read_points(path):
    points = collections.OrderedDict()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                raise SystemExit(f"{path}:{number}: unreadable coverage record")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("t", "")
            if kind in COVER_TYPES:
                # A cover statement is one point, summed over its instances and benches
                if kind == "user":
                    name = fields.get("o", "")
                else:
                    name = fields.get("h", "")
                key = (kind, fields.get("f", ""), int(fields.get("l", 0)), name)
            else:
                name = fields.get("o", "")
                key = (kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), name)
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[1].isdigit():
                raise SystemExit(f"{path}:{number}: expected 'file line reason'")
            exclusions.append((fields[0], int(fields[1]), fields[2]))
    return exclusions


def read_plan(path):
    # Cover statement names of the plan's "Cover points" section, in table order
    with open(path, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    start = None
    for number in range(len(text) - 1):
        if text[number].strip() == PLAN_SECTION and re.fullmatch(r"-{3,}", text[number + 1].strip()):
            start = number + 2
            break
    if start is None:
        raise SystemExit(f"{path}: no section '{PLAN_SECTION}'")
    names = []
    for number in range(start, len(text)):
        following = text[number + 1].strip() if number + 1 < len(text) else ""
        if text[number].strip() and re.fullmatch(r"[-=~]{3,}", following):
            break
        for name in PLAN_NAME.findall(text[number]):
            if name not in names:
                names.append(name)
    if not names:
        raise SystemExit(f"{path}: section '{PLAN_SECTION}' names no cover statement")
    return names


def plan_points(name, covers):
    # A covergroup owns every bin under its name, a cover property is matched by its label
    if name.startswith("cg_"):
        return [(key, count) for key, count in covers if key[3].startswith(name + ".")]
    return [(key, count) for key, count in covers if key[0] == "user" and key[3] == name]


def toggle_signal(name):
    # "hash_tbl_row_s19[3][1][45]:0->1" gives the signal and the bit with its edge
    signal, _, edge = name.rpartition(":")
    base = signal.split("[", 1)[0]
    return base, signal[len(base):] + " " + edge


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", default=DEFAULT_PLAN, help="verification plan (reStructuredText)")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    with open(args.rtl) as handle:
        rtl_files = [line.strip() for line in handle if line.strip()]
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    plan = read_plan(args.plan)
    excluded = {(file, line) for file, line, _ in exclusions}
    if not points:
        raise SystemExit(f"{args.data}: no coverage points")

    lines = []
    failures = []
    missed_lines = set()

    # CODE COVERAGE PER FILE
    lines.append("Line and branch coverage per RTL file (hit/total, excluded)")
    for file in rtl_files:
        own = sorted((key, count) for key, count in points.items()
                     if key[0] in CODE_TYPES and key[1] == file)
        hit = sum(1 for _, count in own if count)
        waived = sum(1 for key, count in own if not count and (file, key[2]) in excluded)
        lines.append(f"{file}: {hit}/{len(own)} hit, {waived} excluded")
        for (kind, _, line, _, name), count in own:
            if count:
                continue
            missed_lines.add((file, line))
            if (file, line) in excluded:
                continue
            lines.append(f"  missed {file}:{line} {kind} {name}")
            failures.append(f"{file}:{line} {kind} {name} never reached")

    # TOGGLE COVERAGE
    toggles = [(key, count) for key, count in points.items() if key[0] == "toggle"]
    lines.append("")
    lines.append("Toggle coverage of the top ports and interconnect (hit/total, excluded)")
    if not toggles:
        failures.append("no toggle points in the data")
    for file in sorted({key[1] for key, _ in toggles}):
        own = sorted((key, count) for key, count in toggles if key[1] == file)
        hit = sum(1 for _, count in own if count)
        waived = sum(1 for key, count in own if not count and (file, key[2]) in excluded)
        lines.append(f"{file}: {hit}/{len(own)} hit, {waived} excluded")
        signals = collections.OrderedDict()
        for (_, _, line, _, name), count in own:
            if count:
                continue
            missed_lines.add((file, line))
            if (file, line) in excluded:
                continue
            base, bit = toggle_signal(name)
            signals.setdefault((line, base), []).append(bit)
        for (line, base), bits in signals.items():
            shown = ", ".join(bits[:8]) + (f", ... ({len(bits)} in all)" if len(bits) > 8 else "")
            lines.append(f"  missed {file}:{line} {base}: {shown}")
            failures.append(f"{file}:{line} {base}: {len(bits)} toggles never seen")

    # TEST-PLAN COVER POINTS
    covers = sorted((key, count) for key, count in points.items() if key[0] in COVER_TYPES)
    planned = set()
    lines.append("")
    lines.append("Test-plan cover points (hits)")
    for name in plan:
        own = plan_points(name, covers)
        planned.update(key for key, _ in own)
        if not own:
            lines.append(f"{name}: not in the data")
            failures.append(f"plan cover point {name} is not in the coverage data")
            continue
        if name.startswith("cg_"):
            for (_, file, line, bin_name), count in own:
                lines.append(f"{bin_name}: {count}")
                if not count:
                    failures.append(f"plan cover point {bin_name} never hit")
            continue
        total = sum(count for _, count in own)
        where = ", ".join(sorted({f"{file}:{line}" for (_, file, line, _), _ in own}))
        lines.append(f"{name}: {total} ({where})")
        if not total:
            failures.append(f"plan cover point {name} never hit")

    # OTHER COVER STATEMENTS
    lines.append("")
    lines.append("Other cover statements (hits)")
    others = [(key, count) for key, count in covers if key not in planned]
    if not others:
        failures.append("no cover statements of the checkers in the data")
    for (kind, file, line, name), count in others:
        if count:
            lines.append(f"{file}:{line} {name}: {count}")
            continue
        missed_lines.add((file, line))
        if (file, line) in excluded:
            lines.append(f"{file}:{line} {name}: 0, excluded")
            continue
        lines.append(f"{file}:{line} {name}: 0")
        failures.append(f"cover point {file}:{line} {name} never hit")

    # STALE EXCLUSIONS
    for file, line, reason in exclusions:
        if (file, line) not in missed_lines:
            failures.append(f"exclusion {file}:{line} matches no missed point ({reason})")

    lines.append("")
    lines.extend(f"FAIL {text}" for text in failures)
    lines.append(f"coverage: {len(failures)} failures")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
