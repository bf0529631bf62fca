#!/usr/bin/env python3
import argparse
import re
import sys

UNITS = [
    ("u_admission", "admission"),
    ("u_key_extract", "key extractor"),
    ("u_mask_hash", "mask and hash"),
    ("u_tuple_table", "tuple tables"),
    ("u_overflow", "overflow"),
    ("u_resolver", "resolver"),
    ("u_result", "result"),
    ("u_update_engine", "update engine"),
    ("u_csr", "command and status"),
]
TOP_LABEL = "top level"
PORT_LABEL = "port"
NUMBER = r"-?[0-9][-+0-9.eE]*"
PATH_COUNT = 20
# 600 MHz of the requirements, as the SDC states it
CLOCK_PERIOD_PS = 1667
UNIT_LABELS = dict(UNITS)


def fail(message):
    print(f"synth_report: {message}", file=sys.stderr)
    sys.exit(1)


def module_unit(module):
    """Unit of a module that slang named after its instance path."""
    if "$" not in module:
        return TOP_LABEL
    instance = module.split("$", 1)[1].split(".")[-1]
    return UNIT_LABELS.get(instance)


def pin_unit(pin):
    """Unit of a pin in the flattened netlist, or port for a top-level port."""
    pin = pin.replace("\\", "")
    if "/" not in pin:
        return PORT_LABEL
    instance = pin.split("/")[0].split(".")[-1]
    return UNIT_LABELS.get(instance, TOP_LABEL)


# CELL STATISTICS
def read_stat(path):
    modules = {}
    hierarchy = None
    current = None
    with open(path) as stat:
        for line in stat:
            header = re.match(r"=== (.+) ===$", line.strip())
            if header:
                current = {"cells": None, "area": None, "types": {}}
                if header.group(1) == "design hierarchy":
                    hierarchy = current
                else:
                    modules[header.group(1).lstrip("\\")] = current
                continue
            if current is None:
                continue
            cells = re.match(rf"\s*(\d+)\s+{NUMBER}\s+cells$", line)
            if cells:
                current["cells"] = int(cells.group(1))
                continue
            cell_type = re.match(rf"\s*(\d+)\s+{NUMBER}\s+(\S+)$", line)
            if cell_type and current["cells"] is not None:
                current["types"][cell_type.group(2)] = int(cell_type.group(1))
                continue
            area = re.match(rf"\s*Chip area for (?:top )?module '\S+': ({NUMBER})$", line)
            if area:
                current["area"] = float(area.group(1))
    if not modules or hierarchy is None:
        fail(f"no module statistics in {path}")
    for name, module in list(modules.items()) + [("design hierarchy", hierarchy)]:
        if module["cells"] is None or module["area"] is None:
            fail(f"cell count or area missing for {name} in {path}")
    return modules, hierarchy


def unit_rows(modules, hierarchy):
    rows = {label: [0, 0, 0, 0.0, 0] for _, label in UNITS}
    rows[TOP_LABEL] = [0, 0, 0, 0.0, 0]
    for name, module in modules.items():
        label = module_unit(name)
        if label is None:
            fail(f"module {name} belongs to no unit")
        row = rows[label]
        row[0] += module["cells"]
        # every ASAP7 flip-flop cell has DFF in its name
        row[1] += sum(n for t, n in module["types"].items() if "DFF" in t)
        row[2] += sum(n for t, n in module["types"].items() if t.startswith("fakeregfile"))
        row[3] += module["area"]
        row[4] += 1
    for label, row in rows.items():
        if row[4] == 0:
            fail(f"no statistics for unit {label}")
    total = [sum(row[i] for row in rows.values()) for i in range(4)]
    if total[0] != hierarchy["cells"] or abs(total[3] - hierarchy["area"]) > 1e-4 * hierarchy["area"]:
        fail("unit sums do not match the design hierarchy totals")
    return rows, total


# TIMING
def read_timing(path):
    period = wns = tns = None
    paths = []
    row_pattern = re.compile(rf"(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+({NUMBER})$")
    with open(path) as timing:
        for line in timing:
            line = line.strip()
            clock = re.match(rf"clk\s+({NUMBER})\s+{NUMBER}\s+{NUMBER}$", line)
            if clock:
                period = float(clock.group(1))
            elif line.startswith("wns max "):
                wns = float(line.split()[2])
            elif line.startswith("tns max "):
                tns = float(line.split()[2])
            elif row_pattern.match(line):
                start, _, end, _, slack = row_pattern.match(line).groups()
                paths.append((float(slack), start, end))
            elif line and not line.startswith(("Clock", "Startpoint", "---")):
                fail(f"unparsed line in {path}: {line}")
    if period is None or wns is None or tns is None:
        fail(f"clock period, WNS or TNS missing in {path}")
    if len(paths) != PATH_COUNT:
        fail(f"{len(paths)} paths in {path}, expected {PATH_COUNT}")
    return period, wns, tns, paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    modules, hierarchy = read_stat(args.stat)
    rows, total = unit_rows(modules, hierarchy)
    period, wns, tns, paths = read_timing(args.timing)

    lines = [f"chn_acl_top on ASAP7, slow corner (WC), clock period {period:.0f} ps,",
             "high-fanout nets buffered by repair_design -pre_placement, no wire estimate", ""]
    lines.append("CELLS PER UNIT")
    lines.append(f"{'unit':<24}{'instances':>10}{'cells':>10}{'flops':>10}{'macros':>8}{'area um2':>12}")
    for label in [label for _, label in UNITS] + [TOP_LABEL]:
        cells, flops, macros, area, count = rows[label]
        lines.append(f"{label:<24}{count:>10}{cells:>10}{flops:>10}{macros:>8}{area:>12.1f}")
    lines.append(f"{'total':<24}{'':>10}{total[0]:>10}{total[1]:>10}{total[2]:>8}{total[3]:>12.1f}")
    lines.append("")
    lines.append("SETUP SLACK")
    lines.append(f"WNS {wns:.1f} ps")
    lines.append(f"TNS {tns:.1f} ps")
    lines.append("")
    lines.append(f"{PATH_COUNT} WORST PATHS")
    lines.append(f"{'slack ps':>9}  {'start unit':<20}{'end unit':<20}startpoint -> endpoint")
    for slack, start, end in paths:
        lines.append(f"{slack:>9.1f}  {pin_unit(start):<20}{pin_unit(end):<20}{start} -> {end}")

    # SIGN-OFF
    problems = []
    if abs(period - CLOCK_PERIOD_PS) > 0.005:
        problems.append(f"clock period {period:.2f} ps, expected {CLOCK_PERIOD_PS} ps")
    if wns < 0:
        problems.append(f"setup WNS {wns:.1f} ps")
    if tns < 0:
        problems.append(f"setup TNS {tns:.1f} ps")
    lines.append("")
    lines.append("FAIL: " + ", ".join(problems) if problems else "PASS")

    text = "\n".join(lines) + "\n"
    with open(args.output, "w") as output:
        output.write(text)
    print(text, end="")
    if problems:
        fail("sign-off missed: " + ", ".join(problems))


if __name__ == "__main__":
    main()
