#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SOURCES = ["rtl/core", "rtl/lib"]
SKIP_FILES = {"ptm_adapter.sv"}
FIRST_SEED = 20
COLUMNS = ["id", "file", "line", "old", "new", "unit", "class", "operator", "test", "status"]
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of rtl/ only, "
          "never to the design itself.")

UNITS = {
    "ptm_fdi_tx": "fdi_tx",
    "ptm_dllp_tx": "dllp_tx",
    "ptm_dllp_slots": "dllp_tx",
    "ptm_retry": "retry",
    "ptm_rdi_tx": "rdi_tx",
    "ptm_rdi_rx": "rdi_rx",
    "ptm_dlp_rx": "dlp_rx",
    "ptm_ctrl": "ctrl",
}

# first guess at the test, refined by hand in the table
DEFAULT_TEST = {
    "retry": "retry random_a",
    "dllp_tx": "dllp_tx random",
    "lib": "top stress",
}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|localparam|parameter|typedef|input|output|inout|"
    r"import|export|module|endmodule|interface|endinterface|modport|genvar|function|endfunction|"
    r"task|endtask|package|endpackage|generate|endgenerate|always_ff|always_comb|always_latch|"
    r"always|initial|begin|end|endcase|else|default|case|unique|priority|return|`)\b")
INSTANCE = re.compile(r"^(\.\w+\s*\(|\w+\s*(#\s*\()|\w+\s+u_\w+|\)\s*u_\w+|\);?$)")
DATA_TARGET = re.compile(
    r"(data|crc|dlp|byte|word|payload|hdr|header|mask|match|value|dllp|row|column|field|"
    r"marker|clean|flit|bits|cfg)", re.IGNORECASE)
CONTROL_TARGET = re.compile(
    r"(^(ev|ev_q|events|events_q)\.|valid|ready|req|fixed|flag|state|count|level|ptr|pending|owed)",
    re.IGNORECASE)
CASE_LABEL = re.compile(r"^[A-Z_][\w, ]*:\s*(?!=)")
ASSIGNMENT = re.compile(r"^(?P<lhs>(assign\s+)?[\w.]+(\[[^\]]*\])*\s*(<=|=)\s*)(?P<rhs>[^;]+);\s*$")
TERM = r"!?(?:[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*|\([^()]*\))"
DROP = re.compile(r"\s*(&&|\|\||(?<![&|])[&|^](?![&|]))\s*" + TERM + r"(?=\s*(\)|;|&&|\|\||[&|^]|$))")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def in_brackets(text, index):
    return text.count("[", 0, index) > text.count("]", 0, index)


def depth(text, index):
    return text.count("(", 0, index) - text.count(")", 0, index)


def op_equality(code):
    out = []
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        new = "!=" if match.group(1) == "==" else "=="
        out.append(code[:match.start()] + new + code[match.end():])
    return out


def op_and_or(code):
    out = []
    for match in re.finditer(r"&&|\|\||(?<![&|'])[&|](?![&|=])", code):
        token = match.group(0)
        new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[token]
        out.append(code[:match.start()] + new + code[match.end():])
    return out


def op_invert(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return []
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end():index]
                return [code[:match.end()] + "!(" + inner + ")" + code[index:]]
    return []


def op_xor(code):
    out = []
    for match in re.finditer(r"(?<![~^])\^(?![~=])", code):
        out.append(code[:match.start()] + "|" + code[match.end():])
    return out


def op_plus_minus(code):
    out = []
    for match in re.finditer(r"(?<![+\-\[:])\s([+-])\s(?![+\-=])", code):
        if in_brackets(code, match.start()):
            continue
        new = "-" if match.group(1) == "+" else "+"
        out.append(code[:match.start(1)] + new + code[match.end(1):])
    return out


def op_constant(code):
    out = []
    for match in re.finditer(r"(?<![\w'.$])(\d+'[dD])?(\d+)(?![\w'.])", code):
        if in_brackets(code, match.start()):
            continue
        prefix = match.group(1) or ""
        value = int(match.group(2))
        out.append(code[:match.start()] + prefix + str(value + 1) + code[match.end():])
    return out


def op_relational(code):
    out = []
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code):
        # outside parentheses <= is the non-blocking assignment
        if in_brackets(code, match.start()) or match.group(1) == "<=" and depth(code, match.start()) == 0:
            continue
        new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        out.append(code[:match.start()] + new + code[match.end():])
    return out


