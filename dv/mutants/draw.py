#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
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

ARB_UNITS = {
    "ptm_arb_ingress": "arb_ingress",
    "ptm_arb_flit_tx": "arb_flit_tx",
    "ptm_arb_dllp_tx": "arb_dllp_tx",
    "ptm_arb_map": "arb_dllp_tx",
    "ptm_arb_rx": "arb_rx",
    "ptm_arb_ctrl": "arb_ctrl",
    "ptm_arb_vlink": "arb_ctrl",
}

ARB_TEST = {
    "arb_ingress": "arb arb_random",
    "arb_flit_tx": "arb arb_random",
    "arb_dllp_tx": "arb arb_random",
    "arb_rx": "arb arb_random",
    "arb_ctrl": "arb arb_registers",
}

AXB_UNITS = {
    "ptm_axb_wait_fifo": "axb_tx_arb",
    "ptm_axb_ob_write": "axb_ob_write",
    "ptm_axb_ob_write_src": "axb_ob_write",
    "ptm_axb_ob_read": "axb_ob_read",
    "ptm_axb_cpl_rx": "axb_cpl_rx",
    "ptm_axb_cpl_tags": "axb_cpl_rx",
    "ptm_axb_cpl_slots": "axb_cpl_rx",
    "ptm_axb_cpl_rd": "axb_cpl_rx",
    "ptm_axb_rx_parse": "axb_rx_parse",
    "ptm_axb_ib_write": "axb_ib_write",
    "ptm_axb_ib_read": "axb_ib_read",
    "ptm_axb_tx_arb": "axb_tx_arb",
    "ptm_axb_ctrl": "axb_ctrl",
}

