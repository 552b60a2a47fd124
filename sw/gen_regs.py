#!/usr/bin/env python3
import argparse
import difflib
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
PACKAGE = ROOT / "rtl" / "common" / "bxw_pkg.sv"
HEADER = ROOT / "sw" / "bxw_regs.h"

ACCESS_TYPES = ("RO", "WO", "RW", "W1C")
WORD_BITS = 32
APB_SPACE = 1 << 12
STOP_WORDS = {"of", "the", "a", "an", "in"}

source = SPEC.name


class SpecError(Exception):
    pass


@dataclass
class Field:
    name: str
    msb: int
    lsb: int
    text: str
    enums: list = field(default_factory=list)
    constants: list = field(default_factory=list)

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


@dataclass
class Register:
    line: int
    base: int
    stride: int
    parameter: str
    name: str
    access: str
    reset: int
    constant: bool
    fields: list


@dataclass
class Counter:
    index: int
    name: str


def fail(line, message):
    raise SpecError(f"{source}:{line}: {message}")


def identifier(text):
    words = [word for word in re.split(r"[^A-Za-z0-9]+", text) if word and word.lower() not in STOP_WORDS]
    return "_".join(words).upper()


# sections and tables

def section(lines, title, underline):
    start = None
    for number in range(len(lines) - 1):
        below = lines[number + 1]
        if lines[number] == title and below and set(below) == {underline} and len(below) >= len(title):
            start = number + 2
            break
    if start is None:
        raise SpecError(f"{source}: no section '{title}'")
    end = len(lines)
    levels = {"=", "-", "~"} if underline == "~" else {"=", "-"}
    for number in range(start, len(lines) - 1):
        below = lines[number + 1]
        if lines[number] and below and len(set(below)) == 1 and below[0] in levels and len(below) >= len(lines[number]):
            end = number
            break
    return start, end


def is_border(text):
    return re.fullmatch(r"=+( +=+)*", text) is not None


def first_table(lines, start, end):
    borders = [number for number in range(start, end) if is_border(lines[number])]
    if len(borders) < 3:
        fail(start + 1, "no simple table found")
    top, header_end, bottom = borders[:3]
    spans = [(match.start(), match.end()) for match in re.finditer(r"=+", lines[top])]
    if lines[header_end] != lines[top] or lines[bottom] != lines[top]:
        fail(header_end + 1, "table borders differ")
    header = split_columns(lines[top + 1], spans, top + 2)
    rows = []
    for number in range(header_end + 1, bottom):
        text = lines[number]
        if not text.strip():
            fail(number + 1, "blank line inside the table")
        cells = split_columns(text, spans, number + 1)
        if cells[0]:
            rows.append((number + 1, cells))
        elif not rows:
            fail(number + 1, "continuation line before the first row")
        else:
            previous = rows[-1][1]
            for column, cell in enumerate(cells):
                if cell:
                    previous[column] = f"{previous[column]} {cell}".strip()
    return header, rows, bottom


def split_columns(text, spans, line):
    cells = []
    for column, (left, right) in enumerate(spans):
        gap_end = spans[column + 1][0] if column + 1 < len(spans) else None
        cell_end = right if gap_end is not None else len(text)
        if gap_end is not None and text[right:gap_end].strip():
            fail(line, f"text outside column {column + 1}: '{text.rstrip()}'")
        if left > 0 and text[left - 1:left].strip():
            fail(line, f"text runs into column {column + 1}: '{text.rstrip()}'")
        cells.append(text[left:cell_end].strip())
    return cells


# register table

def parse_ranges(text):
    ranges = {}
    for match in re.finditer(r"\b[Tt]he ([a-z][a-z ]*?) (?:are )?\*([a-z])\* = (\d+) to (\d+)", text):
        name, parameter, low, high = match.group(1), match.group(2), int(match.group(3)), int(match.group(4))
        if low != 0 or high < low:
            raise SpecError(f"{source}: index range of *{parameter}* must start at 0")
        ranges[parameter] = (identifier(name), high + 1)
    return ranges


