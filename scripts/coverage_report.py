#!/usr/bin/env python3
import glob
import os
import re
import sys

TARGET = 90.0
EXCLUSIONS = "dv/coverage_exclusions.txt"
KNOWN = "dv/known_failures.list"
PLAN = "doc/verification.rst"
RTL_FILES = ["rtl/pk_top.v"] + sorted(glob.glob("rtl/units/*.v") + glob.glob("rtl/common/*.v"))

errors = []


def fail(text):
    errors.append(text)
    print(f"FAIL coverage: {text}")


def records(path):
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                yield number, line.strip(), fields


# DATA FILES OF THE LIST
# unit.sh numbers its data files by the line of the test in units.list, and a
# failing test ends in $fatal before Verilator writes its file.
def check_data_files(builddir, builds):
    unit_lines = {}
    for _, _, fields in records("dv/unit/units.list"):
        unit_lines.setdefault(fields[0], []).append(fields)
    failing = {fields[0] for _, _, fields in records(KNOWN) if fields[0] != "coverage"}
    for _, _, (name, seed, lists, listed, *_) in records("dv/ci.list"):
        if "ci" not in lists.split(","):
            continue
        for build in set(builds) & set(listed.split(",")):
            if name in unit_lines:
                paths = [f"{builddir}/{name}/coverage/{index}-{result}.dat"
                         for index, fields in enumerate(unit_lines[name], start=1) if fields[1] == "sim"
                         for result in fields[3].split(",")]
            else:
                paths = [f"{builddir}/top-{build}/coverage/{name}_{build}_{seed}.dat"]
            for path in paths:
                if os.path.isfile(path):
                    continue
                if name in failing:
                    print(f"no data file {path}, {name} is a known failure")
                else:
                    fail(f"missing data file {path}")


# LCOV TRACE FILE
def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            key, _, value = line.strip().partition(":")
            items = value.split(",")
            if key == "SF":
                current = files.setdefault(value, {"lines": {}, "branches": {}})
            elif key == "DA" and current is not None and len(items) >= 2:
                line_number, count = int(items[0]), int(items[1])
                current["lines"][line_number] = max(count, current["lines"].get(line_number, 0))
            elif key == "BRDA" and current is not None and len(items) == 4:
                count = 0 if items[3] == "-" else int(items[3])
                branch = (int(items[0]), items[1], items[2])
                current["branches"][branch] = max(count, current["branches"].get(branch, 0))
            elif key == "end_of_record":
                current = None
            elif key not in ("TN", "BRF", "BRH", "LF", "LH"):
                fail(f"{path}:{number}: unparsed line")
    return files


# EXCLUSIONS
def excluded_lines(path, selector):
    with open(path) as source:
        text = source.read().splitlines()
    if selector == "all":
        return set(range(1, len(text) + 1))
    if selector.startswith('"'):
        return {number for number, line in enumerate(text, start=1) if selector[1:-1] in line}
    lines, inside = set(), False
    for number, line in enumerate(text, start=1):
        inside = inside or re.match(rf"^\s*function\b.*\b{selector[9:]}\s*;", line) is not None
        if inside:
            lines.add(number)
            inside = re.match(r"^\s*endfunction\b", line) is None
    return lines


def read_exclusions():
    rules = []
    for number, text, _ in records(EXCLUSIONS):
        match = re.match(r'^(\S+)\s+("[^"]+"|function:\w+|all)\s+(\S.*)$', text)
        if not match or not os.path.isfile(match.group(1)):
            fail(f"{EXCLUSIONS}:{number}: unparsed line")
            continue
        path, selector, _ = match.groups()
        rules.append({"where": f"{EXCLUSIONS}:{number}", "path": path, "whole": selector == "all",
                      "lines": excluded_lines(path, selector), "used": False})
    return rules


def read_known():
    known = {}
    for number, text, fields in records(KNOWN):
        if fields[0] != "coverage":
            continue
        match = re.match(r"^coverage\s+(\S+)\s+(?:lines\s+([\d.]+)\s+branches\s+([\d.]+)|(missed))\s+\S", text)
        if not match:
            fail(f"{KNOWN}:{number}: unparsed coverage line")
            continue
        name, lines, branches, missed = match.groups()
        known[name] = "missed" if missed else (float(lines), float(branches))
    return known


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


