#!/usr/bin/env python3.11
"""Run the mutants of dv/mutants/mutants.tsv against their tests.

Every mutant is applied to a fresh copy of rtl/ and dv/ under the build
folder, never to the repository. A mutant is KILLED when its test fails
(non-zero exit, assertion, FAIL line or the cycle watchdog), SURVIVED when
the test passes, NO-BUILD when the copy does not build and LINE-GONE when its
line no longer holds the old text. A wall-clock time-out is no kill.

The unmodified copy is built and run first for every test in use. A test
whose baseline fails cannot judge a mutant, so its rows are reported
BASELINE-FAIL and not run.

The exit status is non-zero when a row that is not waived survived, when a
row could not be judged (NO-BUILD, LINE-GONE, TIME-OUT, BASELINE-FAIL) or
when the table waives more than two rows. A waiver that starts with
"equivalent:" is an equivalence proof, dv/mutants/<id>.eqy, and does not count
as one of the two; --prove runs those proofs with eqy instead of the tests.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver"]
MAX_WAIVED = 2

EXT_SOURCES = [
    "rtl/chn_acl_pkg.sv", "rtl/chn_ext_pkg.sv", "rtl/chn_ext_ip_header.sv",
    "rtl/chn_ext_walk_step.sv", "rtl/chn_key_extract.sv", "dv/model/chn_ref_parse_pkg.sv",
    "dv/model/chn_frame_pkg.sv", "dv/model/chn_pcap_pkg.sv",
    "dv/tb/ext/chn_ext_cases_pkg.sv",
    "dv/tb/ext/chn_ext_tb_pkg.sv", "dv/tb/ext/chn_ext_if.sv", "dv/tb/ext/chn_ext_tb.sv",
]

# Smallest configuration each top-level test runs at. six_rule uses five tables,
# and cmd_fifo_full must push eight commands while the tables initialize, which
# takes ROWS_PER_WAY cycles.
TOP_PARAMS_DEFAULT = {"NUM_TABLES": 4, "ROWS_PER_WAY": 32, "OVERFLOW_ENTRIES": 16}
TOP_PARAMS = {
    "six_rule": {"NUM_TABLES": 5},
    "cmd_fifo_full": {"ROWS_PER_WAY": 128},
}


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle.read().split("\n"):
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
            rows.append(row)
    return rows


def top_params(test):
    params = dict(TOP_PARAMS_DEFAULT)
    params.update(TOP_PARAMS.get(test, {}))
    return params


def build_command(test, work):
    if test == "ext_tb":
        return ["verilator", "--binary", "--timing", "-Wall", "-Wno-fatal", "--assert", "-O2",
                "-j", "2", "--top-module", "chn_ext_tb", "--Mdir", os.path.join(work, "obj"),
                *EXT_SOURCES]
    params = [f"-G{name}={value}" for name, value in top_params(test).items()]
    sources = (sorted(glob.glob(os.path.join(work, "dv/checkers/*.sv")))
               + sorted(glob.glob(os.path.join(work, "dv/model/*.sv")))
               + sorted(glob.glob(os.path.join(work, "dv/tb/top/*.sv"))))
    sources = [os.path.relpath(source, work) for source in sources]
    # Verilator -O1 and the C++ at -O0: the C++ build dominates and every test
    # still runs in about a minute.
    return ["verilator", "--binary", "--timing", "--assert", "-O1", "-Wno-fatal", "-j", "2",
            "--top-module", "chn_tb_top", *params, "-Idv/tb/top",
            "--Mdir", os.path.join(work, "obj"),
            "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" + objcache(),
            "-f", "rtl/chn_acl.f", "-f", "rtl/sim_models.f", *sources]


def objcache():
    # ccache keys on the preprocessed source, so a hit is only ever the same C++.
    return " OBJCACHE=ccache" if shutil.which("ccache") else ""


def run_command(test, work, seed):
    if test == "ext_tb":
        return [os.path.join(work, "obj", "Vchn_ext_tb"), f"+SEED={seed}"]
    return [os.path.join(work, "obj", "Vchn_tb_top"), f"+TEST={test}", f"+SEED={seed}"]


def verdict(test, returncode, output):
    """(passed, reason) of one test run."""
    if test == "ext_tb":
        summary = re.search(r"^ext_tb: (\d+) passed, (\d+) failed", output, re.M)
        if summary and int(summary.group(2)) != 0:
            return False, f"ext_tb: {summary.group(2)} failed"
    if re.search(r"hang: no progress", output):
        return False, "cycle watchdog"
    fail = re.search(r"^TEST \S+: FAIL.*$", output, re.M)
    if fail:
        return False, fail.group(0)[:160]
    if re.search(r"Assertion failed|%Error: .*assert", output, re.I):
        return False, "assertion"
    if returncode != 0:
        error = re.search(r"^%Error.*$", output, re.M)
        return False, f"exit {returncode}" + (f" ({error.group(0)[:120]})" if error else "")
    if test == "ext_tb":
        if not (summary and int(summary.group(1)) > 0):
            return False, "no ext_tb summary"
        return True, summary.group(0)
    passed = re.search(r"^TEST \S+: PASS$", output, re.M)
    if not passed:
        return False, "no PASS line"
    return True, passed.group(0)


def locate(row, root=ROOT):
    """(line index, None) for the row's old text, or (None, why not).

    Edits above a drawn line move it, so a line whose text has moved within its
    file is still the drawn line; the copy nearest the drawn number is taken.
    """
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    matches = [index for index, line in enumerate(lines) if line == row["old"]]
    if not matches:
        return None, "line gone"
    return min(matches, key=lambda index: abs(index + 1 - number)), None


def line_check(row, root=ROOT):
    """None when the row's old text is still in its file, else why not."""
    return locate(row, root)[1]