def split_fields(text, line):
    pieces = []
    depth = 0
    start = None
    position = 0
    while position < len(text):
        character = text[position]
        if character == "(":
            depth += 1
        elif character == ")":
            depth -= 1
        elif character == "[" and depth == 0 and (position == 0 or text[position - 2:position] == ", "):
            if start is not None:
                pieces.append(text[start:position - 2])
            start = position
        position += 1
    if depth != 0 or not text.startswith("["):
        fail(line, f"cannot split fields '{text}'")
    pieces.append(text[start:])
    return pieces


def parse_field(piece, line):
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]\s+(.+)", piece)
    if not match:
        fail(line, f"cannot parse field '{piece}'")
    msb = int(match.group(1))
    lsb = int(match.group(2)) if match.group(2) is not None else msb
    body = match.group(3)
    if lsb > msb or msb >= WORD_BITS:
        fail(line, f"bad bit range in '{piece}'")
    named = re.match(r"([A-Z][A-Z0-9_]+)(?![A-Za-z0-9_])(?::\s*(.*))?", body)
    name = named.group(1) if named else ""
    description = (named.group(2) or body[len(name):]).strip() if named else body
    outer = re.sub(r"\([^()]*\)", "", description).strip()
    inner = re.findall(r"\(([^()]*)\)", description)
    parsed = Field(name, msb, lsb, outer)

    # enumerated values such as "0 adaptive, 1 forced inclusive"
    for candidate in [outer] + inner:
        items = [item.strip() for item in candidate.split(",")]
        if len(items) >= 2 and all(re.fullmatch(r"\d+ [a-z][a-z ]*", item) for item in items):
            for item in items:
                value, label = item.split(" ", 1)
                parsed.enums.append((identifier(label), int(value)))

    # constants such as "``0x00571020`` large"
    for literal in re.finditer(r"``(0x[0-9A-Fa-f]+)``(?:\s+([a-z]+))?", description):
        parsed.constants.append((literal.group(2).upper() if literal.group(2) else "", int(literal.group(1), 16)))
    return parsed


def parse_registers(lines, ranges):
    start, end = section(lines, "Registers", "-")
    header, rows, bottom = first_table(lines, start, end)
    if header != ["Offset", "Name", "Access", "Reset", "Fields"]:
        fail(start + 1, f"unexpected register table header {header}")
    notes = {}
    for number in range(bottom + 1, end):
        note = re.fullmatch(r"\((\d+)\) (.+)", lines[number].strip())
        if note:
            notes[note.group(1)] = note.group(2)

    registers = []
    for line, (offset, name, access, reset, fields) in rows:
        where = re.fullmatch(r"0x([0-9A-Fa-f]{3})(?:\+(\d+)([a-z]))?", offset)
        if not where:
            fail(line, f"cannot parse offset '{offset}'")
        label = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\(([a-z])\))?", name)
        if not label:
            fail(line, f"cannot parse name '{name}'")
        if where.group(3) != label.group(2):
            fail(line, f"offset '{offset}' and name '{name}' use different indices")
        if where.group(3) and where.group(3) not in ranges:
            fail(line, f"no index range given for *{where.group(3)}*")
        if access not in ACCESS_TYPES:
            fail(line, f"unknown access type '{access}'")
        constant = False
        if re.fullmatch(r"\d+", reset):
            reset_value = int(reset)
        elif re.fullmatch(r"\((\d+)\)", reset):
            note = notes.get(reset[1:-1], "")
            if not note.startswith("Constant"):
                fail(line, f"reset note {reset} does not mark a constant")
            constant = True
            reset_value = None
        else:
            fail(line, f"cannot parse reset value '{reset}'")
        parsed = [parse_field(piece, line) for piece in split_fields(fields, line)]
        register = Register(line, int(where.group(1), 16), int(where.group(2) or 0), where.group(3) or "",
                            label.group(1), access, reset_value, constant, parsed)
        name_fields(register)
        check_register(register)
        registers.append(register)
    check_map(registers, ranges)
    return registers


def name_fields(register):
    unnamed = [entry for entry in register.fields if not entry.name]
    if len(register.fields) == 1 and unnamed:
        return
    for entry in unnamed:
        entry.name = identifier(entry.text)
        if not entry.name or not re.fullmatch(r"[A-Z][A-Z0-9_]*", entry.name):
            fail(register.line, f"cannot name the field '{entry.text}' of {register.name}")


