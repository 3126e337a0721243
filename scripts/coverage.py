#!/usr/bin/env python3
# ============================================================================
# coverage.py : merged line, branch and cover report of make test
# ============================================================================
"""Usage: coverage.py BUILD"""

import collections
import os
import re
import subprocess
import sys

LIMIT_PERCENT = 90.0
EXCLUSIONS = "dv/coverage/exclusions.tsv"
KNOWN_ISSUES = "doc/known_issues.rst"
TEST_PLAN = "doc/verification.rst"
TOP_TESTS = "dv/tests/top_tests.txt"
UNIT_DIR = "dv/unit"

# Point types of --coverage-line, each with its own figure. The line pages
# also carry the else and case arms that hold statements, so a point is
# sorted by its type and never by its comment.
CODE_TYPES = {"line": 0, "branch": 2}


def fail(message):
    print(f"coverage: {message}")
    return 1


def parse_point(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            text = line.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage-"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            points.append((parse_point(match.group(1)), int(match.group(2))))
    if not points:
        raise ValueError(f"{path}: no coverage point")
    return points


def check_data_file(path):
    number = 0
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            if number == 1 and line.startswith("# SystemC::Coverage-"):
                continue
            if not (line.startswith("C '") and re.search(r"' \d+\n?$", line)):
                raise ValueError(f"{path}:{number}: unparsed line")
    if number < 2:
        raise ValueError(f"{path}: no coverage point")


def expected_runs():
    names = []
    with open(TOP_TESTS, encoding="utf-8") as tests:
        for line in tests:
            name = line.split("#", 1)[0].strip()
            if name:
                names.append(name)
    for unit in sorted(os.listdir(UNIT_DIR)):
        if os.path.isfile(os.path.join(UNIT_DIR, unit, f"tb_{unit}.sv")):
            names.append(f"unit_{unit}")
    return names


def read_exclusions():
    rows = []
    sources = {}
    with open(EXCLUSIONS, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            where = f"{EXCLUSIONS}:{number}"
            if len(cells) != 6 or not all(cell.strip() for cell in cells):
                raise ValueError(f"{where}: needs file, lines, arm, first text, last text "
                                 f"and a reason")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", cells[1])
            if not match:
                raise ValueError(f"{where}: unparsed lines {cells[1]}")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise ValueError(f"{where}: lines {cells[1]} run backwards")

            # A row holds the text of its first and last lines, so that it
            # cannot slide onto other code when lines are added above it
            if cells[0] not in sources:
                with open(cells[0], encoding="utf-8") as source:
                    sources[cells[0]] = [text.strip() for text in source]
            lines = sources[cells[0]]
            anchors = ((first, cells[3]), (last, cells[4] if last != first else cells[3]))
            if last == first and cells[4] != "-":
                raise ValueError(f"{where}: a one-line row takes - as its last text")
            for number_in_file, text in anchors:
                found = lines[number_in_file - 1] if number_in_file <= len(lines) else None
                if found != text:
                    raise ValueError(f"{where}: {cells[0]}:{number_in_file} reads "
                                     f"{found!r}, the row expects {text!r}")
            rows.append({"file": cells[0], "first": first, "last": last, "arm": cells[2],
                         "reason": cells[5], "row": number, "points": 0, "hit": 0})
    return rows


def known_uncovered():
    with open(KNOWN_ISSUES, encoding="utf-8") as issues:
        return set(re.findall(r"``known-uncovered:([A-Za-z0-9_]+)``", issues.read()))


def planned_covers():
    with open(TEST_PLAN, encoding="utf-8") as plan:
        text = plan.read()
    table = text.split("\nCover Points\n", 1)[1].split("\nResults\n", 1)[0]
    names = set()
    for first, last in re.findall(r"^\s*\* - ``(c_\w+)``(?: to ``(c_\w+)``)?", table, re.M):
        if not last:
            names.add(first)
            continue

        # A row such as c_x_port0 to c_x_port9 names every point between
        stem, low = re.fullmatch(r"(.*?)(\d+)", first).groups()
        high = re.fullmatch(re.escape(stem) + r"(\d+)", last).group(1)
        names.update(f"{stem}{number}" for number in range(int(low), int(high) + 1))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_row(name, counts):
    lines, lines_hit, branches, branches_hit = counts
    print(f"{name:<28} {lines_hit:>5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
          f" {branches_hit:>5}/{branches:<5} {percent(branches_hit, branches):5.1f}%")


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    build = sys.argv[1]
    cov_dir = os.path.join(build, "coverage")
    data_dir = os.path.join(cov_dir, "data")
    errors = 0

    # One data file per passing run. A failing run stops in $fatal and
    # writes none, and its coverage is not counted. The runner marks a
    # listed failure that it accepted as KNOWN.
    passed = []
    ran = set()
    try:
        with open(os.path.join(build, "logs", "summary.txt"), encoding="utf-8") as summary:
            for number, line in enumerate(summary, 1):
                fields = line.split()
                if len(fields) != 3 or fields[0] not in ("PASS", "FAIL", "KNOWN"):
                    return fail(f"summary.txt:{number}: unparsed line")
                verdict, name = fields[:2]
                ran.add(name)
                if verdict == "PASS":
                    passed.append(name)
                elif verdict == "KNOWN":
                    print(f"coverage: {name} is a known failure, its run is not counted")
                else:
                    errors += fail(f"{name} failed")
        missing = [name for name in expected_runs() if name not in ran]
    except OSError as error:
        return fail(f"no test tally, run make test first ({error})")
    for name in missing:
        errors += fail(f"{name} did not run")
    files = []
    for name in sorted(passed):
        path = os.path.join(data_dir, f"{name}.dat")
        if not os.path.isfile(path):
            errors += fail(f"no coverage data from {name}")
            continue
        try:
            check_data_file(path)
        except (OSError, ValueError) as error:
            errors += fail(str(error))
            continue
        files.append(path)
    if not files:
        return fail("no coverage data")

    merged = os.path.join(cov_dir, "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(cov_dir, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Code points of one source position are hit when any instance hits them
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    try:
        points = read_points(merged)
    except (OSError, ValueError) as error:
        return fail(str(error))
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t")
        if kind == "user" and path.startswith("rtl/chk/"):
            name = fields["h"].split(".")[-1].split("__DOT__")[-1]
            covers[(name, path, int(fields["l"]))] += count
        elif re.fullmatch(r"rtl/[^/]+\.sv", path):
            if kind not in CODE_TYPES:
                errors += fail(f"{path}:{fields.get('l')}: point of unknown type {kind}")
                continue
            key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o"))
            code[key] += count

    # Exclusions
    try:
        exclusions = read_exclusions()
    except (OSError, ValueError) as error:
        return fail(str(error))
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, line, _, kind, comment), count in sorted(code.items()):
        row = next((r for r in exclusions
                    if r["file"] == path and r["first"] <= line <= r["last"]
                    and r["arm"] in ("*", comment)), None)
        if row:
            row["points"] += 1
            row["hit"] += int(count > 0)
            continue
        slot = CODE_TYPES[kind]
        totals[path][slot] += 1
        totals[path][slot + 1] += int(count > 0)
    for row in exclusions:
        if row["points"] == 0:
            errors += fail(f"{EXCLUSIONS}:{row['row']}: no coverage point in "
                           f"{row['file']} lines {row['first']}-{row['last']}")
        elif row["hit"]:
            errors += fail(f"{EXCLUSIONS}:{row['row']} excludes {row['hit']} point(s) in "
                           f"{row['file']} lines {row['first']}-{row['last']} that were hit "
                           f"({row['reason']})")

    # Line and branch report
    print()
    print(f"{'File':<28} {'Lines':>18} {'Branches':>18}")
    overall = [0, 0, 0, 0]
    for path in sorted(totals, key=lambda p: (min(percent(totals[p][1], totals[p][0]),
                                                  percent(totals[p][3], totals[p][2])), p)):
        overall = [a + b for a, b in zip(overall, totals[path])]
        print_row(os.path.basename(path), totals[path])
    print_row("total", overall)
    with open("rtl/grm.f", encoding="utf-8") as file_list:
        shipped = [line.strip() for line in file_list if line.strip().startswith("rtl/")]
    print("no coverage points: " +
          " ".join(os.path.basename(p) for p in shipped if p not in totals))
    print(f"excluded: {sum(r['points'] for r in exclusions)} points in {len(exclusions)} rows")
    print(f"runs counted: {len(files)}, annotated sources in {os.path.join(cov_dir, 'annotated')}")
    for label, hit, count in (("line", overall[1], overall[0]),
                              ("branch", overall[3], overall[2])):
        if count == 0:
            errors += fail(f"no {label} point in the shipped RTL")
        elif percent(hit, count) < LIMIT_PERCENT:
            errors += fail(f"{label} coverage {percent(hit, count):.1f} % is under "
                           f"{LIMIT_PERCENT:.0f} %")

    # Cover points
    known = known_uncovered()
    print()
    print(f"{'Cover point':<40} {'Hits':>10}")
    for (name, path, line), count in sorted(covers.items()):
        note = ""
        if count == 0 and name in known:
            note = "  known, never hit"
        elif count == 0:
            errors += fail(f"{name} ({path}:{line}) never hit")
        elif name in known:
            errors += fail(f"{name} is listed as never hit but was hit: update the list")
        print(f"{name:<40} {count:>10}{note}")
    for name in sorted(known - {n for n, _, _ in covers}):
        errors += fail(f"{name} is listed as never hit but no such cover point exists")
    try:
        planned = planned_covers()
    except (OSError, IndexError, AttributeError) as error:
        return fail(f"cannot read the cover points of {TEST_PLAN} ({error})")
    for name in sorted(planned - {n for n, _, _ in covers}):
        errors += fail(f"{name} of the test plan is in no checker's data")
    print(f"cover points of the test plan: {len(planned)}")

    print()
    print("COVERAGE PASSED" if errors == 0 else "COVERAGE FAILED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
