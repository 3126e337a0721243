#!/usr/bin/env python3
# ============================================================================
# coverage.py : merged line, branch and cover report of make test
# ============================================================================
"""Usage: coverage.py BUILD

Every test run of make test writes a data file to BUILD/coverage/data. The
data of the passing runs is merged and reported over the shipped RTL
(rtl/*.sv) and the cover properties of the bound checkers (rtl/chk).
"""

import collections
import os
import re
import subprocess
import sys

LIMIT_PERCENT = 90.0
EXCLUSIONS = "dv/coverage/exclusions.tsv"
KNOWN_ISSUES = "doc/known_issues.rst"
TEST_PLAN = "doc/verification.rst"

# Straight-line blocks count as lines, every arm of an if, case or
# conditional operator as a branch
LINE_COMMENT = "block"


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
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def read_exclusions():
    rows = []
    with open(EXCLUSIONS, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            if len(cells) != 4 or not cells[3].strip():
                raise ValueError(f"{EXCLUSIONS}:{number}: needs file, lines, arm and a reason")
            first, _, last = cells[1].partition("-")
            rows.append({"file": cells[0], "first": int(first), "last": int(last or first),
                         "arm": cells[2], "reason": cells[3], "row": number, "points": 0,
                         "hit": 0})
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
          f" {branches_hit:>5}/{branches:<5} {percent(branches_hit, branches):5.1f}%"
          f" {percent(lines_hit + branches_hit, lines + branches):7.1f}%")


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    build = sys.argv[1]
    cov_dir = os.path.join(build, "coverage")
    data_dir = os.path.join(cov_dir, "data")
    errors = 0

    # One data file per passing run. A failing run stops in $fatal and
    # writes none, and its coverage is not counted.
    passed = []
    try:
        with open(os.path.join(build, "logs", "summary.txt"), encoding="utf-8") as summary:
            for line in summary:
                verdict, name = line.split()[:2]
                if verdict == "PASS":
                    passed.append(name)
                else:
                    print(f"coverage: {name} failed, its run is not counted")
    except OSError as error:
        return fail(f"no test tally, run make test first ({error})")
    files = []
    for name in sorted(passed):
        path = os.path.join(data_dir, f"{name}.dat")
        if os.path.isfile(path):
            files.append(path)
        else:
            errors += fail(f"no coverage data from {name}")
    if not files:
        return fail("no coverage data")

    merged = os.path.join(cov_dir, "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(cov_dir, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Code points of one source position are hit when any instance hits them
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        if fields.get("t") == "user" and path.startswith("rtl/chk/"):
            name = fields["h"].split(".")[-1].split("__DOT__")[-1]
            covers[(name, path, int(fields["l"]))] += count
        elif fields.get("page", "").startswith(("v_line/", "v_branch/")) \
                and re.fullmatch(r"rtl/[^/]+\.sv", path):
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("t"), fields.get("o"))
            code[key] += count

    # Exclusions
    try:
        exclusions = read_exclusions()
    except (OSError, ValueError) as error:
        return fail(str(error))
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, line, _, _, comment), count in sorted(code.items()):
        row = next((r for r in exclusions
                    if r["file"] == path and r["first"] <= line <= r["last"]
                    and r["arm"] in ("*", comment)), None)
        if row:
            row["points"] += 1
            row["hit"] += int(count > 0)
            continue
        slot = 0 if comment == LINE_COMMENT else 2
        totals[path][slot] += 1
        totals[path][slot + 1] += int(count > 0)
    for row in exclusions:
        if row["points"] == 0:
            errors += fail(f"{EXCLUSIONS}:{row['row']}: no coverage point in "
                           f"{row['file']} lines {row['first']}-{row['last']}")
        elif row["hit"]:
            print(f"coverage: note: {EXCLUSIONS}:{row['row']} excludes "
                  f"{row['hit']} point(s) that were hit")

    # Line and branch report
    print()
    print(f"{'File':<28} {'Lines':>15} {'Branches':>15} {'Total':>8}")
    overall = [0, 0, 0, 0]
    for path in sorted(totals, key=lambda p: percent(totals[p][1] + totals[p][3],
                                                      totals[p][0] + totals[p][2])):
        overall = [a + b for a, b in zip(overall, totals[path])]
        print_row(os.path.basename(path), totals[path])
    print_row("total", overall)
    total = percent(overall[1] + overall[3], overall[0] + overall[2])
    with open("rtl/grm.f", encoding="utf-8") as file_list:
        shipped = [line.strip() for line in file_list if line.strip().startswith("rtl/")]
    print("no coverage points: " +
          " ".join(os.path.basename(p) for p in shipped if p not in totals))
    print(f"excluded: {sum(r['points'] for r in exclusions)} points in {len(exclusions)} rows")
    print(f"runs counted: {len(files)}, annotated sources in {os.path.join(cov_dir, 'annotated')}")
    if total < LIMIT_PERCENT:
        errors += fail(f"total {total:.1f} % is under {LIMIT_PERCENT:.0f} %")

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
