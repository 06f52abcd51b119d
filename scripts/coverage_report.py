#!/usr/bin/env python3
"""Line, branch and cover point figures of a merged Verilator coverage run."""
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


# EXPECTED DATA FILES
def expected_files(builddir, builds):
    units = {}
    with open("dv/unit/units.list") as handle:
        for line in handle:
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = line.split()
            units.setdefault(fields[0], []).append(fields)
    files = []
    with open("dv/ci.list") as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            name, seed, lists, listed = fields[:4]
            if "ci" not in lists.split(","):
                continue
            for build in builds:
                if build not in listed.split(","):
                    continue
                if name not in units:
                    files.append(f"{builddir}/top-{build}/coverage/{name}_{build}_{seed}.dat")
                    continue
                # unit.sh numbers every line of a test, lint and script lines too
                for index, fields in enumerate(units[name], start=1):
                    if fields[1] == "sim":
                        for result in fields[3].split(","):
                            files.append(f"{builddir}/{name}/coverage/{index}-{result}.dat")
    return sorted(set(files))


# EXCLUSIONS
def read_exclusions():
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+("[^"]+"|function:\w+|all|\d+(?:-\d+)?)\s+(\S.*)$', text)
            if not match or not os.path.isfile(match.group(1)):
                fail(f"{EXCLUSIONS}:{number}: unparsed line: {text}")
                continue
            path, selector, reason = match.groups()
            with open(path) as source:
                text_lines = source.read().splitlines()
            if selector.startswith('"'):
                lines = {n for n, s in enumerate(text_lines, start=1) if selector[1:-1] in s}
            elif selector == "all":
                lines = set(range(1, len(text_lines) + 1))
            elif selector.startswith("function:"):
                lines = set()
                inside = False
                for n, s in enumerate(text_lines, start=1):
                    if re.match(rf"^\s*function\b.*\b{selector[9:]}\s*;", s):
                        inside = True
                    if inside:
                        lines.add(n)
                    if inside and re.match(r"^\s*endfunction\b", s):
                        inside = False
            else:
                first, _, last = selector.partition("-")
                lines = set(range(int(first), int(last or first) + 1))
            rules.append({"where": f"{EXCLUSIONS}:{number}", "path": path, "lines": lines,
                          "reason": reason, "used": 0, "whole": selector == "all"})
    return rules


# KNOWN MISSES
def read_known():
    known = {}
    with open(KNOWN) as handle:
        for number, line in enumerate(handle, start=1):
            fields = line.split()
            if not fields or fields[0] != "coverage":
                continue
            match = re.match(r"^coverage\s+(\S+)\s+(?:lines\s+([\d.]+)\s+branches\s+([\d.]+)|(missed))\s+\S", line)
            if not match:
                fail(f"{KNOWN}:{number}: unparsed coverage line: {line.strip()}")
                continue
            name, lines, branches, missed = match.groups()
            known[name] = "missed" if missed else (float(lines), float(branches))
    return known


# POINTS OF THE MERGED DATA
# A point is merged over instances and parameter sets by file, line, column
# and kind. A source line counts as hit when a hit line or branch point spans
# it, as in the annotated sources of verilator_coverage.
def read_points(path):
    points = {}
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, start=1):
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: unparsed line")
                continue
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            if keys.get("t") not in ("line", "branch", "user") or "f" not in keys or "l" not in keys:
                fail(f"{path}:{number}: unparsed point")
                continue
            key = (keys["f"], int(keys["l"]), keys.get("n", ""), keys["t"], keys.get("o", ""))
            entry = points.setdefault(key, {"count": 0, "span": keys.get("S", "")})
            entry["count"] += int(match.group(2))
    return points


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines |= set(range(int(first), int(last or first) + 1))
    return lines


def file_figures(points):
    files = {}
    for (path, lnum, _, kind, _), entry in points.items():
        data = files.setdefault(path, {"lines": {}, "branches": []})
        if kind == "user":
            continue
        for number in span_lines(entry["span"] or str(lnum)) if kind == "line" else span_lines(entry["span"]):
            data["lines"][number] = data["lines"].get(number, 0) + entry["count"]
        if kind == "branch":
            data["branches"].append((lnum, entry["count"]))
    return files