# LINES AND BRANCHES PER FILE
# The filtered trace file goes to lcov for the table and the total.
def check_rtl(info, rules, known, output):
    figures = {}
    for path in RTL_FILES + sorted(p for p in info if p.startswith("rtl/") and p not in RTL_FILES
                                   and not p.startswith("rtl/common/macros/")):
        mine = [rule for rule in rules if rule["path"] == path]
        whole = [rule for rule in mine if rule["whole"]]
        if path not in info:
            if whole:
                whole[0]["used"] = True
            else:
                fail(f"no coverage data for {path}")
            continue
        if whole:
            fail(f"{whole[0]['where']}: {path} is excluded whole but has coverage points")
        data = info[path]
        points = set(data["lines"]) | {branch[0] for branch in data["branches"]}
        skip = set()
        for rule in mine:
            if rule["lines"] & points:
                rule["used"] = True
                skip |= rule["lines"]
        lines = {number: count for number, count in data["lines"].items() if number not in skip}
        branches = {branch: count for branch, count in data["branches"].items() if branch[0] not in skip}
        if lines or branches:
            output.write(f"SF:{path}\n")
            output.writelines(f"DA:{number},{count}\n" for number, count in sorted(lines.items()))
            output.writelines(f"BRDA:{n},{block},{name},{count}\n"
                              for (n, block, name), count in sorted(branches.items()))
            output.write("end_of_record\n")
        figures[path] = (sum(1 for c in lines.values() if c), len(lines),
                         sum(1 for c in branches.values() if c), len(branches))
    figures["total"] = tuple(sum(column) for column in zip(*figures.values())) or (0, 0, 0, 0)

    for rule in rules:
        if not rule["used"]:
            fail(f"{rule['where']}: exclusion matches no coverage point")
    for path, (line_hit, line_found, branch_hit, branch_found) in figures.items():
        line_pct, branch_pct = percent(line_hit, line_found), percent(branch_hit, branch_found)
        floor = known.get(path)
        text = (f"{path}: lines {line_pct:.1f}% ({line_hit} of {line_found}), "
                f"branches {branch_pct:.1f}% ({branch_hit} of {branch_found})")
        if min(line_pct, branch_pct) >= TARGET:
            if floor:
                print(f"met, known miss can go: {text}")
        elif isinstance(floor, tuple) and line_pct >= floor[0] - 0.05 and branch_pct >= floor[1] - 0.05:
            print(f"UNMET, known: {text}")
        else:
            fail(f"UNMET {text}, not at the known figures")
    print(f"{len(figures) - 1} RTL files with coverage points")


# COVER POINTS
# A point marks every line of its cover statement, and the label stands on
# the first line or the one before it.
def plan_points():
    names, section = [], False
    with open(PLAN) as handle:
        lines = handle.read().splitlines()
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^-{3,}$", lines[index + 1]):
            section = line.strip() == "Cover points"
        match = re.match(r"^\s+\* - ``(c_\w+)``", line)
        if section and match:
            names.append(match.group(1))
    return names


def check_cover_points(info, known):
    counts = {}
    for path, data in info.items():
        with open(path) as source:
            text = source.read().splitlines()
        for number, count in data["lines"].items():
            labels = re.findall(r"\b(c_\w+)\s*:\s*cover\b", " ".join(text[max(number - 5, 0):number]))
            if not labels:
                fail(f"cover point at {path}:{number} has no label")
                continue
            counts[labels[-1]] = max(count, counts.get(labels[-1], 0))
    names = plan_points()
    if not names:
        fail(f"no cover points in {PLAN}")
    for name in names:
        if name not in counts:
            fail(f"cover point {name} is not in the coverage data")
        elif counts[name]:
            print(f"hit    {name:30} {counts[name]:10}{', known miss can go' if name in known else ''}")
        elif known.get(name) == "missed":
            print(f"MISSED {name:30} known")
        else:
            fail(f"MISSED {name}: not hit and not a known miss")
    for name in sorted(set(counts) - set(names)):
        fail(f"cover point {name} is not in the test plan")
    print(f"{sum(1 for name in names if counts.get(name))} of {len(names)} cover points hit")


def main():
    builddir, builds = sys.argv[1], sys.argv[2].split(",")
    check_data_files(builddir, builds)
    known = read_known()
    with open(f"{builddir}/rtl.info", "w") as output:
        check_rtl(read_info(f"{builddir}/coverage.info"), read_exclusions(), known, output)
    check_cover_points(read_info(f"{builddir}/cover_points.info"), known)
    if errors:
        print(f"FAIL coverage: {len(errors)} problems")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
