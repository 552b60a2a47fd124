#!/usr/bin/env python3
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
OPERATORS = HERE / "operators.txt"
UNITS = ["ingress", "tagpipe", "mshr", "data", "atomic", "share", "binv", "mem", "resp",
         "l1_intake", "l1_pipe", "l1_state", "l1_miss", "l1_data", "l1_port", "l1_resp"]
TOPS = {"bxw_top.sv", "bxw_l1_top.sv"}
NOTE = "# deliberate one-line RTL faults that test the tests; none of them is part of the design"
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "joined", "waiver"]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|typedef|"
    r"input|output|inout|import|module|endmodule|function|endfunction|task|struct|enum|var)\b"
)
SKIPPED = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|for|case|casez|unique|priority)\b|\$")
LVALUE = re.compile(r"^([A-Za-z_]\w*(\s*\[[^\]]*\]|\.\w+)*|\{[^}]*\})$")
ASSIGNMENT = re.compile(r"^(assign\s+)?(?P<lhs>[^=<>!]+?)\s*(?P<op><=|=)(?!=)\s*(?P<rhs>.*)$")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|busy|full|empty|count|credit|grant|req|enable|hold|freeze|stall|ok|pending|last|"
    r"done|hit|match|sel|head|tail|ptr|pointer|wait|block|issue|accept|take|push|pop|free|alloc|error|init)",
    re.IGNORECASE,
)
LITERAL = re.compile(r"\d*'[sS]?[bBdDhHoO][0-9a-fA-FxXzZ_]+|'[01xXzZ]")
LOGIC_OPERATOR = re.compile(r"==|!=|&&|\|\||<|>|!")


def load_operators():
    operators = []
    for line in OPERATORS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, kind, pattern, replacement = line.split()
            operators.append((name, kind, pattern, replacement))
    return operators


def unit_of(path, sources):
    module = path.stem
    for unit in UNITS:
        if module == f"bxw_{unit}" or module.startswith(f"bxw_{unit}_"):
            return unit
    for other in sources:
        if other != path and re.search(rf"\b{module}\b\s*(#|\w+\s*\()", other.read_text()):
            return unit_of(other, [s for s in sources if s != path])
    return None


def code_lines(text):
    """Yield (number, code) for lines outside comments, assertions and simulation-only blocks."""
    in_comment = False
    guards = []
    for number, raw in enumerate(text.splitlines(), start=1):
        line = raw
        if in_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_comment = False
        if "/*" in line:
            before, _, after = line.partition("/*")
            in_comment = "*/" not in after
            line = before
        code = line.split("//", 1)[0].strip()
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                guards.append([name == "SYNTHESIS", word == "ifndef" and name == "SYNTHESIS"])
            elif word == "else" and guards:
                guards[-1][1] = guards[-1][0] and not guards[-1][1]
            elif word == "elsif" and guards:
                guards[-1][1] = False
            elif word == "endif" and guards:
                guards.pop()
            continue
        if any(simulation_only for _, simulation_only in guards) or not code:
            continue
        yield number, code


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


