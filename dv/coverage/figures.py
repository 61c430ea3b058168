#!/usr/bin/env python3
"""Line, branch and cover-point figures from Verilator coverage data, checked against the test plan."""
import collections
import os
import re
import sys

# Each block is measured on the benches that test it. The looped system bench holds the adapter
# too, but the adapter's figures come from its own benches alone.
BLOCKS = (
    {"name": "adapter", "title": "rtl/core and rtl/lib",
     "source": re.compile(r"rtl/(core|lib)/[^/]+\.sv$"),
     "measured_by": lambda bench: bench not in ("arb", "sys")},
    {"name": "arbiter", "title": "rtl/arb",
     "source": re.compile(r"rtl/arb/[^/]+\.sv$"),
     "measured_by": lambda bench: bench in ("arb", "sys")},
)
ARMS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
POINT = re.compile(r"C '(.*)' (\d+)$")
VARIANT = re.compile(r"(_w\d+)?(_macro)?$")
# test lists, and whether the plan names their tests with the bench
TEST_LISTS = (("dv/tests.list", False), ("dv/unit/tests.list", True), ("dv/arb/tests.list", False),
              ("dv/sys/tests.list", False))
PLAIN_BENCHES = ("top", "arb", "sys")
PLAN_COVER = re.compile(r"``([A-Za-z_][\w.\[\]]*)``$")
PLAN_TEST = re.compile(r"``([a-z0-9_]+(?: [a-z0-9_]+)?)``$")


def stop(text):
    print(f"coverage: {text}", file=sys.stderr)
    sys.exit(1)


def read_exclusions(path):
    rules = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            stop(f"{path}:{number}: expected a file, a line or range, and a reason")
        first = int(match.group(2))
        rules.append({"file": match.group(1), "first": first, "last": int(match.group(3) or first),
                      "reason": match.group(4), "used": 0})
    return rules


def source_lines(span, first):
    # Verilator lists the lines of a point's statements, and adds the line of an enclosing
    # generate loop, which we drop because it is not the point's own code.
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        if low:
            lines.update(range(int(low), int(high or low) + 1))
    return frozenset(line for line in lines if line >= first)


def bench_of(path):
    """The bench of a data file named after its build, bench[_wN][_macro][.test].dat."""
    variant = os.path.basename(path)[:-len(".dat")].partition(".")[0]
    return VARIANT.sub("", variant)


def block_of(source):
    for block in BLOCKS:
        if block["source"].search(source):
            return block
    return None


def read_points(paths):
    """Points of each block from its own benches, summed over instances and builds, and cover
    points."""
    points = collections.Counter()
    cover = collections.Counter()
    named = collections.Counter()
    for path in paths:
        ranks = collections.defaultdict(list)
        bench = bench_of(path)
        try:
            content = open(path).read().split("\n")
        except OSError:
            stop(f"cannot read {path}")
        for number, line in enumerate(content, 1):
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                stop(f"{path}:{number}: line not understood")
            try:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                kind, page, source, at = fields["t"], fields["page"], fields["f"], int(fields["l"])
            except (KeyError, ValueError):
                stop(f"{path}:{number}: point without type, page, file or line")
            hits = int(match.group(2))
            label = fields.get("o", "")
            # cover properties are named by label, covergroup bins by group, point and bin
            if page.startswith("v_user"):
                cover[(source, at, label)] += hits
                named[hierarchy(fields.get("h", label))] += hits
                continue
            if page.startswith("v_covergroup"):
                cover[(source, at, fields.get("h", label))] += hits
                continue
            block = block_of(source)
            if not block or not block["measured_by"](bench) or kind not in ("line", "branch"):
                continue
            if label != "block" and label not in ARMS:
                stop(f"{path}:{number}: point of unknown kind {label}")
            span = source_lines(fields.get("S", str(at)), at)
            # Verilator numbers points per elaborated module, and the DLLP widths elaborate
            # differently, so we name a point by its place and its rank among its twins.
            ranks[(fields.get("h", ""), source, at, kind, label, span)].append(
                (int(fields.get("n", 0)), hits))
        for (_, source, at, kind, label, span), twins in ranks.items():
            for rank, (_, hits) in enumerate(sorted(twins)):
                points[(source, at, kind, label, span, rank)] += hits
    return points, cover, named