def prepare(work, row=None):
    """Fresh copy of rtl/ and dv/ in work, with the row's line replaced. None or an error."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    if row is None:
        return None
    index, problem = locate(row, work)
    if problem:
        return problem
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def execute(name, test, work, row, args):
    """Build and run one copy. Returns (result, reason)."""
    problem = prepare(work, row)
    if problem:
        return "LINE-GONE", problem
    env = dict(os.environ, CCACHE_DIR=os.path.join(args.build, "ccache"),
               TMPDIR=tempfile.gettempdir())
    log = os.path.join(work, "build.log")
    try:
        with open(log, "w") as handle:
            built = subprocess.run(build_command(test, work), cwd=work, stdout=handle,
                                   stderr=subprocess.STDOUT, env=env, timeout=args.build_timeout)
    except subprocess.TimeoutExpired:
        return "TIME-OUT", "build"
    if built.returncode != 0:
        with open(log) as handle:
            error = re.search(r"^%Error.*$", handle.read(), re.M)
        return "NO-BUILD", error.group(0)[:160] if error else f"verilator exit {built.returncode}"
    log = os.path.join(work, "run.log")
    try:
        with open(log, "w") as handle:
            ran = subprocess.run(run_command(test, work, args.seed), cwd=work, stdout=handle,
                                 stderr=subprocess.STDOUT, env=env, timeout=args.run_timeout)
    except subprocess.TimeoutExpired:
        return "TIME-OUT", f"run longer than {args.run_timeout} s"
    with open(log, errors="replace") as handle:
        output = handle.read()
    passed, reason = verdict(test, ran.returncode, output)
    if not args.keep and row is not None:
        shutil.rmtree(os.path.join(work, "obj"), ignore_errors=True)
    return ("PASS" if passed else "FAIL"), reason


def equivalent(row):
    return row["waiver"].strip().startswith("equivalent:")


def prove(row, args):
    """Run the row's eqy proof on flat copies of rtl/, gold/ as is, gate/ mutated."""
    work = os.path.join(args.build, f"prove_{row['id']}")
    problem = prepare(work, row)
    if problem:
        return False, problem
    for side, source in (("gold", ROOT), ("gate", work)):
        os.makedirs(os.path.join(work, side))
        for path in glob.glob(os.path.join(source, "rtl", "*.sv")):
            shutil.copy(path, os.path.join(work, side))
    script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
    shutil.copy(script, work)
    log = os.path.join(work, "eqy.log")
    with open(log, "w") as handle:
        done = subprocess.run(["eqy", "-f", os.path.basename(script)], cwd=work, stdout=handle,
                              stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"))
    with open(log, errors="replace") as handle:
        passed = done.returncode == 0 and re.search(r"DONE \(PASS", handle.read()) is not None
    return passed, log


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--build", default=os.environ.get(
        "MUTANTS_BUILD", os.path.join(tempfile.gettempdir(), "chn_mutants")))
    parser.add_argument("--unit", action="append", default=[], help="run this unit's rows")
    parser.add_argument("--id", action="append", default=[], help="run this row")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=900)
    parser.add_argument("--keep", action="store_true", help="keep the mutant builds")
    parser.add_argument("--prove", action="store_true", help="run the equivalence proofs only")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    for folder in ("rtl", "dv"):
        source = os.path.join(ROOT, folder)
        if os.path.commonpath([args.build, source]) == source:
            sys.exit(f"mutants_run: the build folder must lie outside {folder}/")

    table = read_table(args.table)
    waived = [row for row in table if row["waiver"].strip() and not equivalent(row)]
    for row in table:
        if equivalent(row) and not os.path.exists(
                os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")):
            sys.exit(f"mutants_run: {row['id']} claims equivalence without {row['id']}.eqy")
    if args.prove:
        os.makedirs(args.build, exist_ok=True)
        proofs = [row for row in table if equivalent(row) and (not args.id or row["id"] in args.id)]
        failed = 0
        for row in proofs:
            passed, detail = prove(row, args)
            failed += not passed
            print(f"{row['id']}\t{'PROVED' if passed else 'NOT-PROVED'}\t{detail}", flush=True)
        sys.exit(1 if failed or not proofs else 0)
    rows = [row for row in table
            if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)]
    if not rows:
        sys.exit("mutants_run: no row selected")
    for row in rows:
        # a name the top-level testbench does not know fails its baseline
        if not re.fullmatch(r"[a-z][a-z0-9_]*", row["test"]):
            sys.exit(f"mutants_run: {row['id']} names no test")
    os.makedirs(args.build, exist_ok=True)

    # baselines
    tests = sorted({row["test"] for row in rows})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(execute, f"base_{test}", test,
                               os.path.join(args.build, f"base_{test}"), None, args): test
                   for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            result, reason = future.result()
            baseline[test] = result == "PASS"
            print(f"baseline {test}: {result} ({reason})", flush=True)

    # mutants
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for row in rows:
            problem = line_check(row)
            if problem:
                results[row["id"]] = ("LINE-GONE", problem)
                continue
            if not baseline[row["test"]]:
                results[row["id"]] = ("BASELINE-FAIL", f"{row['test']} fails unmutated")
                continue
            futures[pool.submit(execute, row["id"], row["test"],
                                os.path.join(args.build, row["id"]), row, args)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, reason = future.result()
            result = {"FAIL": "KILLED", "PASS": "SURVIVED"}.get(outcome, outcome)
            if result == "SURVIVED" and row["waiver"].strip():
                result = "SURVIVED-WAIVED"
            results[row["id"]] = (result, reason)
            print(f"  {row['id']} {result} ({reason})", flush=True)

    print()
    for row in rows:
        result, reason = results[row["id"]]
        print(f"{row['id']}\t{result}\t{row['file']}:{row['line']}\t{row['class']}\t"
              f"{row['operator']}\t{row['test']}\t{reason}")
    counts = {}
    for result, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    others = {key: value for key, value in counts.items()
              if key not in ("KILLED", "SURVIVED", "SURVIVED-WAIVED")}
    if others:
        print("not judged: " + ", ".join(f"{value} {key}" for key, value in sorted(others.items())))
    if counts.get("SURVIVED-WAIVED"):
        print(f"waived survivors: {counts['SURVIVED-WAIVED']}")
    if len(waived) > MAX_WAIVED:
        print(f"mutants_run: the table waives {len(waived)} rows, at most {MAX_WAIVED} allowed")
    killed = counts.get("KILLED", 0)
    survived = counts.get("SURVIVED", 0) + counts.get("SURVIVED-WAIVED", 0)
    print(f"mutants: {killed} killed, {survived} survived")
    failed = counts.get("SURVIVED", 0) or others or len(waived) > MAX_WAIVED
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