def check_register(register):
    used = 0
    for entry in register.fields:
        if used & entry.mask:
            fail(register.line, f"fields of {register.name} overlap")
        used |= entry.mask
    if register.constant:
        values = [value for entry in register.fields for value in entry.constants]
        if not values:
            fail(register.line, f"constant register {register.name} gives no value")
        for _, value in values:
            if value & ~used:
                fail(register.line, f"constant of {register.name} sets unused bits")
    elif register.reset & ~used:
        fail(register.line, f"reset value of {register.name} sets unused bits")


def expand(register, ranges):
    if not register.parameter:
        return [register.base]
    return [register.base + register.stride * index for index in range(ranges[register.parameter][1])]


def check_map(registers, ranges):
    seen = {}
    for register in registers:
        if register.name in {other.name for other in registers if other is not register}:
            fail(register.line, f"register {register.name} is listed twice")
        for offset in expand(register, ranges):
            if offset % 4 or offset >= APB_SPACE:
                fail(register.line, f"offset {offset:#x} of {register.name} is not a word in the APB space")
            if offset in seen:
                fail(register.line, f"offset {offset:#x} of {register.name} is also used by {seen[offset]}")
            seen[offset] = register.name


# counter table

def parse_counters(lines, ranges):
    start, end = section(lines, "Counters", "~")
    header, rows, _ = first_table(lines, start, end)
    if header[:2] != ["i", "Counter"]:
        fail(start + 1, f"unexpected counter table header {header}")
    counters = []
    for line, cells in rows:
        if not re.fullmatch(r"\d+", cells[0]) or int(cells[0]) != len(counters):
            fail(line, f"counter index '{cells[0]}' out of order")
        name = identifier(cells[1])
        if not name:
            fail(line, f"cannot name counter '{cells[1]}'")
        counters.append(Counter(int(cells[0]), name))
    listed = [count for name, count in ranges.values() if name == "COUNTERS"]
    if listed != [len(counters)]:
        raise SpecError(f"{source}: the counter table has {len(counters)} rows, the index range says {listed}")
    return counters


# header text

def define(name, value):
    return f"#define {name} {value}"


def hex_word(value):
    return f"0x{value:08X}u"


def render(registers, counters, ranges):
    out = ["/* generated by sw/gen_regs.py from the Registers and Counters sections of the Boxwood-L2 "
           "interface specification, do not edit */",
           "#ifndef BXW_REGS_H",
           "#define BXW_REGS_H",
           "",
           define("BXW_ACCESS_RO", "0u"),
           define("BXW_ACCESS_WO", "1u"),
           define("BXW_ACCESS_RW", "2u"),
           define("BXW_ACCESS_W1C", "3u"),
           ""]
    for name, count in ranges.values():
        out.append(define(f"BXW_{name}", f"{count}u"))
    out.append("")

    for register in registers:
        prefix = f"BXW_{register.name}"
        if register.parameter:
            out.append(define(f"{prefix}_OFFSET({register.parameter})",
                              f"(0x{register.base:03X}u + {register.stride}u * (unsigned)({register.parameter}))"))
        else:
            out.append(define(f"{prefix}_OFFSET", f"0x{register.base:03X}u"))
        out.append(define(f"{prefix}_ACCESS", f"BXW_ACCESS_{register.access}"))
        if register.reset is not None:
            out.append(define(f"{prefix}_RESET", hex_word(register.reset)))
        used = 0
        for entry in register.fields:
            used |= entry.mask
            stem = f"{prefix}_{entry.name}" if entry.name else prefix
            out.append(define(f"{stem}_SHIFT", f"{entry.lsb}u"))
            out.append(define(f"{stem}_MASK", hex_word(entry.mask)))
            for label, value in entry.enums:
                out.append(define(f"{stem}_{label}", f"{value}u"))
            for qualifier, value in entry.constants:
                out.append(define(f"{prefix}_VALUE" + (f"_{qualifier}" if qualifier else ""), hex_word(value)))
        out.append(define(f"{prefix}_USED_MASK", hex_word(used)))
        out.append("")

    for counter in counters:
        out.append(define(f"BXW_COUNTER_{counter.name}", f"{counter.index}u"))
    out += ["", "#endif", ""]

    names = [text.split()[1].split("(")[0] for text in out if text.startswith("#define")]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SpecError(f"macro names defined twice: {', '.join(duplicates)}")
    return "\n".join(out)


