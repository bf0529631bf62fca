#!/usr/bin/env python3
"""Check merged Verilator coverage against the exclusion file and the test plan's cover points."""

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
CODE_KINDS = ("line", "branch")
KINDS = CODE_KINDS + ("toggle", "user", "covergroup")
SIGNAL_PART = re.compile(r"\.?([A-Za-z_][A-Za-z0-9_$]*)|\[(\d+)(?::(\d+))?\]")


def fail(message):
    raise SystemExit(f"coverage: {message}")


def read_points(path):
    # Points are summed over instances, so the key leaves out the hierarchy
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: unreadable coverage record")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("t", "")
            if kind not in KINDS:
                fail(f"{path}:{number}: unknown point type '{kind}'")
            file, line = fields.get("f", ""), int(fields.get("l", 0))
            if kind == "user":
                key = (kind, file, line, fields.get("o", ""))
            elif kind == "covergroup":
                key = (kind, file, line, fields.get("h", ""))
            else:
                key = (kind, file, line, int(fields.get("n", 0)), fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def parse_signal(text):
    # "sa[3].row[7:5]" gives ("sa", (3, 3), "row", (5, 7)), a bit range as (low, high)
    parts, position = [], 0
    while position < len(text):
        match = SIGNAL_PART.match(text, position)
        if not match or (match.group(0).startswith(".") and not parts):
            return None
        if match.group(1):
            parts.append(match.group(1))
        else:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) is not None else high
            parts.append((min(low, high), max(low, high)))
        position = match.end()
    return tuple(parts) if parts and isinstance(parts[0], str) else None


def signal_matches(pattern, signal):
    if len(pattern) != len(signal):
        return False
    for want, have in zip(pattern, signal):
        if isinstance(want, str) != isinstance(have, str):
            return False
        if isinstance(want, str) and want != have:
            return False
        if not isinstance(want, str) and not want[0] <= have[0] <= want[1]:
            return False
    return True


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            kind = text.split(None, 1)[0]
            where = f"{path}:{number}"
            if kind == "cover":
                fields = text.split(None, 2)
                if len(fields) < 3:
                    fail(f"{where}: expected 'cover name reason'")
                exclusions.append({"where": where, "kind": kind, "name": fields[1],
                                   "reason": fields[2]})
                continue
            fields = text.split(None, 4)
            if kind not in CODE_KINDS + ("toggle",) or len(fields) < 5 or not fields[2].isdigit():
                fail(f"{where}: expected 'line|branch|toggle file line point reason' or 'cover name reason'")
            entry = {"where": where, "kind": kind, "file": fields[1], "line": int(fields[2]),
                     "point": fields[3], "reason": fields[4]}
            if kind == "toggle":
                entry["signal"] = parse_signal(fields[3])
                if entry["signal"] is None:
                    fail(f"{where}: unreadable signal '{fields[3]}'")
            exclusions.append(entry)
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
        fail(f"{path}: no section '{PLAN_SECTION}'")
    names = []
    for number in range(start, len(text)):
        following = text[number + 1].strip() if number + 1 < len(text) else ""
        if text[number].strip() and re.fullmatch(r"[-=~]{3,}", following):
            break
        for name in PLAN_NAME.findall(text[number]):
            if name not in names:
                names.append(name)
    if not names:
        fail(f"{path}: section '{PLAN_SECTION}' names no cover statement")
    return names


def toggle_signal(name):
    # "hash_tbl_row_s19[3][1][7]:0->1" gives the parsed signal and the edge
    signal, _, edge = name.rpartition(":")
    return parse_signal(signal), signal, edge


def excluded_points(entry, points):
    kind = entry["kind"]
    if kind in CODE_KINDS:
        return [key for key in points if key[0] == kind and key[1] == entry["file"]
                and key[2] == entry["line"] and key[4] == entry["point"]]
    if kind == "toggle":
        return [key for key in points if key[0] == "toggle" and key[1] == entry["file"]
                and key[2] == entry["line"]
                and signal_matches(entry["signal"], toggle_signal(key[4])[0] or ())]
    return [key for key in points if key[0] in ("user", "covergroup") and key[3] == entry["name"]]


def plan_points(name, points):
    # A covergroup owns every bin under its name, a cover property is matched by its label
    if name.startswith("cg_"):
        return sorted(key for key in points if key[0] == "covergroup" and key[3].startswith(name + "."))
    return sorted(key for key in points if key[0] == "user" and key[3] == name)