def region_of(code):
    """Return (kind, start, end, lhs) of the expression a fault may touch, or None."""
    if DECLARATION.match(code) or SKIPPED.search(code):
        return None
    found = re.match(r"^(end\s+)?(else\s+)?if\s*\(", code)
    if found:
        open_at = found.end() - 1
        close_at = matching_paren(code, open_at)
        condition = code[open_at + 1:close_at]
        # generate conditions on parameters only choose structure
        if close_at < 0 or not re.search(r"\b[a-z_]\w*\b(?!')", condition) or ": gen_" in code or "rst_n" in condition:
            return None
        return "condition", open_at + 1, close_at, None
    found = ASSIGNMENT.match(code)
    if found and LVALUE.match(found.group("lhs").strip()):
        start = found.start("rhs")
        end = len(code) - 1 if code.endswith(";") else len(code)
        kind = "assignment" if code.endswith(";") else "partial"
        return kind, start, end, found.group("lhs").strip()
    if re.match(r"^(&&|\|\||\||&|\(|!|\?|:)", code):
        return "partial", 0, len(code) - 1 if code.endswith(";") else len(code), None
    return None


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def top_level_or_terms(expression):
    terms, depth, last = [], 0, 0
    index = 0
    while index < len(expression):
        char = expression[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "|" and not expression.startswith("|=", index):
            width = 2 if expression.startswith("||", index) else 1
            terms.append(expression[last:index])
            last = index + width
            index += width
            continue
        index += 1
    terms.append(expression[last:])
    return terms if len(terms) > 1 and all(t.strip() for t in terms) else None


def faults_of(code, operators):
    """Every (operator, new code) that applies to one line."""
    region = region_of(code)
    if region is None:
        return []
    kind, start, end, _ = region
    expression = code[start:end]
    faults = []
    for name, operator_kind, pattern, replacement in operators:
        if operator_kind == "swap":
            for found in re.finditer(pattern, expression):
                if outside_brackets(expression, found.start()):
                    changed = expression[: found.start()] + replacement + expression[found.end():]
                    faults.append((name, code[:start] + changed + code[end:]))
                    break
        elif operator_kind == "invert" and kind == "condition":
            faults.append((name, code[:start] + "!(" + expression + ")" + code[end:]))
        elif operator_kind == "stuck" and kind == "assignment" and re.search(r"\b[a-z_]\w*", LITERAL.sub("", expression)):
            # an enum constant or a cast would not take a plain fill
            if not re.match(r"^\s*([A-Z]\w*|\w+'\(.*\))\s*$", expression):
                faults.append((name, code[:start] + replacement + code[end:]))
        elif operator_kind == "drop" and kind in ("condition", "assignment"):
            terms = top_level_or_terms(expression)
            if terms:
                separator = "||" if "||" in expression else "|"
                kept = f" {separator} ".join(t.strip() for t in terms[:-1])
                faults.append((name, code[:start] + kept + code[end:]))
    return faults


def class_of(code):
    kind, start, end, lhs = region_of(code)
    if kind == "condition" or LOGIC_OPERATOR.search(code[start:end]):
        return "control"
    if lhs and CONTROL_NAME.search(re.sub(r"\[.*", "", lhs)):
        return "control"
    return "data"


def pick(key, count):
    return int(hashlib.sha256(key.encode()).hexdigest(), 16) % count


def shuffled(items, seed, count):
    """Draw count items with shuf and a random source fixed by the seed."""
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        with open(source, "wb") as stream:
            for block in range(1 << 14):
                stream.write(hashlib.sha256(f"boxwood-mutants-{seed}-{block}".encode()).digest())
        result = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not TABLE.is_file():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    with open(TABLE, "w", newline="") as stream:
        stream.write(NOTE + "\n")
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shipped_sources():
    """The units of the slice and of the sm l1, without their tops."""
    paths = list((ROOT / "rtl").glob("*.sv")) + list((ROOT / "rtl" / "l1").glob("*.sv"))
    return sorted(p for p in paths if p.name not in TOPS)


def usable_tests():
    listed, known = set(), set()
    for folder in ("tests", "l1", "system"):
        tests = ROOT / "dv" / folder / "tests.txt"
        issues = ROOT / "dv" / folder / "known_issues.txt"
        if tests.is_file():
            listed |= {line.split()[0] for line in tests.read_text().splitlines() if line.split("#", 1)[0].strip()}
        if issues.is_file():
            known |= {line.split()[0] for line in issues.read_text().splitlines()
                      if line.strip() and not line.startswith("#")}
    units = ROOT / "dv" / "unit" / "units.txt"
    if units.is_file():
        listed |= {line.split()[0] for line in units.read_text().splitlines() if line.split("#", 1)[0].strip()}
    return listed - known


def draw(args):
    operators = load_operators()
    sources = shipped_sources()
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    tests = dict(item.split("=", 1) for item in args.test)
    usable = usable_tests()
    for test in [*tests.values(), args.default_test]:
        if test and test not in usable:
            sys.exit(f"{test} is not a listed test that passes")

    candidates = {"control": [], "data": []}
    lines = {}
    for path in sources:
        unit = unit_of(path, sources)
        if unit is None or (args.units and unit not in args.units):
            continue
        relative = str(path.relative_to(ROOT))
        for number, code in code_lines(path.read_text()):
            if (relative, code) in taken or not faults_of(code, operators):
                continue
            key = f"{relative}:{number}"
            lines[key] = (relative, number, unit, code)
            candidates[class_of(code)].append(key)

    half = args.count // 2
    drawn = shuffled(candidates["control"], args.seed, args.count - half)
    drawn += shuffled(candidates["data"], args.seed, half)
    if len(drawn) < args.count:
        print(f"only {len(drawn)} lines could be drawn", file=sys.stderr)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for key in drawn:
        relative, number, unit, code = lines[key]
        faults = faults_of(code, operators)
        faults = [f for f in faults if not f[0].startswith("stuck")] or faults
        name, new = faults[pick(f"{args.seed}:{key}", len(faults))]
        test = tests.get(unit, args.default_test)
        if not test:
            sys.exit(f"no test named for unit {unit}")
        rows.append({"id": f"M{next_id:03d}", "file": relative, "line": number, "unit": unit,
                     "class": class_of(code), "operator": name, "old": code, "new": new,
                     "test": test, "joined": "no", "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(drawn)} rows added to {TABLE.relative_to(ROOT)}")


def join(args):
    rows = read_table()
    for row in rows:
        if row["unit"] in args.units:
            row["joined"] = "yes"
    write_table(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", choices=UNITS, default=[])
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST")
    parser.add_argument("--default-test", default="")
    parser.add_argument("--join", action="store_true", help="mark the rows of --units as joined")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()
    if args.join:
        join(args)
    elif args.list:
        operators = load_operators()
        sources = shipped_sources()
        for path in sources:
            unit = unit_of(path, sources)
            for number, code in code_lines(path.read_text()):
                for name, new in faults_of(code, operators):
                    print(f"{path.relative_to(ROOT)}:{number}\t{unit}\t{class_of(code)}\t{name}\t{code}\t=>\t{new}")
    else:
        draw(args)


if __name__ == "__main__":
    main()