def read_runs(folder):
    """Cover-point hits per test, from the data file of each run (variant.test.dat)."""
    runs = {}
    try:
        names = sorted(os.listdir(folder))
    except OSError:
        stop(f"cannot read {folder}")
    for name in names:
        if not name.endswith(".dat"):
            continue
        test = name[:-len(".dat")].partition(".")[2]
        bench = bench_of(name)
        key = test if bench in PLAIN_BENCHES else f"{bench} {test}"
        hits = runs.setdefault(key, collections.Counter())
        for number, line in enumerate(open(os.path.join(folder, name)), 1):
            match = POINT.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("page", "").startswith("v_user"):
                hits[hierarchy(fields.get("h", fields.get("o", "")))] += int(match.group(2))
    return runs


def listed_tests():
    """Unit tests as bench and name, the others by name, as the plan names them."""
    tests = set()
    for path, with_bench in TEST_LISTS:
        try:
            lines = open(path).read().split("\n")
        except OSError:
            stop(f"cannot read {path}")
        for line in lines:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            name = " ".join(words[:2]) if with_bench else words[0]
            if name in tests:
                stop(f"{path}: test {name} is in another list too, so the plan cannot name it")
            tests.add(name)
    return tests


def read_plan(path):
    """Rows of the plan's list-table with a cover point column, as (row, cover point, tests)."""
    try:
        lines = open(path).read().split("\n")
    except OSError:
        stop(f"cannot read {path}")
    tables = []
    table = None
    for number, line in enumerate(lines, 1):
        if line.startswith(".. list-table::"):
            table = []
            tables.append(table)
            continue
        if table is None:
            continue
        if line.startswith("   * - "):
            table.append([[number, line[7:].strip()]])
        elif line.startswith("     - ") and table:
            table[-1].append([number, line[7:].strip()])
        elif line.startswith("       ") and table and line.strip():
            table[-1][-1][1] += " " + line.strip()
        elif line.strip() and not line.startswith("   "):
            table = None
    plans = [t for t in tables if t and [cell[1] for cell in t[0]] ==
             ["Row", "Case", "Cover point", "Tests"]]
    if len(plans) != 1:
        stop(f"{path}: expected one table with the columns Row, Case, Cover point and Tests")
    rows = []
    for cells in plans[0][1:]:
        number = cells[0][0]
        if len(cells) != 4:
            stop(f"{path}:{number}: row of {len(cells)} cells, expected 4")
        row, case, point, tests = (cell[1] for cell in cells)
        match = PLAN_COVER.match(point)
        names = [PLAN_TEST.match(item.strip()) for item in tests.split(",")]
        if not row or not case or not match or not all(names):
            stop(f"{path}:{number}: row not understood, expected a name, a case, one ``cover "
                 f"point`` and a comma-separated list of ``tests``")
        rows.append((row, match.group(1), [name.group(1) for name in names]))
    if not rows:
        stop(f"{path}: the plan table has no rows")
    return rows


def check_plan(plan_path, named, runs):
    """Every row's cover point is in the build and hit, and hit by each test the row names."""
    rows = read_plan(plan_path)
    tests = listed_tests()
    problems = []
    for row, point, names in rows:
        if point not in named:
            problems.append(f"{row}: cover point {point} is not in the build")
            continue
        if named[point] == 0:
            problems.append(f"{row}: cover point {point} was never hit")
        for test in names:
            if test not in tests:
                problems.append(f"{row}: test {test} is in no test list")
            elif test not in runs:
                problems.append(f"{row}: test {test} left no coverage data")
            elif runs[test][point] == 0:
                problems.append(f"{row}: test {test} does not hit {point}")
    for problem in problems:
        print(f"test plan {problem}")
    points = {point for _, point, _ in rows}
    if not problems:
        print(f"test plan: {len(rows)} rows, {len(points)} cover points, each hit by the tests "
              f"its row names")
    return 1 if problems else 0


