#!/usr/bin/env python3
import glob
import os
import re
import sys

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
            if line.split() and line.split()[0][0] != "#":
                yield number, line.strip(), line.split()


# Every build adds its own copy of a point with the same line, block and kind,
# so the copies are merged and keep the highest count. Note that two points of
# one kind on one line are merged as well.
def read_info(path):
    files, current = {}, None
    with open(path) as handle:
        for key, _, value in (line.strip().partition(":") for line in handle):
            if key == "SF":
                current = files.setdefault(value, {"DA": {}, "BRDA": {}})
            elif key in ("DA", "BRDA"):
                *point, count = value.split(",")
                point = (int(point[0]), *point[1:])
                current[key][point] = max(0 if count == "-" else int(count), current[key].get(point, 0))
            elif key in ("LF", "LH", "BRF", "BRH"):
                current[key] = int(value)
    return files


# EXCLUDED LINES
def excluded_lines(path, selector):
    with open(path) as source:
        text = source.read().splitlines()
    if selector.startswith('"'):
        return {number for number, line in enumerate(text, start=1) if selector[1:-1] in line}
    lines, inside = set(), False
    for number, line in enumerate(text, start=1):
        inside = inside or re.match(rf"^\s*function\b.*\b{selector[9:]}\s*;", line) is not None
        if inside:
            lines.add(number)
            inside = re.match(r"^\s*endfunction\b", line) is None
    return lines


def write_rtl(builddir):
    rules = []
    for number, text, _ in records(EXCLUSIONS):
        match = re.match(r'^(\S+)\s+("[^"]+"|function:\w+|all)\s+(\S.*)$', text)
        if match and os.path.isfile(match.group(1)):
            rules.append((f"{EXCLUSIONS}:{number}", match.group(1), match.group(2)))
        else:
            fail(f"{EXCLUSIONS}:{number}: unparsed line")
    info, used = read_info(f"{builddir}/rtl_all.info"), set()
    with open(f"{builddir}/rtl_kept.info", "w") as output:
        for path in sorted(set(RTL_FILES) | set(info)):
            mine = [(where, selector) for where, file, selector in rules if file == path]
            whole = [where for where, selector in mine if selector == "all"]
            used.update(whole)
            if whole and path in info:
                fail(f"{whole[0]}: {path} is excluded whole but has coverage points")
            elif not whole and path not in info:
                fail(f"no coverage data for {path}")
            if whole or path not in info:
                continue
            points, skip = {point[0] for key in ("DA", "BRDA") for point in info[path][key]}, set()
            for where, selector in mine:
                lines = excluded_lines(path, selector)
                if lines & points:
                    used.add(where)
                    skip |= lines
            kept = [f"{key}:{','.join(map(str, point))},{count}\n"
                    for key in ("DA", "BRDA") for point, count in info[path][key].items() if point[0] not in skip]
            if kept:
                output.writelines([f"SF:{path}\n", *kept, "end_of_record\n"])
    for where in sorted({rule[0] for rule in rules} - used):
        fail(f"{where}: exclusion matches no coverage point")


# CHECKS OF THE REPORT
# unit.sh numbers its data files by the line of the test in units.list, and a
# failing test ends in $fatal before Verilator writes its file.
def check_data_files(builddir, builds, failing):
    units = {}
    for _, _, fields in records("dv/unit/units.list"):
        units.setdefault(fields[0], []).append(fields)
    for _, _, (name, seed, lists, listed, *_) in records("dv/ci.list"):
        if "ci" not in lists.split(","):
            continue
        for build in sorted(set(builds) & set(listed.split(","))):
            paths = [f"{builddir}/{name}/coverage/{index}-{result}.dat"
                     for index, fields in enumerate(units.get(name, []), start=1) if fields[1] == "sim"
                     for result in fields[3].split(",")]
            for path in paths if name in units else [f"{builddir}/top-{build}/coverage/{name}_{build}_{seed}.dat"]:
                if os.path.isfile(path):
                    continue
                if name in failing:
                    print(f"no data file {path}, {name} is a known failure")
                else:
                    fail(f"missing data file {path}")


def check_rtl(builddir, target, known):
    for path, data in read_info(f"{builddir}/rtl.info").items():
        counts = [(data.get(hit, 0), data.get(found, 0)) for hit, found in (("LH", "LF"), ("BRH", "BRF"))]
        figures = f"{path}: lines {counts[0][0]} of {counts[0][1]}, branches {counts[1][0]} of {counts[1][1]}"
        floor = known.get(path)
        if all(100 * hit >= target * found for hit, found in counts):
            if floor:
                print(f"met, known miss can go: {figures}")
        elif isinstance(floor, tuple) and all(100 * hit >= (least - 0.05) * found
                                              for least, (hit, found) in zip(floor, counts)):
            print(f"UNMET, known: {figures}")
        else:
            fail(f"UNMET {figures}, not at the known figures")


# A point marks every line of its cover statement, and the label stands on
# the first line or the one before it.
def check_cover_points(builddir, known):
    counts = {}
    for path, data in read_info(f"{builddir}/cover_points.info").items():
        with open(path) as source:
            text = source.read().splitlines()
        for (number,), count in data["DA"].items():
            labels = re.findall(r"\b(c_\w+)\s*:\s*cover\b", " ".join(text[max(number - 5, 0):number]))
            if labels:
                counts[labels[-1]] = max(count, counts.get(labels[-1], 0))
            else:
                fail(f"cover point at {path}:{number} has no label")
    with open(PLAN) as handle:
        section = re.search(r"^Cover points\n-{3,}\n(.*?)(?:^\S[^\n]*\n[-=~^]{3,}$|\Z)", handle.read(), re.M | re.S)
    names = re.findall(r"^\s+\* - ``(c_\w+)``", section.group(1) if section else "", re.M)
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


def main(mode, builddir, builds="", target="0"):
    try:
        if mode == "filter":
            return write_rtl(builddir)
        known, failing = {}, set()
        for number, text, fields in records(KNOWN):
            match = re.match(r"^coverage\s+(\S+)\s+(?:lines\s+([\d.]+)\s+branches\s+([\d.]+)|(missed))\s+\S", text)
            failing.add(fields[0])
            if match:
                known[match.group(1)] = "missed" if match.group(4) else (float(match.group(2)), float(match.group(3)))
            elif fields[0] == "coverage":
                fail(f"{KNOWN}:{number}: unparsed coverage line")
        check_data_files(builddir, builds.split(","), failing)
        check_rtl(builddir, float(target), known)
        check_cover_points(builddir, known)
    except OSError as error:
        fail(f"cannot read {error.filename}")


if __name__ == "__main__":
    main(*sys.argv[1:])
    sys.exit(1 if errors else 0)