# The arbiter's draw gives every unit an equal share, because its units differ more in size
# than the adapter's. Its own signal names add to the shared patterns, which would take
# cfg.active or flits_left for data and stage_in or shifted for control. Width checks, $error
# calls and lint sinks are left out, since a fault there only stops the build or changes nothing.
BLOCKS = {
    "adapter": {
        "sources": ["rtl/core", "rtl/lib"],
        "skip_files": {"ptm_adapter.sv"},
        "units": UNITS,
        "tests": DEFAULT_TEST,
        "default_test": "top stress",
        "seed": 20,
        "spread": False,
        "control": None,
        "data": None,
        "skip_lines": None,
    },
    "arbiter": {
        "sources": ["rtl/arb"],
        "skip_files": {"ptm_stack_arb.sv"},
        "units": ARB_UNITS,
        "tests": ARB_TEST,
        "default_test": "arb arb_random",
        "seed": 21,
        "spread": True,
        "control": re.compile(r"(active|flush|left|turn|limit|sent|got)", re.IGNORECASE),
        "data": re.compile(r"^(head|stage_in|assembled|partial|shifted|ser_shifted|\w*_entry)$"),
        "skip_lines": re.compile(r"\$error|\bunused_|begin\s*:\s*g_width_check"),
    },
    "bridge": {
        "sources": ["rtl/axb"],
        "skip_files": {"ptm_axi_bridge.sv"},
        "units": AXB_UNITS,
        "tests": {},
        "default_test": "axb axb_random",
        "seed": 22,
        "spread": True,
        "control": re.compile(r"(take|push|pop|grant|eligible|credit|gate|drop|session|tick|quarantine|"
                              r"outstanding|full|empty|done|issue|free)", re.IGNORECASE),
        "data": re.compile(r"^(line|lane|beat|addr|\w*_addr|\w*_data|\w*_be|length|\w*_length)$"),
        "skip_lines": re.compile(r"\$error|\bunused_"),
    },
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


def candidates(block):
    """Every line that some operator can change, with its class."""
    found = []
    for folder in block["sources"]:
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name in block["skip_files"]:
                continue
            unit = block["units"].get(path.stem, "lib" if folder.endswith("lib") else path.stem)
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
                if block["skip_lines"] and block["skip_lines"].search(text):
                    continue
                operators = [name for name, function in OPERATORS if function(code)]
                if not operators:
                    continue
                # the class follows the assigned signal, and every condition is control
                target = ASSIGNMENT.match(CASE_LABEL.sub("", text))
                base = re.split(r"[\[\s<=]", target.group("lhs").replace("assign ", ""))[0] if target else ""
                condition = re.search(r"\bif\s*\(|\bcase\b|&&|\|\||==|!=|\?", text)
                own_control = block["control"] and block["control"].search(base)
                if condition or not target or CONTROL_TARGET.search(base) or own_control:
                    kind = "control"
                elif DATA_TARGET.search(base) or block["data"] and block["data"].search(base):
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
    """The rows, and the note lines between the title and the column names."""
    rows = []
    notes = []
    if not table.exists():
        return rows, notes
    for line in table.read_text().splitlines():
        if line.startswith("#") and line != HEADER:
            notes.append(line)
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, notes


def write_table(table, rows, notes):
    lines = [HEADER] + notes + ["\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    table.write_text("\n".join(lines) + "\n")


def split(pool, count, kinds, spread):
    """Rows to draw for each (unit, class), or None if the pool is too small."""
    if not spread:
        if len(kinds) == 1:
            return {(None, kinds[0]): count}
        return {(None, kinds[0]): (count + 1) // 2, (None, kinds[1]): count // 2}

    # an equal share per unit, the classes taken in turn
    units = sorted({entry["unit"] for entry in pool})
    have = {(unit, kind): sum(1 for entry in pool if entry["unit"] == unit and entry["class"] == kind)
            for unit in units for kind in kinds}
    plan = dict.fromkeys(have, 0)
    for index in range(count):
        plan[(units[index % len(units)], kinds[index % len(kinds)])] += 1

    # A unit short of lines of one class trades rows with the next units in turn, so every unit
    # keeps its share and the split between the classes holds.
    turn = 0
    for kind in kinds:
        other = [item for item in kinds if item != kind]
        for unit in units:
            while plan[(unit, kind)] > have[(unit, kind)]:
                givers = [name for name in units if plan[(name, kind)] < have[(name, kind)]
                          and all(plan[(name, item)] > 0 for item in other)]
                if not givers:
                    return None
                giver = min(givers, key=lambda name: (units.index(name) - turn) % len(units))
                turn = units.index(giver) + 1
                plan[(unit, kind)] -= 1
                plan[(giver, kind)] += 1
                for item in other:
                    plan[(unit, item)] += 1
                    plan[(giver, item)] -= 1
    return plan


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="adapter",
                        help="draw from this block's units")
    parser.add_argument("--count", type=int, default=30, help="lines to draw, half of them control")
    parser.add_argument("--seed", type=int, help="default: the block's first seed")
    parser.add_argument("--add", action="store_true", help="append to the existing table")
    parser.add_argument("--kind", choices=["control", "datapath"], help="draw this class only")
    parser.add_argument("--unit", help="draw from this unit only")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    block = BLOCKS[args.block]
    seed = block["seed"] if args.seed is None else args.seed
    pool = candidates(block)
    if args.unit:
        pool = [entry for entry in pool if entry["unit"] == args.unit]
    if args.list:
        for entry in pool:
            print(f"{entry['class']:9} {entry['unit']:12} {entry['file']}:{entry['line']}: "
                  f"{entry['code'].strip()}")
        return 0

    rows, notes = read_table(args.table)
    if rows and not args.add:
        print("mutants.tsv exists; later draws only add rows (use --add with a new seed)",
              file=sys.stderr)
        return 1

    # lines already in the table are not drawn again
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [entry for entry in pool if (entry["file"], entry["code"].strip()) not in taken]

    rng = random.Random(seed)
    kinds = [args.kind] if args.kind else ["control", "datapath"]
    plan = split(pool, args.count, kinds, block["spread"])
    if plan is None:
        print(f"too few {' or '.join(kinds)} lines to draw {args.count}", file=sys.stderr)
        return 1
    drawn = []
    for (unit, kind), count in plan.items():
        group = [entry for entry in pool
                 if entry["class"] == kind and unit in (None, entry["unit"])]
        if len(group) < count:
            print(f"only {len(group)} {kind} lines to draw from", file=sys.stderr)
            return 1
        drawn += rng.sample(group, count)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    first_id = next_id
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
            "test": block["tests"].get(entry["unit"], block["default_test"]),
            "status": "not run",
        })
        next_id += 1

    if args.add:
        command = f"draw.py --block {args.block} --add --seed {seed} --count {args.count}"
        command += f" --kind {args.kind}" if args.kind else ""
        command += f" --unit {args.unit}" if args.unit else ""
        drawn_ids = f"m{first_id:02d} to m{next_id - 1:02d} were" if len(drawn) > 1 else f"m{first_id:02d} was"
        notes.append(f"# {drawn_ids} drawn with {command}.")
    write_table(args.table, rows, notes)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
