#!/usr/bin/env python3

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

THRESHOLD = 90.0
CASE_KIND = "case"
BUILDS = ("large", "small")


def fields_of(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    """Returns (fields, count) for every point of a merged .dat file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise SystemExit(f"{path}:{number}: line not understood")
            points.append((fields_of(match.group(1)), int(match.group(2))))
    return points


def design_file(name):
    name = os.path.relpath(name) if os.path.isabs(name) else os.path.normpath(name)
    return name.startswith("rtl/") and not name.startswith("rtl/sva/"), name


def ranges(lines):
    lines = sorted(set(lines))
    spans = []
    for line in lines:
        if spans and line == spans[-1][1] + 1:
            spans[-1][1] = line
        else:
            spans.append([line, line])
    return ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# A cover point is named by its module, the generate scope inside the bound cover instance and its
# label, so the points of one generate loop stay apart. The data must be written per instance.
def user_key(fields):
    module = re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])
    hierarchy = fields.get("h", "")
    for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hierarchy = hierarchy.replace(code, text)
    scope = hierarchy.split("cover_points.", 1)[1] if "cover_points." in hierarchy else ""
    if not scope.endswith(fields.get("o", "")):
        scope = fields.get("o", "")
    return f"{module}.{scope}"


# A point is a source location (file, line, column, kind), summed over every instance and parameter
# set of its module. Case items count as branches too, because Verilator records case arms only as
# line blocks.
def summarize(points):
    locations = defaultdict(int)
    users = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "user":
            users[user_key(fields)] += count
            continue
        counted, name = design_file(fields.get("f", ""))
        if not counted or kind not in ("line", "branch"):
            continue
        comment = fields.get("o", "")
        location = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, comment)
        locations[location] += count

    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "missed": []})
    for (name, line, _column, kind, comment), count in locations.items():
        entry = files[name]
        categories = []
        if kind == "line":
            categories.append("line")
            if comment == CASE_KIND:
                categories.append("branch")
        else:
            categories.append("branch")
        for category in categories:
            entry[category][1] += 1
            if count:
                entry[category][0] += 1
            else:
                entry["missed"].append((line, category, comment))
    return files, users


def write_table(path, files):
    with open(path, "w", encoding="utf-8") as table:
        table.write(f"{'file':<44} {'line %':>7} {'branch %':>9}  missed\n")
        for name in sorted(files):
            entry = files[name]
            line = percent(*entry["line"])
            branch = percent(*entry["branch"])
            blocks = ranges(line for line, category, _ in entry["missed"] if category == "line")
            arms = ", ".join(f"{line} {comment}" for line, category, comment in sorted(set(entry["missed"]))
                             if category == "branch")
            missed = []
            if blocks:
                missed.append(f"lines {blocks}")
            if arms:
                missed.append(f"branches at {arms}")
            table.write(f"{name:<44} {line:7.1f} {branch:9.1f}  {'; '.join(missed)}\n")


def read_list(path):
    """Returns the first field and the rest of every line of a list, without comments."""
    entries = []
    with open(path, encoding="utf-8") as listing:
        for line in listing:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, rest = line.replace("\t", " ").partition(" ")
                entries.append((name, rest.strip()))
    return entries


# A listed cover point is its name, a tab and its plan item, and a third field names the one build
# that elaborates it. A point without that field is checked in every build.
def read_cover_points(path):
    """Returns (name, build or None) for every listed point, and the problems of the list."""
    points = []
    problems = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            line = line.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            fields = [field.strip() for field in line.split("\t")]
            if len(fields) < 2 or not fields[1]:
                problems.append(f"{path}:{number}: {fields[0]} has no plan item")
            if len(fields) > 3 or (len(fields) == 3 and fields[2] not in BUILDS):
                problems.append(f"{path}:{number}: {fields[0]} has a build field that is not one of "
                                f"{', '.join(BUILDS)}")
            points.append((fields[0], fields[2] if len(fields) == 3 else None))
    return points, problems


def check_exclusions(path):
    """Returns a problem for every exclusion whose first line no longer holds the text it names."""
    problems = []
    expected = None
    with open(path, encoding="utf-8") as config:
        for number, line in enumerate(config, 1):
            line = line.strip()
            if line.startswith("// line:"):
                expected = line[len("// line:"):].strip()
                continue
            match = re.match(r'^coverage_off -file "\*?([^"]+)" -lines (\d+)', line)
            if not match:
                continue
            name, first = match.group(1), int(match.group(2))
            if expected is None:
                problems.append(f"{path}:{number}: exclusion without a '// line:' text")
            else:
                with open(name, encoding="utf-8") as source:
                    lines = source.read().splitlines()
                text = lines[first - 1].strip() if first <= len(lines) else ""
                if text != expected:
                    problems.append(f"{path}:{number}: {name} line {first} is now '{text}'")
            expected = None
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--data", nargs=2, action="append", metavar=("BUILD", "PATTERN"), default=[])
    arguments = parser.parse_args()

    failures = check_exclusions(arguments.exclusions)
    if not arguments.data:
        failures.append("no coverage data given (--data BUILD PATTERN)")
    builds = defaultdict(list)
    for build, pattern in arguments.data:
        found = sorted(glob.glob(pattern))
        if not found:
            failures.append(f"{build}: no coverage data at {pattern} (run make test COVERAGE=1)")
        builds[build].extend(found)

    cover_points = []
    if os.path.exists(arguments.cover_points):
        cover_points, problems = read_cover_points(arguments.cover_points)
        failures.extend(problems)
        if not cover_points:
            failures.append(f"{arguments.cover_points} lists no cover point")
    else:
        failures.append(f"{arguments.cover_points} is missing")
    known = {}
    if os.path.exists(arguments.known):
        for name, rest in read_list(arguments.known):
            build, _, reason = rest.partition(" ")
            if not reason.strip():
                failures.append(f"{arguments.known}: {name} has no reason")
            known[(name, build)] = reason.strip()
    else:
        failures.append(f"{arguments.known} is missing")

    os.makedirs(arguments.output, exist_ok=True)
    for build in sorted(builds):
        merged = os.path.join(arguments.output, f"{build}.dat")
        folder = os.path.join(arguments.output, build)
        if not builds[build]:
            continue
        subprocess.run(["verilator_coverage", "--write", merged] + builds[build], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["rm", "-rf", os.path.join(folder, "annotated")], check=True)
        os.makedirs(folder, exist_ok=True)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(folder, "annotated"),
                        "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

        files, users = summarize(read_points(merged))
        table = os.path.join(folder, "files.txt")
        write_table(table, files)
        line_hit = sum(entry["line"][0] for entry in files.values())
        line_total = sum(entry["line"][1] for entry in files.values())
        branch_hit = sum(entry["branch"][0] for entry in files.values())
        branch_total = sum(entry["branch"][1] for entry in files.values())
        line = percent(line_hit, line_total)
        branch = percent(branch_hit, branch_total)
        print(f"{build}: {len(builds[build])} data files, {len(files)} RTL files")
        print(f"{build}: lines {line:.2f}% ({line_hit}/{line_total}), "
              f"branches {branch:.2f}% ({branch_hit}/{branch_total}), table in {table}")
        if not line_total or not branch_total:
            failures.append(f"{build}: no RTL line or branch points in the data")
        if line < THRESHOLD:
            failures.append(f"{build}: line coverage {line:.2f}% is below {THRESHOLD:.0f}%")
        if branch < THRESHOLD:
            failures.append(f"{build}: branch coverage {branch:.2f}% is below {THRESHOLD:.0f}%")

        for name, only in cover_points:
            if only is not None and only != build:
                print(f"{build}: not checked {name} (elaborated in the {only} build only)")
                continue
            reason = known.get((name, build), known.get((name, "any")))
            if name not in users:
                failures.append(f"{build}: cover point {name} is not in the coverage data")
                print(f"{build}: ABSENT {name}")
            elif users[name]:
                print(f"{build}: hit {name} {users[name]}")
            elif reason is not None:
                print(f"{build}: known miss {name} ({reason})")
            else:
                print(f"{build}: MISSED {name}")
                failures.append(f"{build}: cover point {name} was never hit")

    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage " + ("passed" if not failures else f"failed, {len(failures)} problems"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
