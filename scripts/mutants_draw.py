#!/usr/bin/env python3.11
"""Draw one-line RTL mutants with shuf and append them to the mutant table.

Candidate lines are the statement lines of the RTL (every .sv file of
rtl/chn_acl.f except the packages, so the top's port hookups too) on which one of OPERATORS
changes the code. Declarations, port lists, loop and generate headers,
elaboration checks and comments are never candidates.

A candidate is control when the signal it assigns, or for an if or case line
its condition, has a name part in CONTROL_WORDS (valid, ready, credit, pointer,
counter, level, FSM step, enable, full, empty, push, pop, load, accept, busy,
done, init and the like). A continuation line is classed by the statement it
continues, and every statement inside a case on a control signal (the engine
FSM) is control. Every other candidate is datapath.

The control and datapath pools are listed in file and line order and each is
drawn with shuf, whose --random-source is a byte stream made from the draw
seed, so a draw is reproducible. Each drawn line gets the first operator of
OPERATORS that changes it. Rows are only ever appended; a later draw skips
the lines already in the table.

With --cover the draw brings every unit file to MIN_ROWS rows and every group
of GROUPS to its minimum instead. Each file or group short of rows is drawn
from its own pool, in which a control line is listed twice and a line that
carries one of the INVARIANTS three times as often, so shuf picks those lines
more often.

Every branch of the file and line patterns of GROUPS, INVARIANTS and
KEYWORD_TESTS must match at least one unit file and one candidate line, or the
script stops before it draws or lists anything.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FILELIST = os.path.join(ROOT, "rtl", "chn_acl.f")
EXCLUDED = {"rtl/chn_h3_pkg.sv"}
PER_CLASS = 15
MIN_ROWS = 3

# files as a pattern, rows the group needs
GROUPS = {
    "update engine": (r"chn_update_engine|chn_eng_", 6),
    "key extractor": (r"chn_key_extract|chn_ext_", 6),
    "tuple table": (r"chn_tuple_table|chn_write_forward|chn_ram_1r1w", 6),
    "overflow": (r"chn_overflow", 6),
    "resolver": (r"chn_resolver", 6),
    "result queue": (r"chn_result\.", 6),
}

# lines that carry the invariants: files as a pattern, code as a pattern
INVARIANTS = [
    (r"chn_update_engine|chn_eng_", r"move_|gen|shadow|drain"),
    (r"chn_write_forward", r"write_en_q|eng_tbl_wr\.en"),
    (r"chn_tuple_table", r"forward|write_row_q|key_replaced"),
    (r"chn_resolver", r"right_wins|prio|rule"),
    (r"chn_admission", r"credit"),
    (r"", r"\bgen\b|_gen|gen_s|\.gen\b"),
]

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver"]

HEADER = [
    "# Mutant table. Every row is a deliberate test bug: a one-line fault that is",
    "# applied only to a copy of the RTL by scripts/mutants_run.py, never to the",
    "# product. Rows are drawn by scripts/mutants_draw.py and only appended. A row",
    "# leaves the table only when it does not build or its line is gone.",
    "# Columns (tab separated): " + " ".join(COLUMNS),
    "# waiver is empty or the reason a survivor is accepted (two at most).",
]

CONTROL_WORDS = {
    "valid", "ready", "credit", "ptr", "pointer", "count", "level", "step", "en",
    "enable", "full", "empty", "push", "pop", "busy", "done", "accept", "load",
    "take", "issue", "flight", "bubble", "init", "clear", "irq", "rst", "flip", "occ",
    "occupancy", "waiting",
}

EXTRACTOR_UNITS = {"chn_ext_ip_header", "chn_ext_walk_step", "chn_key_extract"}

# default top-level test per unit, then line keywords that point elsewhere
UNIT_TESTS = {
    "chn_reset_sync": "random_lookup",
    "chn_pipe_delay": "random_lookup",
    "chn_fifo": "latency",
    "chn_admission": "latency",
    "chn_mask_hash": "random_lookup",
    "chn_ram_1r1w": "random_lookup",
    "chn_tuple_table": "random_lookup",
    "chn_overflow": "random_lookup",
    "chn_resolver": "random_lookup",
    "chn_result": "latency",
    "chn_eng_kick_path": "random_lookup",
    "chn_update_engine": "random_lookup",
    "chn_csr": "random_lookup",
}
KEYWORD_TESTS = [
    (r"irq", "irq_status_level"),
    (r"cmd_full|cmd_push|cmd_pop|SLVERR|write_resp|sts_full|sts_push", "cmd_fifo_full"),
    (r"bubble|probe_waiting|drain|sync|gen_flip|gen_q|STEP_SYNC|STEP_DRAIN", "commit_midflight"),
    (r"credit|m_res_tready|output_free|queue_", "latency"),
]

SKIP_START = re.compile(
    r"^\s*(module|endmodule|import|localparam|parameter|typedef|input|output|inout|"
    r"logic|genvar|function|endfunction|return|for|begin|end|endcase|default:\s*;|"
    r"always\w*|initial|/\*|\$error)(?![\w$])")
DECLARATION = re.compile(r"^\s*[a-z]\w*_(t|e)\s+(\[|\w)|^\s*(row_t|word_t)\s")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([\w\.\[\]\+\-\*:' ]+?)\s*(<=|=|\|=|\^=)\s")
IF_LINE = re.compile(r"^\s*(end\s+else\s+|else\s+)?if\s*\(")
CASE_LINE = re.compile(r"^\s*(unique\s+|priority\s+)?case\s*\(")
PORT_LINE = re.compile(r"^\s*\.(\w+)\s*\(")
LABEL_LINE = re.compile(r"^\s*[\w'(), ]+:\s+(\w[\w\.\[\]]*)\s*=")
TERMINATORS = (";", "begin", "end", "else", "endcase", ":")


# ---------------------------------------------------------------------------
# OPERATORS
# ---------------------------------------------------------------------------
def op_if_invert(code):
    match = IF_LINE.match(code)
    if not match:
        return None
    start = code.index("(", match.start())
    depth = 0
    for position in range(start, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start + 1:position]
                return code[:start] + "(!(" + condition + "))" + code[position + 1:]
    return None


def replace_first(pattern, replacement):
    def operator(code):
        new = re.sub(pattern, replacement, code, count=1)
        return new if new != code else None
    return operator


def op_const_flip(code):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    flipped = "1'b0" if match.group(0) == "1'b1" else "1'b1"
    return code[:match.start()] + flipped + code[match.end():]


def op_ternary_swap(code):
    if code.count("?") != 1 or code.count(" : ") != 1 or not code.rstrip().endswith(";"):
        return None
    question = code.index(" ? ")
    colon = code.index(" : ", question)
    end = code.rstrip().rindex(";")
    then_arm = code[question + 3:colon]
    else_arm = code[colon + 3:end]
    if then_arm.count("(") != then_arm.count(")") or else_arm.count("(") != else_arm.count(")"):
        return None
    return code[:question + 3] + else_arm + " : " + then_arm + code[end:]


OPERATORS = [
    ("if_invert", op_if_invert),
    ("eq_to_ne", replace_first(r" == ", " != ")),
    ("ne_to_eq", replace_first(r" != ", " == ")),
    ("lt_to_le", replace_first(r" < ", " <= ")),
    ("gt_to_ge", replace_first(r" > ", " >= ")),
    ("ge_to_gt", replace_first(r" >= ", " > ")),
    ("and_to_or", replace_first(r" && ", " || ")),
    ("or_to_and", replace_first(r" \|\| ", " && ")),
    ("inc_to_dec", replace_first(r" \+ 1'b1", " - 1'b1")),
    ("const_flip", op_const_flip),
    ("plus_to_minus", replace_first(r" \+ ", " - ")),
    ("minus_to_plus", replace_first(r" - ", " + ")),
    ("index_offset_drop", replace_first(r"\[(\w+)\s*[-+]\s*1\]", r"[\1]")),
    ("ternary_swap", op_ternary_swap),
    ("not_drop", replace_first(r"!(?!=)(?=[\w(])", "")),
    ("bitand_to_or", replace_first(r" & ", " | ")),
    ("bitor_to_and", replace_first(r" \| ", " & ")),
    ("invert_drop", replace_first(r"~(?=[\w(])", "")),
    ("zero_fill_flip", replace_first(r"(?<![\w'])'0\b", "'1")),
    ("reduce_and_to_or", replace_first(r"= &(?=\w)", "= |")),
    ("index_to_zero", replace_first(r"\[([a-z_]\w*)\]", "[0]")),
]


def mutate(line):
    """First operator that changes the code part of the line, with the new line."""
    code, comment = split_comment(line)
    for name, operator in OPERATORS:
        new_code = operator(code)
        if new_code is not None and new_code != code:
            return name, new_code + comment
    return None, None


# ---------------------------------------------------------------------------
# CANDIDATES
# ---------------------------------------------------------------------------
def split_comment(line):
    position = line.find("//")
    if position < 0:
        return line, ""
    return line[:position].rstrip(), line[len(line[:position].rstrip()):]


def is_control(context):
    parts = re.split(r"[^A-Za-z0-9]+", context.lower())
    return any(part in CONTROL_WORDS or part.endswith(("valid", "ready")) for part in parts)


def statements(lines):
    """Group the body lines of a module into statements: (first line number, lines)."""
    groups = []
    current = []
    in_header = False
    for number, line in enumerate(lines, start=1):
        code = split_comment(line)[0].strip()
        if code.startswith("module "):
            in_header = True
        if in_header:
            in_header = not code.startswith(");")
            continue
        if not code or code.startswith(("/*", "*")):
            continue
        current.append((number, line))
        if code.endswith(TERMINATORS) or CASE_LINE.match(code) or re.search(r"begin\s*:\s*\w+$", code):
            groups.append(current)
            current = []
    if current:
        groups.append(current)
    return groups


def statement_context(group):
    """What a statement is classed by, or None when it is no candidate statement."""
    first = split_comment(group[0][1])[0]
    text = " ".join(split_comment(line)[0].strip() for _, line in group)
    if re.search(r"begin\s*:\s*g_", text) or "$error" in text:
        return None
    if IF_LINE.match(first) or CASE_LINE.match(first):
        return text[text.index("("):]
    if SKIP_START.match(first) or DECLARATION.match(first):
        return None
    match = LABEL_LINE.match(first)
    if match:
        return match.group(1)
    match = ASSIGNMENT.match(first)
    if match:
        return match.group(2)
    return None


def candidates(path):
    rows = []
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    control_cases = []  # one entry per open case statement
    for group in statements(lines):
        first = split_comment(group[0][1])[0].strip()
        if first.startswith("endcase") and control_cases:
            control_cases.pop()
        context = statement_context(group)
        if CASE_LINE.match(first):
            control_cases.append(is_control(context))
            continue
        # port connections of an instance, each classed by its port
        ports = {number: PORT_LINE.match(line) for number, line in group}
        if context is None and not any(ports.values()):
            continue
        for number, line in group:
            if context is None and not ports[number]:
                continue
            control = is_control(context or ports[number].group(1)) or any(control_cases)
            operator, new = mutate(line)
            if operator is None:
                continue
            rows.append({
                "file": path,
                "line": number,
                "class": "control" if control else "datapath",
                "operator": operator,
                "old": line,
                "new": new,
            })
    return rows


def unit_files():
    files = []
    with open(FILELIST) as handle:
        for entry in handle:
            entry = entry.strip()
            if not entry.endswith(".sv") or entry in EXCLUDED or entry.endswith("_pkg.sv"):
                continue
            files.append(entry)
    return files


def unit_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def test_for(unit, line):
    if unit in EXTRACTOR_UNITS:
        return "ext_tb"
    for pattern, test in KEYWORD_TESTS:
        if re.search(pattern, split_comment(line)[0]):
            return test
    return UNIT_TESTS.get(unit, "random_lookup")


# ---------------------------------------------------------------------------
# PATTERN CHECK
# ---------------------------------------------------------------------------
def branches(pattern):
    """Top-level alternatives of a pattern."""
    parts = []
    start = 0
    depth = 0
    escaped = False
    for position, char in enumerate(pattern):
        if escaped:
            escaped = False
        elif char == "\\":
            escaped = True
        elif char in "([":
            depth += 1
        elif char in ")]":
            depth -= 1
        elif char == "|" and depth == 0:
            parts.append(pattern[start:position])
            start = position + 1
    return parts + [pattern[start:]]


def check_patterns(rows):
    """Stop on a branch of a file or line pattern that matches nothing."""
    files = unit_files()
    routed = [path for path in files if unit_of(path) not in EXTRACTOR_UNITS]
    checks = [(f"group {name}", pattern, None, files) for name, (pattern, _) in GROUPS.items()]
    checks += [("invariant", pattern, code, files) for pattern, code in INVARIANTS]
    checks += [(f"test {test}", "", code, routed) for code, test in KEYWORD_TESTS]
    for kind, files_pattern, code, scope in checks:
        for branch in branches(files_pattern):
            if not any(re.search(branch, path) for path in scope):
                sys.exit(f"mutants_draw: {kind} file pattern {branch!r} matches no file of "
                         f"{os.path.relpath(FILELIST, ROOT)}")
        if code is None:
            continue

        paths = [path for path in scope if re.search(files_pattern, path)]
        lines = [split_comment(row["old"])[0] for row in rows if row["file"] in paths]
        named = ", ".join(paths) if files_pattern else "any unit file"
        for branch in branches(code):
            if not any(re.search(branch, line) for line in lines):
                sys.exit(f"mutants_draw: {kind} pattern {branch!r} matches no candidate line "
                         f"of {named}")


# ---------------------------------------------------------------------------
# TABLE
# ---------------------------------------------------------------------------
def read_table():
    rows = []
    comments = []
    if not os.path.exists(TABLE):
        return rows, comments
    with open(TABLE) as handle:
        for line in handle.read().split("\n"):
            if not line:
                continue
            if line.startswith("#"):
                comments.append(line)
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows, comments


def weight(row):
    invariant = any(re.search(files, row["file"]) and re.search(code, split_comment(row["old"])[0])
                    for files, code in INVARIANTS)
    return (2 if row["class"] == "control" else 1) * (3 if invariant else 1)


def cover_draw(existing, by_key, pools, seed):
    """Keys that bring every file to MIN_ROWS and every group to its rows."""
    counts = {}
    for row in existing:
        counts[row["file"]] = counts.get(row["file"], 0) + 1
    free = {key for keys in pools.values() for key in keys}
    drawn = []

    def draw(name, keys, count):
        keys = [key for key in keys if key in free]
        if count <= 0:
            return
        if len(keys) < count:
            print(f"mutants_draw: {name} has {len(keys)} candidates for {count} rows")
        listing = [key for key in keys for _ in range(weight(by_key[key]))]
        with tempfile.NamedTemporaryFile(suffix=".bin", delete=False) as handle:
            source = handle.name
        random_source(f"{seed}:{name}", source)
        try:
            order = shuf(listing, len(listing), source)
        finally:
            os.unlink(source)
        for key in list(dict.fromkeys(order))[:count]:
            free.discard(key)
            drawn.append(key)
            counts[by_key[key]["file"]] = counts.get(by_key[key]["file"], 0) + 1

    files = unit_files()
    for path in files:
        draw(path, [key for key in by_key if by_key[key]["file"] == path],
             MIN_ROWS - counts.get(path, 0))
    for name, (pattern, rows) in GROUPS.items():
        members = [path for path in files if re.search(pattern, path)]
        draw(name, [key for key in by_key if by_key[key]["file"] in members],
             rows - sum(counts.get(path, 0) for path in members))
    return drawn


def located(row):
    """Line of a table row now: the copy of its old text nearest the drawn number."""
    path = os.path.join(ROOT, row["file"])
    number = int(row["line"])
    if not os.path.exists(path):
        return number
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return min(matches, key=lambda match: abs(match - number)) if matches else number


def random_source(seed, path, size=1 << 20):
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def shuf(items, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(items) + "\n")
        listing = handle.name
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", listing],
            check=True, capture_output=True, text=True)
    finally:
        os.unlink(listing)
    return [item for item in result.stdout.split("\n") if item]


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--draw", default="draw1", help="draw name, also the seed")
    parser.add_argument("--control", type=int, default=PER_CLASS, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=PER_CLASS, help="datapath lines to draw")
    parser.add_argument("--list", action="store_true", help="print the candidate pools only")
    parser.add_argument("--cover", action="store_true",
                        help="draw up to the rows every file and group needs")
    args = parser.parse_args()

    existing, comments = read_table()
    if any(line.startswith(f"# draw {args.draw} ") for line in comments):
        sys.exit(f"mutants_draw: draw {args.draw} is already in the table")
    taken = {(row["file"], str(located(row))) for row in existing}

    pools = {"control": [], "datapath": []}
    by_key = {}
    for path in unit_files():
        for row in candidates(path):
            key = f"{row['file']}:{row['line']}"
            by_key[key] = row
            if (row["file"], str(row["line"])) not in taken:
                pools[row["class"]].append(key)
    check_patterns(list(by_key.values()))

    if args.list:
        for kind, keys in pools.items():
            for key in keys:
                row = by_key[key]
                print(f"{kind}\t{key}\t{row['operator']}\t{row['old'].strip()}")
        return

    seed = f"chenango-acl mutants {args.draw}"
    if args.cover:
        keys = cover_draw(existing, by_key, pools, seed)
        drawn = {kind: [key for key in keys if by_key[key]["class"] == kind] for kind in pools}
    else:
        with tempfile.NamedTemporaryFile(suffix=".bin", delete=False) as handle:
            source = handle.name
        random_source(seed, source)
        try:
            counts = {"control": args.control, "datapath": args.datapath}
            drawn = {kind: shuf(keys, counts[kind], source) if counts[kind] else []
                     for kind, keys in pools.items()}
        finally:
            os.unlink(source)

    # ids of rows that left the table are never given out again
    text = open(TABLE).read() if os.path.exists(TABLE) else ""
    used = [int(number) for number in re.findall(r"\bM(\d+)\b", text)]
    next_id = 1 + max(used or [0])
    new_rows = []
    for kind in ("control", "datapath"):
        for key in sorted(drawn[kind], key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
            row = by_key[key]
            unit = unit_of(row["file"])
            new_rows.append([
                f"M{next_id:02d}", row["file"], str(row["line"]), unit, kind, row["operator"],
                row["old"], row["new"], test_for(unit, row["old"]), "",
            ])
            next_id += 1

    for row in new_rows:
        if any("\t" in field for field in row):
            sys.exit(f"mutants_draw: tab in {row[1]}:{row[2]}")

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    fresh = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write(f"# draw {args.draw} seed '{seed}'{' (cover, weighted)' if args.cover else ''}: "
                     f"{len(drawn['control'])} of {len(pools['control'])} control and "
                     f"{len(drawn['datapath'])} of {len(pools['datapath'])} datapath candidates\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"mutants_draw: {len(new_rows)} rows appended to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