# package offsets

def camel_to_upper(name):
    return re.sub(r"(?<!^)(?=[A-Z])", "_", name).upper()


def check_package(path, registers, ranges, counters):
    text = path.read_text()
    offsets = dict(re.findall(r"localparam\s+logic\s*\[ApbAddrWidth-1:0\]\s+Reg(\w+)\s*=\s*12'h([0-9a-fA-F_]+)\s*;",
                              text))
    integers = dict(re.findall(r"localparam\s+int\s+unsigned\s+(ForcedWindows|ForcedWindowStride|Counters)\s*=\s*(\d+)\s*;",
                               text))
    identity = re.search(r"localparam\s+logic\s*\[31:0\]\s+IdValue\s*=\s*32'h([0-9a-fA-F_]+)\s*;", text)
    if not offsets or len(integers) != 3 or not identity:
        raise SpecError(f"{path}: cannot find the register map localparams")

    by_name = {register.name: register for register in registers}
    errors = []
    found = set()
    for camel, value in offsets.items():
        offset = int(value.replace("_", ""), 16)
        name = camel_to_upper(camel)
        if name.endswith("_BASE"):
            group = [register for register in registers
                     if register.parameter and register.name.startswith(name[:-len("_BASE")] + "_")]
            expected = min((register.base for register in group), default=None)
            found.update(register.name for register in group)
        else:
            expected = by_name[name].base if name in by_name and not by_name[name].parameter else None
            found.add(name)
        if expected is None:
            errors.append(f"Reg{camel} names no register of the table")
        elif expected != offset:
            errors.append(f"Reg{camel} is {offset:#05x}, the table gives {expected:#05x}")
    missing = sorted(set(by_name) - found)
    if missing:
        errors.append(f"no Reg localparam for {', '.join(missing)}")

    forced = [register for register in registers if register.name.startswith("FORCED_")]
    strides = {register.stride for register in forced}
    counts = {ranges[register.parameter][1] for register in forced if register.parameter}
    if strides != {int(integers["ForcedWindowStride"])}:
        errors.append(f"ForcedWindowStride is {integers['ForcedWindowStride']}, the table gives {sorted(strides)}")
    if counts != {int(integers["ForcedWindows"])}:
        errors.append(f"ForcedWindows is {integers['ForcedWindows']}, the table gives {sorted(counts)}")
    if int(integers["Counters"]) != len(counters):
        errors.append(f"Counters is {integers['Counters']}, the table has {len(counters)}")
    id_values = [value for entry in by_name["ID"].fields for _, value in entry.constants] if "ID" in by_name else []
    if id_values != [int(identity.group(1).replace("_", ""), 16)]:
        errors.append(f"IdValue is 0x{identity.group(1)}, the table gives {[hex(value) for value in id_values]}")
    if errors:
        raise SpecError(f"{path}: " + "; ".join(errors))


def main():
    parser = argparse.ArgumentParser(description="Write the C register header from the interface specification.")
    parser.add_argument("--spec", type=Path, default=SPEC)
    parser.add_argument("--package", type=Path, default=PACKAGE)
    parser.add_argument("--output", type=Path, default=HEADER)
    parser.add_argument("--check", action="store_true", help="fail when the committed header differs")
    options = parser.parse_args()
    global source
    source = options.spec.name

    try:
        lines = options.spec.read_text().splitlines()
        ranges = parse_ranges(" ".join(lines[slice(*section(lines, "Registers", "-"))]))
        registers = parse_registers(lines, ranges)
        counters = parse_counters(lines, ranges)
        check_package(options.package, registers, ranges, counters)
        text = render(registers, counters, ranges)
    except (SpecError, OSError) as error:
        print(f"gen_regs: {error}", file=sys.stderr)
        return 1

    if options.check:
        if not options.output.exists():
            print(f"gen_regs: {options.output} is missing", file=sys.stderr)
            return 1
        committed = options.output.read_text()
        if committed != text:
            sys.stderr.writelines(difflib.unified_diff(committed.splitlines(True), text.splitlines(True),
                                                       str(options.output), "regenerated"))
            print(f"gen_regs: {options.output} differs from the specification", file=sys.stderr)
            return 1
        return 0
    options.output.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
