#!/usr/bin/env python3
"""Draw mutant rows for the named units and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "build", "enabled"]
TABLE_NOTE = ("# Deliberate test bugs. run.py applies each enabled row to a copy of the RTL,\n"
              "# never to the tree, and its test must fail on that copy.\n")

# Lines that only declare, or that hold no logic worth a fault
SKIP_START = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|shortint|"
    r"localparam|parameter|typedef|import|export|module|endmodule|package|"
    r"endpackage|function|endfunction|task|endtask|genvar|struct|enum|union|"
    r"begin|end\b|endcase|endgenerate|generate|always|initial|final|for\b|"
    r"foreach|while|repeat|return|default\s*:?\s*$|case\b|unique\b|priority\b|"
    r"`|\)|\}|[A-Za-z_]\w*\s*,\s*$|[A-Za-z_]\w*\s*=\s*[^;]*,\s*$)")
SKIP_ANYWHERE = re.compile(
    r"\$|\bassert\b|\bassume\b|\bcover\b|\bproperty\b|\bbind\b|\brst_n|: g_|#\($|\($|"
    r"^\.[A-Z]|^\*")
# A declaration of a user type, such as "beat_t beat_d;"
TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,]?$")
CONTROL_NAME = re.compile(
    r"(valid|ready|req|ack|en\b|enable|state|last|first|drop|kill|hold|full|empty|"
    r"count|level|ptr|sel\b|select|hit|busy|done|start|stall|abort|fence|pending|pend|load|"
    r"drain|accept|push|pop|grant|select)", re.IGNORECASE)
KEYWORDS = {
    "if", "else", "assign", "begin", "end", "case", "logic", "signed", "unsigned",
    "posedge", "negedge", "or", "and", "not", "inside", "unique", "priority", "for",
    "int", "automatic", "return", "default", "always_ff", "always_comb", "bit",
}


def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//", 1)[0].split("/*", 1)[0].rstrip()


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def expression_start(code):
    """Index where the right-hand side or condition of a line starts."""
    nonblocking = re.match(r"^\s*[\w\[\]\.:+\-*' ]+?\s*<=\s*", code)
    if nonblocking:
        return nonblocking.end()
    blocking = re.match(r"^\s*(assign\s+)?[\w\[\]\.:+\-*' ]+?\s*(\|=|&=|\+=|-=|=)(?!=)\s*", code)
    if blocking:
        return blocking.end()
    return 0


def replace_at(code, start, old, new):
    return code[:start] + new + code[start + len(old):]


def mutations(code):
    """Every (operator, kind, new code) that applies to one line of code."""
    found = []
    body = expression_start(code)

    # Invert a condition
    for match in re.finditer(r"\bif\s*\(", code):
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            condition = code[match.end():close]
            found.append(("invert condition", "control",
                          code[:match.end()] + "!(" + condition + ")" + code[close:]))
    question = code.find(" ? ", body)
    if question > body:
        condition = code[body:question]
        found.append(("invert condition", "control",
                      code[:body] + "!(" + condition + ")" + code[question:]))

    # Comparisons
    for match in re.finditer(r" (==|!=) ", code):
        swapped = " != " if match.group(1) == "==" else " == "
        found.append(("swap == and !=", "control",
                      replace_at(code, match.start(), match.group(0), swapped)))
    for match in re.finditer(r" (<=|<|>=|>) ", code[body:]):
        start = body + match.start()
        swapped = {"<": " <= ", "<=": " < ", ">": " >= ", ">=": " > "}[match.group(1)]
        found.append(("swap < and <=", "control",
                      replace_at(code, start, match.group(0), swapped)))

    # Logic operators
    for match in re.finditer(r" (&&|\|\|) ", code[body:]):
        start = body + match.start()
        swapped = " || " if match.group(1) == "&&" else " && "
        found.append(("swap && and ||", "control",
                      replace_at(code, start, match.group(0), swapped)))
    for match in re.finditer(r" (&|\|) ", code[body:]):
        start = body + match.start()
        swapped = " | " if match.group(1) == "&" else " & "
        found.append(("swap & and |", "data", replace_at(code, start, match.group(0), swapped)))

    # Arithmetic
    for match in re.finditer(r" (\+|-) ", code[body:]):
        start = body + match.start()
        swapped = " - " if match.group(1) == "+" else " + "
        found.append(("swap + and -", "data", replace_at(code, start, match.group(0), swapped)))

    # Constants, plain decimals outside of selects
    for match in re.finditer(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code[body:]):
        start = body + match.start()
        value = int(match.group(1))
        new_value = value + 1 if value == 0 else value - 1
        found.append(("constant +1/-1", "data",
                      replace_at(code, start, match.group(1), str(new_value))))
    for match in re.finditer(r"1'b([01])", code[body:]):
        start = body + match.start()
        flipped = "1'b0" if match.group(1) == "1" else "1'b1"
        found.append(("constant +1/-1", "data", replace_at(code, start, match.group(0), flipped)))

    # A signal replaced by zero, never from inside a select
    for match in re.finditer(r"(?<![\w.'$`])([a-z_]\w*)((?:\[[^\]]*\]|\.\w+)*)", code[body:]):
        name = match.group(1)
        if name in KEYWORDS or code[body + match.end():].lstrip().startswith("("):
            continue
        before = code[:body + match.start()]
        if before.count("[") != before.count("]"):
            continue
        start = body + match.start()
        found.append(("signal to 0", "data", replace_at(code, start, match.group(0), "'0")))

    return found


def classify(kind, code):
    if kind == "control":
        return kind
    target = re.match(r"^\s*(assign\s+)?([\w.]+)", code)
    if re.search(r"\bif\s*\(|\bcase\b| \? ", code):
        return "control"
    if target and CONTROL_NAME.search(target.group(2)) and "data" not in target.group(2):
        return "control"
    return "data"


def unit_names():
    units = Path("dv/unit/units.list")
    if not units.exists():
        return set()
    return {line.split()[0] for line in units.read_text().splitlines()
            if line.split() and not line.startswith("#")}


def unit_files(unit):
    # A file that belongs to a longer unit name with tests of its own is that unit's
    others = {name for name in unit_names() if name != unit and name.startswith(unit + "_")}
    files = sorted(Path("rtl").glob(f"{unit}.sv")) + sorted(
        path for path in Path("rtl").glob(f"{unit}_*.sv")
        if not any(path.stem == name or path.stem.startswith(name + "_") for name in others))
    files += sorted(Path("rtl/lib").glob(f"{unit}.sv"))
    return [path for path in files if path.is_file()]


def shuffled(items, random_source):
    """Items in the order that shuf gives with the fixed random source."""
    if not items:
        return []
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={random_source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def default_test(unit):
    units = Path("dv/unit/units.list")
    if units.exists():
        for line in units.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words and words[0] == unit:
                return words[0]
    tests = Path("dv/tests/tests.list")
    if tests.exists():
        for line in tests.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                return words[0]
    return ""


def read_table(path):
    rows = []
    if path.exists():
        lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
        if lines and lines[0].split("\t") != COLUMNS:
            raise SystemExit(f"ERROR: {path} does not start with the header " + " ".join(COLUMNS))
        for line in lines[1:]:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="unit names, separated by spaces")
    parser.add_argument("--count", type=int, required=True, help="rows to draw per unit")
    parser.add_argument("--table", required=True)
    parser.add_argument("--random-source", required=True)
    parser.add_argument("--test", default="", help="test that runs against every row drawn")
    parser.add_argument("--build", default="small", choices=["small", "large"],
                        help="build the rows drawn run in")
    parser.add_argument("--first-id", type=int, default=33,
                        help="lowest identifier for new rows, past every row ever drawn")
    parser.add_argument("--kind", default="both", choices=["both", "control", "data"],
                        help="draw only control or only data rows, to keep the table balanced")
    args = parser.parse_args()

    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    # Identifiers are never reused, also not those of rows that left the table
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] + [args.first_id - 1])
    new_rows = []
    problems = []

    for unit in args.units.split():
        files = unit_files(unit)
        if not files:
            problems.append(f"no RTL file for unit {unit}")
            continue
        test = args.test or default_test(unit)
        if not test:
            problems.append(f"no test for unit {unit}, give MUTANT_TEST")
            continue

        candidates = []
        for path in files:
            for number, line in enumerate(path.read_text().splitlines(), start=1):
                code = strip_comment(line)
                stripped = code.strip()
                if (not stripped or SKIP_START.match(stripped) or SKIP_ANYWHERE.search(stripped)
                        or TYPED_DECLARATION.match(stripped)):
                    continue
                if "\t" in line or (str(path), str(number)) in taken:
                    continue
                if mutations(code):
                    candidates.append((path, number, line))

        # Half of each unit's rows go to control logic, the rest to data
        wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
        if args.kind != "both":
            wanted = {"control": 0, "data": 0}
            wanted[args.kind] = args.count
        drawn = 0
        for path, number, line in shuffled(candidates, args.random_source):
            if drawn == args.count:
                break
            code = strip_comment(line)
            choices = [(operator, classify(kind, code), new_code)
                       for operator, kind, new_code in mutations(code)]
            choices = [choice for choice in choices if wanted[choice[1]] > 0]
            if not choices:
                continue
            operator, kind, new_code = shuffled(choices, args.random_source)[0]
            wanted[kind] -= 1
            indent = len(line) - len(line.lstrip())
            new_rows.append({
                "id": f"M{next_id:04d}",
                "unit": unit,
                "file": str(path),
                "line": str(number),
                "kind": kind,
                "old": line.strip(),
                "new": new_code[indent:].strip(),
                "test": test,
                "build": args.build,
                "enabled": "yes",
            })
            next_id += 1
            drawn += 1
        if drawn < args.count:
            problems.append(f"unit {unit}: only {drawn} of {args.count} lines could be drawn")

    if not table.exists() or not table.read_text().strip():
        table.write_text(TABLE_NOTE + "\t".join(COLUMNS) + "\n")
    with table.open("a") as out:
        for row in new_rows:
            out.write("\t".join(row[column] for column in COLUMNS) + "\n")

    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}: {row['new']}")
    for text in problems:
        print(f"ERROR: {text}")
    print(f"{len(new_rows)} rows appended to {table}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