def plan_points():
    names = []
    section = False
    with open(PLAN) as handle:
        lines = handle.read().splitlines()
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^-{3,}$", lines[index + 1]):
            section = line.strip() == "Cover points"
        match = re.match(r"^\s+\* - ``(c_\w+)``", line)
        if section and match:
            names.append(match.group(1))
    return names


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    if len(sys.argv) != 4:
        print("FAIL coverage: usage coverage_report.py BUILD_DIR BUILDS MERGED_DAT")
        return 1
    builddir, builds, merged = sys.argv[1], sys.argv[2].split(","), sys.argv[3]

    for path in expected_files(builddir, builds):
        if not os.path.isfile(path):
            fail(f"missing data file {path}")

    rules = read_exclusions()
    known = read_known()
    points = read_points(merged)
    files = file_figures(points)

    # LINES AND BRANCHES PER FILE
    rows = []
    total = [0, 0, 0, 0]
    for path in RTL_FILES + sorted(p for p in files if p.startswith("rtl/") and p not in RTL_FILES
                                   and not p.startswith("rtl/common/macros/")):
        if path not in files:
            whole = [rule for rule in rules if rule["path"] == path and rule["whole"]]
            if whole:
                whole[0]["used"] += 1
                print(f"{path:34} no coverage points, excluded whole")
            else:
                fail(f"no coverage data for {path}")
            continue
        data = files[path]
        excluded = set()
        for rule in rules:
            if rule["path"] == path:
                hits = rule["lines"] & (set(data["lines"]) | {lnum for lnum, _ in data["branches"]})
                rule["used"] += len(hits)
                excluded |= hits
        lines = [count for lnum, count in data["lines"].items() if lnum not in excluded]
        branches = [count for lnum, count in data["branches"] if lnum not in excluded]
        figures = [sum(1 for c in lines if c), len(lines), sum(1 for c in branches if c), len(branches)]
        total = [a + b for a, b in zip(total, figures)]
        rows.append((path, figures, len(excluded)))
    rows.append(("total", total, sum(r[2] for r in rows)))

    for rule in rules:
        if not rule["used"]:
            fail(f"{rule['where']}: exclusion matches no coverage point")

    print(f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>8}  verdict")
    unmet = []
    for path, (lhit, lfound, bhit, bfound), nexcl in rows:
        line_pct, branch_pct = percent(lhit, lfound), percent(bhit, bfound)
        verdict = "met"
        if min(line_pct, branch_pct) < TARGET:
            floor = known.get(path)
            figures = f"lines {line_pct:.1f} branches {branch_pct:.1f}"
            if isinstance(floor, tuple) and line_pct >= floor[0] - 0.05 and branch_pct >= floor[1] - 0.05:
                verdict = "UNMET, known"
                unmet.append((path, f"{figures}, a known miss in {KNOWN}", False))
            elif isinstance(floor, tuple):
                verdict = "UNMET, below the known figures"
                unmet.append((path, f"{figures}, under the known {floor[0]:.1f} and {floor[1]:.1f}", True))
            else:
                verdict = "UNMET"
                unmet.append((path, f"{figures}, not a known miss", True))
        elif path in known:
            verdict = "met, known miss can go"
        print(f"{path:34} {line_pct:5.1f}% {lhit:4}/{lfound:<4} {branch_pct:5.1f}% {bhit:4}/{bfound:<4} "
              f"{nexcl:8}  {verdict}")
    for path, text, failing in unmet:
        if failing:
            fail(f"UNMET {path}: {text}")
        else:
            print(f"UNMET {path}: {text}")

    # COVER POINTS
    user = {}
    for (path, lnum, _, kind, label), entry in points.items():
        if kind == "user":
            item = user.setdefault(label, {"count": 0, "where": set()})
            item["count"] += entry["count"]
            item["where"].add(f"{path}:{lnum}")
    names = plan_points()
    missed = []
    if not names:
        fail(f"no cover points found in {PLAN}")
    print()
    print(f"{'cover point':34} {'count':>10}  verdict")
    for name in names:
        if name not in user:
            fail(f"cover point {name} is not in the coverage data")
            continue
        count = user[name]["count"]
        verdict = "hit"
        if not count:
            verdict = "MISSED, known" if known.get(name) == "missed" else "MISSED"
            missed.append((name, verdict == "MISSED"))
        elif known.get(name) == "missed":
            verdict = "hit, known miss can go"
        print(f"{name:34} {count:10}  {verdict}")
    for name, failing in missed:
        if failing:
            fail(f"MISSED {name}: not hit and not a known miss")
        else:
            print(f"MISSED {name}: a known miss in {KNOWN}")
    for name in sorted(set(user) - set(names)):
        where = ", ".join(sorted(user[name]["where"]))
        fail(f"cover point {name or '(no label)'} at {where} is not in the test plan")

    if errors:
        print(f"FAIL coverage: {len(errors)} problems")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