def op_drop(code):
    return [code[:match.start()] + code[match.end():] for match in DROP.finditer(code)]


def op_stuck(code):
    match = ASSIGNMENT.match(code.strip())
    if not match or re.fullmatch(r"\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*", match.group("rhs")):
        return []
    indent = code[:len(code) - len(code.lstrip())]
    return [indent + match.group("lhs") + value + ";" for value in ("'0", "'1")]


OPERATORS = [
    ("swap == and !=", op_equality),
    ("swap and and or", op_and_or),
    ("swap ^ and |", op_xor),
    ("swap + and -", op_plus_minus),
    ("invert condition", op_invert),
    ("constant off by one", op_constant),
    ("swap < and <=", op_relational),
    ("drop a term", op_drop),
    ("stuck at 0 or 1", op_stuck),
]


def candidates():
    """Every line that some operator can change, with its class."""
    found = []
    for folder in SOURCES:
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name in SKIP_FILES:
                continue
            unit = UNITS.get(path.stem, "lib" if folder.endswith("lib") else path.stem)
            in_header = False
            for number, line in enumerate(path.read_text().splitlines(), start=1):
                code = code_part(line)
                text = code.strip()
                if re.match(r"^module\b", text):
                    in_header = True
                if in_header:
                    if text.endswith(");"):
                        in_header = False
                    continue
                if not text or DECLARATION.match(text) and not re.match(r"^(else|end)\b.*\bif\b", text):
                    continue
                if INSTANCE.match(text) or "rst_n" in text:
                    continue
                operators = [name for name, function in OPERATORS if function(code)]
                if not operators:
                    continue
                # the class follows the assigned signal, and every condition is control
                target = ASSIGNMENT.match(CASE_LABEL.sub("", text))
                base = re.split(r"[\[\s<=]", target.group("lhs").replace("assign ", ""))[0] if target else ""
                condition = re.search(r"\bif\s*\(|\bcase\b|&&|\|\||==|!=|\?", text)
                if condition or not target or CONTROL_TARGET.search(base):
                    kind = "control"
                elif DATA_TARGET.search(base):
                    kind = "datapath"
                else:
                    kind = "control"
                found.append({
                    "file": str(path.relative_to(ROOT)),
                    "line": number,
                    "code": code,
                    "unit": unit,
                    "class": kind,
                })
    return found


def read_table(table):
    if not table.exists():
        return []
    rows = []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(table, rows):
    lines = [HEADER, "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    table.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="lines to draw, half of them control")
    parser.add_argument("--seed", type=int, default=FIRST_SEED)
    parser.add_argument("--add", action="store_true", help="append to the existing table")
    parser.add_argument("--kind", choices=["control", "datapath"], help="draw this class only")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    pool = candidates()
    if args.list:
        for entry in pool:
            print(f"{entry['class']:9} {entry['file']}:{entry['line']}: {entry['code'].strip()}")
        return 0

    rows = read_table(args.table)
    if rows and not args.add:
        print("mutants.tsv exists; later draws only add rows (use --add with a new seed)",
              file=sys.stderr)
        return 1

    # lines already in the table are not drawn again
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [entry for entry in pool if (entry["file"], entry["code"].strip()) not in taken]

    rng = random.Random(args.seed)
    drawn = []
    split = (("control", (args.count + 1) // 2), ("datapath", args.count // 2))
    if args.kind:
        split = ((args.kind, args.count),)
    for kind, count in split:
        group = [entry for entry in pool if entry["class"] == kind]
        if len(group) < count:
            print(f"only {len(group)} {kind} lines to draw from", file=sys.stderr)
            return 1
        drawn += rng.sample(group, count)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for entry in sorted(drawn, key=lambda item: (item["file"], item["line"])):
        choices = [(name, function(entry["code"])) for name, function in OPERATORS]
        name, variants = rng.choice([choice for choice in choices if choice[1]])
        new = rng.choice(variants)
        rows.append({
            "id": f"m{next_id:02d}",
            "file": entry["file"],
            "line": entry["line"],
            "old": entry["code"].strip(),
            "new": new.strip(),
            "unit": entry["unit"],
            "class": entry["class"],
            "operator": name,
            "test": DEFAULT_TEST.get(entry["unit"], "top stress"),
            "status": "not run",
        })
        next_id += 1

    write_table(args.table, rows)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