def summary(kind, keys, points, waived):
    hit = sum(1 for key in keys if points[key])
    excluded = sum(1 for key in keys if key in waived)
    missed = len(keys) - hit - excluded
    return f"{kind}: {hit:,}/{len(keys):,} hit, {excluded:,} excluded, {missed:,} missed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", default=DEFAULT_PLAN, help="verification plan (reStructuredText)")
    parser.add_argument("--toggle", action="store_true", help="the data hold toggle points")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    with open(args.rtl) as handle:
        rtl_files = [line.strip() for line in handle if line.strip()]
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    plan = read_plan(args.plan)
    if not points:
        fail(f"{args.data}: no coverage points")

    lines = []
    failures = []
    code = sorted(key for key in points if key[0] in CODE_KINDS and key[1] in rtl_files)
    toggles = sorted(key for key in points if key[0] == "toggle")
    covers = sorted(key for key in points if key[0] in ("user", "covergroup"))
    outside = sum(1 for key in points if key[0] in CODE_KINDS and key[1] not in rtl_files)
    if not code:
        failures.append("no line or branch points of the RTL in the data")
    if args.toggle and not toggles:
        failures.append("no toggle points in the data")
    if not args.toggle and toggles:
        failures.append("toggle points in the data, but --toggle was not given")

    # EXCLUSIONS
    waived = set()
    unchecked = []
    for entry in exclusions:
        label = entry.get("name") or f"{entry['file']}:{entry['line']} {entry['point']}"
        label = f"{entry['where']} ({entry['kind']} {label})"
        if entry["kind"] == "toggle" and not args.toggle:
            unchecked.append(label)
            continue
        if entry["kind"] == "cover" and entry["name"] in plan:
            failures.append(f"exclusion {label} names a cover point of the test plan")
            continue
        scope = toggles if entry["kind"] == "toggle" else covers if entry["kind"] == "cover" else code
        matched = excluded_points(entry, scope)
        hit = [key for key in matched if points[key]]
        if not matched:
            failures.append(f"exclusion {label} matches no point")
        elif hit:
            shown = ", ".join(str(key[-1]) for key in hit[:4]) + (", ..." if len(hit) > 4 else "")
            failures.append(f"exclusion {label} waives {len(hit)} hit points ({shown})")
        waived.update(key for key in matched if not points[key])

    # LINES AND BRANCHES PER FILE
    lines.append("Line and branch points per RTL file (hit/total, excluded)")
    for file in rtl_files:
        own = [key for key in code if key[1] == file]
        if not own:
            continue
        hit = sum(1 for key in own if points[key])
        excluded = sum(1 for key in own if key in waived)
        lines.append(f"{file}: {hit}/{len(own)} hit, {excluded} excluded")
        for key in own:
            if not points[key] and key not in waived:
                lines.append(f"  missed {file}:{key[2]} {key[0]} {key[4]}")
                failures.append(f"{file}:{key[2]} {key[0]} {key[4]} never reached")
    if outside:
        lines.append(f"{outside} line and branch points outside the RTL file list, not checked")

    # TOGGLES
    if args.toggle:
        lines.append("")
        lines.append("Toggle points of the top's ports and interconnect")
        signals = collections.OrderedDict()
        for key in toggles:
            if points[key] or key in waived:
                continue
            parsed, signal, edge = toggle_signal(key[4])
            if parsed is None:
                failures.append(f"{key[1]}:{key[2]} unreadable toggle point {key[4]}")
                continue
            signals.setdefault((key[1], key[2], parsed[0]), []).append(signal[len(parsed[0]):] + " " + edge)
        for (file, line, base), bits in signals.items():
            shown = ", ".join(bits[:8]) + (f", ... ({len(bits)} in all)" if len(bits) > 8 else "")
            lines.append(f"  missed {file}:{line} {base}: {shown}")
            failures.append(f"{file}:{line} {base}: {len(bits)} toggles never seen")

    # TEST-PLAN COVER POINTS
    lines.append("")
    lines.append("Test-plan cover points (hits, a covergroup by its fewest bin)")
    planned = set()
    fewest = None
    plan_hit = 0
    for name in plan:
        own = plan_points(name, covers)
        planned.update(own)
        if not own:
            lines.append(f"{name}: not in the data")
            failures.append(f"plan cover point {name} is not in the coverage data")
            continue
        if name.startswith("cg_"):
            hits = min(points[key] for key in own)
            for key in own:
                lines.append(f"  {key[3]}: {points[key]}")
                if not points[key]:
                    failures.append(f"plan cover point {key[3]} never hit")
        else:
            hits = sum(points[key] for key in own)
            if not hits:
                failures.append(f"plan cover point {name} never hit")
        where = ", ".join(sorted({key[1] if name.startswith("cg_") else f"{key[1]}:{key[2]}"
                                  for key in own}))
        lines.append(f"{name}: {hits} ({where})")
        plan_hit += 1 if hits else 0
        if fewest is None or hits < fewest[0]:
            fewest = (hits, name)

    # OTHER COVER STATEMENTS
    lines.append("")
    lines.append("Other cover statements (hits)")
    others = [key for key in covers if key not in planned]
    if not others:
        failures.append("no cover statements of the checkers in the data")
    for key in others:
        state = ", excluded" if key in waived else ""
        lines.append(f"{key[1]}:{key[2]} {key[3]}: {points[key]}{state}")
        if not points[key] and key not in waived:
            failures.append(f"cover point {key[1]}:{key[2]} {key[3]} never hit")

    # SUMMARY
    lines.append("")
    lines.append("Summary")
    for kind in CODE_KINDS:
        lines.append(summary(kind, [key for key in code if key[0] == kind], points, waived))
    if args.toggle:
        lines.append(summary("toggle", toggles, points, waived))
    lines.append(summary("other cover statements", others, points, waived))
    least = f", fewest hits {fewest[0]} ({fewest[1]})" if fewest else ""
    lines.append(f"test-plan cover points: {plan_hit}/{len(plan)} hit{least}")
    if unchecked:
        lines.append(f"{len(unchecked)} toggle exclusions not checked, since the data hold no toggle points")

    lines.append("")
    lines.extend(f"FAIL {text}" for text in failures)
    lines.append(f"coverage: {len(failures)} failures")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
