#!/usr/bin/env python3
"""Line, branch and cover-point figures from Verilator coverage data."""
import collections
import re
import sys

MEASURED = re.compile(r"rtl/(core|lib)/[^/]+\.sv$")
ARMS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
POINT = re.compile(r"C '(.*)' (\d+)$")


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


def read_points(paths):
    """Points of rtl/core and rtl/lib, summed over instances and builds, and cover points."""
    points = collections.Counter()
    cover = collections.Counter()
    for path in paths:
        ranks = collections.defaultdict(list)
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
                continue
            if page.startswith("v_covergroup"):
                cover[(source, at, fields.get("h", label))] += hits
                continue
            if not MEASURED.search(source) or kind not in ("line", "branch"):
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
    return points, cover


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    exclusion_path, target, summary_path = sys.argv[1], float(sys.argv[2]), sys.argv[3]
    rules = read_exclusions(exclusion_path)
    points, cover = read_points(sys.argv[4:])
    if not points:
        stop("no line or branch points of rtl/core or rtl/lib in the data")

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
    totals = collections.defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0]})
    misses = collections.defaultdict(set)

    def count(source, line, group, covered, what):
        rule = rule_for(source, line)
        if rule:
            rule["used"] += 1
            excluded.append((source, line, what, covered, rule))
            return
        for name in (source, "overall"):
            totals[name][group][0] += covered
            totals[name][group][1] += 1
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

    report = [f"{'file':34} {'lines':>20} {'branches':>20}"]
    for name in sorted(totals, key=lambda n: (n == "overall", n)):
        lines, arms = totals[name]["lines"], totals[name]["branches"]
        report.append(f"{name:34} {lines[0]:6}/{lines[1]:<6} {percent(*lines):5.1f}% "
                      f"{arms[0]:6}/{arms[1]:<6} {percent(*arms):5.1f}%")
    report += ["", "excluded:"]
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
    for (source, line, label), hits in sorted(cover.items()):
        report.append(f"  {source}:{line} {label}: {hits}")
    if not cover:
        report.append("  none")
    text = "\n".join(report) + "\n"
    with open(summary_path, "w") as summary:
        summary.write(text)
    print(text, end="")

    result = 0
    overall = totals["overall"]
    for group in ("lines", "branches"):
        if not overall[group][1]:
            stop(f"no {group} left to measure")
        figure = percent(*overall[group])
        verdict = "meets" if figure >= target else "misses"
        print(f"{group}: {figure:.1f}% {verdict} the {target:g}% target")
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
    return result


if __name__ == "__main__":
    sys.exit(main())
