#!/usr/bin/env python3
# ============================================================================
# mutate.py : mutation operators, candidate lines and mutant application
# ============================================================================

import argparse
import csv
import os
import re
import sys

CONTROL_UNITS = ("arb", "retx", "rxseq", "lsm", "pex", "csr")
DATAPATH_UNITS = ("fdi", "txfmt", "txpack", "parity", "rxunpack")

PROVED_PREFIX = "equivalent, proved by "
COLUMNS = ("id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver")

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Each operator takes its first place in the code part of a line, with the
# comment, the assignment target and part-select ranges blanked out.
OPERAND_END = r"[\w)\]}']\s*"

BINARY = [
    ("eq-to-ne", r"(?<![=!<>])(?P<op>==)(?!=)", "!="),
    ("ne-to-eq", r"(?P<op>!=)(?!=)", "=="),
    ("land-to-lor", r"(?P<op>&&)", "||"),
    ("lor-to-land", r"(?P<op>\|\|)", "&&"),
    ("and-to-or", OPERAND_END + r"(?P<op>&)(?![&=])", "|"),
    ("or-to-and", OPERAND_END + r"(?P<op>\|)(?![|=])", "&"),
    ("xor-to-or", OPERAND_END + r"(?P<op>\^)(?!~)", "|"),
    ("add-to-sub", OPERAND_END + r"(?P<op>\+)(?![+:])", "-"),
    ("sub-to-add", OPERAND_END + r"(?P<op>-)(?![-:>])", "+"),
    ("le-to-lt", r"(?<![<>=!])(?P<op><=)", "<"),
    ("lt-to-le", r"(?<!<)(?P<op><)(?![<=])", "<="),
    ("ge-to-gt", r"(?<![<>=!])(?P<op>>=)", ">"),
    ("gt-to-ge", r"(?<![>-])(?P<op>>)(?![>=])", ">="),
]
OPERATOR_NAMES = [name for name, _, _ in BINARY] + [
    "not-dropped", "condition-inverted", "constant-flipped", "reset-flipped"]

LITERAL = re.compile(r"\b(\d+)'([bBhHdD])([0-9a-fA-F_]+)\b")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-*{}, ']+?\s*)(<=|=)(?!=)")
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
SKIP_LINE = re.compile(
    r"^\s*(module|endmodule|input|output|inout|parameter|localparam|genvar|integer|"
    r"reg|function|endfunction|task|endtask|for|`)\b")


def mask(text, start, end):
    return text[:start] + " " * (end - start) + text[end:]


def code_view(line):
    """Return the line with comments, strings, assignment target and ranges blanked."""
    view = line.rstrip("\n")
    comment = view.find("//")
    if comment >= 0:
        view = mask(view, comment, len(view))
    for match in re.finditer(r'"[^"]*"', view):
        view = mask(view, match.start(), match.end())
    assign = ASSIGN.match(view)
    if assign:
        view = mask(view, 0, assign.end())
    condition = re.search(r"\bif\s*\(", view)
    if condition:
        close = matching_paren(view, condition.end() - 1)
        if close is not None:
            statement = ASSIGN.match(view[close + 1:])
            if statement:
                view = mask(view, close + 1, close + 1 + statement.end())
    for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", view):
        view = mask(view, match.start(), match.end())
    return view