def hierarchy(name):
    # Verilator joins a generate block to the name below it with __DOT__
    return name.replace("__DOT__", ".")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    exclusion_path, target, summary_path = sys.argv[1], float(sys.argv[2]), sys.argv[3]
    plan_path, runs_folder = sys.argv[4], sys.argv[5]
    rules = read_exclusions(exclusion_path)
    points, cover, named = read_points(sys.argv[6:])
    runs = read_runs(runs_folder)
    for block in BLOCKS:
        if not any(block_of(key[0]) is block for key in points):
            stop(f"no line or branch points of {block['title']} in the data")

    def rule_for(source, line):
        for rule in rules:
            if rule["file"] == source and rule["first"] <= line <= rule["last"]:
                return rule
        return None

    # Verilator files the arms of some if chains and every case item as lines, so we take
    # every if, else, case and ?: arm as a branch, whatever its type.
    # A source line counts once, and is covered when every statement point spanning it was hit.
    branches = {}
    line_state = {}
    for (source, at, kind, label, span, rank), hits in points.items():
        if label in ARMS:
            branches[(source, at, kind, label, span, rank)] = hits
        if label in ("cond_then", "cond_else"):
            continue
        # An if without an else still gets an else point on its own line, which must not mark
        # that line as missed when the condition was always true.
        if label == "else":
            span = span - {at}
        for line in span:
            line_state[(source, line)] = line_state.get((source, line), True) and hits > 0

    excluded = []
    totals = {block["name"]: collections.defaultdict(
        lambda: {"lines": [0, 0], "branches": [0, 0]}) for block in BLOCKS}
    misses = collections.defaultdict(set)

    def count(source, line, group, covered, what):
        rule = rule_for(source, line)
        if rule:
            rule["used"] += 1
            excluded.append((source, line, what, covered, rule))
            return
        block_totals = totals[block_of(source)["name"]]
        for name in (source, "overall"):
            block_totals[name][group][0] += covered
            block_totals[name][group][1] += 1
        if not covered:
            misses[source].add((line, what))

    for (source, line), covered in line_state.items():
        count(source, line, "lines", covered, "line")
    for (source, at, _, label, _, _), hits in branches.items():
        count(source, at, "branches", hits > 0, f"branch {label}")

    texts = {}
    for source in {key[0] for key in line_state} | {key[0] for key in branches}:
        try:
            texts[source] = open(source).read().split("\n")
        except OSError:
            stop(f"cannot read {source}")

    def text_of(source, line):
        lines = texts[source]
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""

    report = []
    for block in BLOCKS:
        block_totals = totals[block["name"]]
        report += [f"{block['title']}:", f"{'file':34} {'lines':>20} {'branches':>20}"]
        for name in sorted(block_totals, key=lambda n: (n == "overall", n)):
            lines, arms = block_totals[name]["lines"], block_totals[name]["branches"]
            report.append(f"{name:34} {lines[0]:6}/{lines[1]:<6} {percent(*lines):5.1f}% "
                          f"{arms[0]:6}/{arms[1]:<6} {percent(*arms):5.1f}%")
        report.append("")
    report.append("excluded:")
    for rule in rules:
        taken = [item for item in excluded if item[4] is rule]
        lines = [item for item in taken if item[2] == "line"]
        arms = [item for item in taken if item[2] != "line"]
        report.append(f"  {rule['file']} {rule['first']}-{rule['last']}: {len(lines)} lines "
                      f"({sum(item[3] for item in lines)} hit), {len(arms)} branches "
                      f"({sum(item[3] for item in arms)} hit). {rule['reason']}")
    if not rules:
        report.append("  none")
    report += ["", "not reached by any test:"]
    for source in sorted(misses):
        for line, what in sorted(misses[source]):
            report.append(f"  {source}:{line} {what}: {text_of(source, line)}")
    if not misses:
        report.append("  none")
    report += ["", "cover points:"]
    for name, hits in sorted(named.items()):
        report.append(f"  {name}: {hits}")
    if not cover:
        report.append("  none")
    text = "\n".join(report) + "\n"
    with open(summary_path, "w") as summary:
        summary.write(text)
    print(text, end="")

    result = 0
    for block in BLOCKS:
        overall = totals[block["name"]]["overall"]
        for group in ("lines", "branches"):
            if not overall[group][1]:
                stop(f"no {group} of {block['title']} left to measure")
            figure = percent(*overall[group])
            verdict = "meets" if figure >= target else "misses"
            print(f"{block['title']} {group}: {figure:.1f}% {verdict} the {target:g}% target")
            result |= figure < target
    for rule in rules:
        if not rule["used"]:
            print(f"exclusion {rule['file']} {rule['first']}-{rule['last']} matches no point")
            result = 1
    if not cover:
        print("no cover points in the testbench or the checkers")
        result = 1
    unhit = sum(1 for hits in cover.values() if hits == 0)
    if unhit:
        print(f"cover points: {unhit} of {len(cover)} never hit")
        result = 1
    else:
        print(f"cover points: all {len(cover)} hit")
    result |= check_plan(plan_path, named, runs)
    return result


if __name__ == "__main__":
    sys.exit(main())