def flip_literal(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
    radix = {"b": 2, "h": 16, "d": 10}[base]
    try:
        value = int(digits, radix) ^ 1
    except ValueError:
        return None
    if base == "b":
        text = format(value, "b").zfill(len(digits))
    elif base == "h":
        text = format(value, "X" if digits.upper() == digits else "x").zfill(len(digits))
    else:
        text = str(value)
    return f"{width}'{match.group(2)}{text}"


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def mutations(line, in_reset):
    """All (operator, new line) pairs that apply to one source line."""
    if SKIP_LINE.match(line) or not line.strip() or "\t" in line:
        return []
    view = code_view(line)
    if not view.strip():
        return []
    found = []

    for name, pattern, replacement in BINARY:
        match = re.search(pattern, view)
        if match:
            start, end = match.span("op")
            found.append((name, line[:start] + replacement + line[end:]))

    match = re.search(r"!(?!=)", view)
    if match:
        found.append(("not-dropped", line[:match.start()] + line[match.end():]))

    match = re.search(r"\bif\s*\(", view)
    if match:
        close = matching_paren(view, match.end() - 1)
        if close is not None:
            inner = line[match.end():close]
            found.append(("condition-inverted",
                          line[:match.end()] + "!(" + inner + ")" + line[close:]))

    match = LITERAL.search(view)
    if match:
        flipped = flip_literal(LITERAL.match(line, match.start()))
        if flipped:
            name = "reset-flipped" if in_reset and ASSIGN.match(line) else "constant-flipped"
            found.append((name, line[:match.start()] + flipped + line[match.end():]))
    return found


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def unit_of(path):
    """Unit of an RTL file: its folder, or for shared files the file name."""
    parts = path.split("/")
    if len(parts) < 3 or parts[0] != "rtl":
        return None
    if parts[1] == "common":
        return re.sub(r"^bkd_|\.v$", "", parts[-1])
    return parts[1]


def class_of(path):
    unit = unit_of(path)
    if unit in CONTROL_UNITS:
        return "control"
    if unit in DATAPATH_UNITS or path.startswith("rtl/common/"):
        return "datapath"
    return None


def rtl_files(flist):
    files = []
    with open(flist, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//", 1)[0].strip()
            if not line or line.startswith(("#", "+", "-")):
                continue
            if class_of(line) and not line.endswith("_model.v"):
                files.append(line)
    return files


def scan(lines):
    """Yield (line number, text, mutations) for every qualifying line of a file."""
    in_block_comment = False
    in_reset = False
    for number, line in enumerate(lines, 1):
        if in_block_comment:
            in_block_comment = "*/" not in line
            continue
        if line.lstrip().startswith("/*"):
            in_block_comment = "*/" not in line
            continue
        if RESET_IF.search(line):
            in_reset = True
        elif re.search(r"\belse\b", code_view(line)):
            in_reset = False
        found = mutations(line, in_reset)
        if found:
            yield number, line, found


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read().split("\n")


def candidates(flist):
    """Yield (unit, class, file, line number, text, mutations) for every qualifying line."""
    for path in rtl_files(flist):
        for number, line, found in scan(read_lines(path)):
            yield unit_of(path), class_of(path), path, number, line, found


def command_candidates(args):
    for unit, unit_class, path, number, line, found in candidates(args.flist):
        operators = ",".join(name for name, _ in found)
        print(f"{unit_class}\t{unit}\t{path}\t{number}\t{operators}")


def command_mutate(args):
    for number, _, found in scan(read_lines(args.file)):
        if number != args.line:
            continue
        for name, new in found:
            if name == args.operator:
                print(new.strip())
                return 0
    print(f"{args.file}:{args.line}: operator {args.operator} does not apply", file=sys.stderr)
    return 1


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    with open(path, encoding="utf-8", newline="") as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    reader = csv.reader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    header = next(reader, None)
    if tuple(header or ()) != COLUMNS:
        raise ValueError(f"{path}: header must be {' '.join(COLUMNS)}")
    for number, fields in enumerate(reader, 2):
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{path}: row {number} has {len(fields)} fields, not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def locate(row, root):
    """Return the line number of the row's old text in the tree, or None if it is gone."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    lines = read_lines(path)
    recorded = int(row["line"])
    if 0 < recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded
    places = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not places:
        return None
    return min(places, key=lambda place: abs(place - recorded))


def command_apply(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    row = rows.get(args.id)
    if row is None:
        print(f"no mutant {args.id} in {args.table}", file=sys.stderr)
        return 2
    place = locate(row, args.root)
    if place is None:
        print(f"mutant {args.id}: line gone from {row['file']}", file=sys.stderr)
        return 3
    path = os.path.join(args.root, row["file"])
    lines = read_lines(path)
    indent = lines[place - 1][:len(lines[place - 1]) - len(lines[place - 1].lstrip())]
    lines[place - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"{row['file']}:{place}")
    return 0


def command_check(args):
    rows = read_table(args.table)
    errors = []
    ids = set()
    for row in rows:
        if row["id"] in ids:
            errors.append(f"mutant {row['id']} listed twice")
        ids.add(row["id"])
        if row["operator"] not in OPERATOR_NAMES:
            errors.append(f"mutant {row['id']}: unknown operator {row['operator']}")
        if row["old"] == row["new"]:
            errors.append(f"mutant {row['id']}: new text equals old text")
    # A survivor proved equivalent names its proof folder, which must exist.
    # Only the other entries count as waivers.
    waived = []
    for row in rows:
        if row["waiver"] in ("", "-"):
            continue
        if row["waiver"].startswith(PROVED_PREFIX):
            proof = row["waiver"][len(PROVED_PREFIX):].strip()
            if not os.path.isdir(proof):
                errors.append(f"mutant {row['id']}: proof folder {proof} not found")
            continue
        waived.append(row["id"])
    if len(waived) > 2:
        errors.append(f"{len(waived)} waivers ({', '.join(waived)}), at most 2 are allowed")
    for error in errors:
        print(error)
    return 1 if errors else 0


def command_rows(args):
    units = set(args.units.split())
    for row in read_table(args.table):
        if args.all or row["unit"] in units:
            print("\t".join(row[column] for column in ("id", "unit", "test", "waiver")))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Mutant operators and table helpers.")
    commands = parser.add_subparsers(dest="command", required=True)

    sub = commands.add_parser("candidates", help="list qualifying lines")
    sub.add_argument("--flist", required=True)
    sub.set_defaults(handler=command_candidates)

    sub = commands.add_parser("mutate", help="print a line with one operator applied")
    sub.add_argument("--file", required=True)
    sub.add_argument("--line", type=int, required=True)
    sub.add_argument("--operator", required=True)
    sub.set_defaults(handler=command_mutate)

    sub = commands.add_parser("apply", help="apply one mutant of the table to a tree")
    sub.add_argument("--table", required=True)
    sub.add_argument("--id", required=True)
    sub.add_argument("--root", required=True)
    sub.set_defaults(handler=command_apply)

    sub = commands.add_parser("check", help="check the table")
    sub.add_argument("--table", required=True)
    sub.set_defaults(handler=command_check)

    sub = commands.add_parser("rows", help="list the rows of some units")
    sub.add_argument("--table", required=True)
    sub.add_argument("--units", default="")
    sub.add_argument("--all", action="store_true")
    sub.set_defaults(handler=command_rows)

    args = parser.parse_args()
    try:
        return args.handler(args) or 0
    except ValueError as error:
        print(error, file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
