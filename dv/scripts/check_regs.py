#!/usr/bin/env python3
# ==============================================================================
# check_regs.py
# Register header and include against the interface table
# ==============================================================================

import argparse
import re
import sys

# Field names of the interface table and their header names
DOC_FIELDS = {
    ("ID", "identifier"): "VALUE",
    ("CTRL", "level"): "LEVEL",
    ("CTRL", "two-hart mode"): "TWO_HART",
    ("CTRL", "keyed isolation"): "KEYED",
    ("CTRL", "statistical corrector enable"): "SC_EN",
    ("CTRL", "re-initialize"): "REINIT",
    ("STATUS", "drain active"): "DRAIN",
    ("STATUS", "sweep active"): "SWEEP",
    ("STATUS", "applied level"): "LEVEL",
    ("STATUS", "applied two-hart mode"): "TWO_HART",
    ("STATUS", "applied keyed"): "KEYED",
    ("STATUS", "applied corrector enable"): "SC_EN",
    ("STATUS", "ready"): "READY",
    ("KEY0", "domain key of hart 0"): "KEY",
    ("KEY1", "domain key of hart 1"): "KEY",
    ("THRESHOLD", "adaptive training threshold"): "THRESHOLD",
    ("DROPPED", "dropped training jobs"): "DROPPED",
    ("SC_THRESH", "adaptive threshold of the statistical corrector"): "SC_THRESH",
}

# Registers whose header fields are given as one register mask
WHOLE_REGISTERS = ("ID", "KEY0", "KEY1", "THRESHOLD", "DROPPED", "SC_THRESH")

LEVELS = ("BASE", "NEURAL", "LOOP", "RESERVED")


class Map:
    def __init__(self, source):
        self.source = source
        self.offsets = {}
        self.resets = {}
        self.masks = {}
        self.fields = {}
        self.levels = {}
        self.id_value = None


def number(text):
    text = text.strip().rstrip("uU").replace("_", "")
    match = re.fullmatch(r"(\d+)'[hH]([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), 16)
    match = re.fullmatch(r"(\d+)'[dD](\d+)", text)
    if match:
        return int(match.group(2))
    return int(text, 0)


def mask_field(mask):
    if mask == 0:
        raise ValueError("empty mask")
    lsb = (mask & -mask).bit_length() - 1
    width = (mask >> lsb).bit_length()
    if (mask >> lsb) != (1 << width) - 1:
        raise ValueError(f"mask 0x{mask:08X} is not one run of bits")
    return lsb, width


def fail(message):
    print(f"test-regs: {message}")
    print("test-regs: 0 passed, 1 failed")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Interface document
# -----------------------------------------------------------------------------
def read_doc(path):
    result = Map("interface")
    lines = open(path, encoding="utf-8").read().splitlines()
    try:
        start = lines.index("Registers")
    except ValueError:
        fail(f"{path}: no Registers section")
    rules = [i for i in range(start, len(lines)) if re.fullmatch(r"=+( +=+)+", lines[i])]
    if len(rules) < 3:
        fail(f"{path}: no register table in the Registers section")
    header, body_start, body_end = rules[0] + 1, rules[1] + 1, rules[2]
    columns = [m.start() for m in re.finditer(r"=+", lines[rules[0]])]
    if lines[header].split() != ["Offset", "Name", "Type", "Reset", "Fields"]:
        fail(f"{path}: register table columns are {lines[header].split()}")

    rows = []
    for line in lines[body_start:body_end]:
        cells = [line[columns[i]:columns[i + 1]].strip() for i in range(len(columns) - 1)]
        cells.append(line[columns[-1]:].strip())
        if cells[0]:
            rows.append(cells)
        elif rows and not any(cells[:4]):
            rows[-1][4] += " " + cells[4]
        else:
            fail(f"{path}: unparsed table line: {line}")

    for offset, name, _kind, reset, fields in rows:
        result.offsets[name] = number(offset)
        result.resets[name] = number(reset)
        # Commas inside parentheses belong to the encodings
        depth, part, parts = 0, "", []
        for char in fields:
            depth += (char == "(") - (char == ")")
            if char == "," and depth == 0:
                parts.append(part.strip())
                part = ""
            else:
                part += char
        parts.append(part.strip())
        for text in parts:
            if text == "saturating" or text == "reads zero":
                continue
            match = re.fullmatch(r"(\d+)(?::(\d+))? ([a-z0-9 -]+?)(?: 0x([0-9A-F]+))?(?: \((.*)\))?", text)
            if not match:
                fail(f"{path}: unparsed field of {name}: {text}")
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            key = (name, match.group(3))
            if key not in DOC_FIELDS:
                fail(f"{path}: unknown field of {name}: {match.group(3)}")
            result.fields[(name, DOC_FIELDS[key])] = (low, high - low + 1)
            if match.group(4):
                result.id_value = int(match.group(4), 16)
            if match.group(5) and DOC_FIELDS[key] == "LEVEL":
                for code in match.group(5).split(","):
                    value, label = code.split()
                    result.levels[label.upper()] = int(value)
        result.masks[name] = 0
        for (reg, _field), (low, width) in result.fields.items():
            if reg == name:
                result.masks[name] |= ((1 << width) - 1) << low
    return result


# -----------------------------------------------------------------------------
# Offsets, resets and masks by the shared symbol names
# -----------------------------------------------------------------------------
def take_registers(result, registers, values):
    for name in registers:
        if f"AKB_REG_{name}" in values:
            result.offsets[name] = values[f"AKB_REG_{name}"]
        reset = "AKB_KEY_RESET" if name.startswith("KEY") else f"AKB_{name}_RESET"
        if name == "ID":
            reset = "AKB_ID_VALUE"
        if reset in values:
            result.resets[name] = values[reset]
        if f"AKB_{name}_MASK" in values:
            result.masks[name] = values[f"AKB_{name}_MASK"]


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def read_header(path, registers):
    result = Map("C header")
    defines = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"#define (AKB_\w+)\s+(\S+)\s*$", line)
        if match:
            defines[match.group(1)] = number(match.group(2))
    if not defines:
        fail(f"{path}: no definitions")

    take_registers(result, registers, defines)

    for symbol, value in defines.items():
        match = re.fullmatch(r"AKB_(CTRL|STATUS)_(\w+)_MASK", symbol)
        if match:
            result.fields[(match.group(1), match.group(2))] = mask_field(value)
            shift = f"AKB_{match.group(1)}_{match.group(2)}_SHIFT"
            if shift in defines and defines[shift] != mask_field(value)[0]:
                fail(f"{path}: {shift} disagrees with its mask")
    if "AKB_THRESHOLD_MASK" in defines:
        result.fields[("THRESHOLD", "THRESHOLD")] = mask_field(defines["AKB_THRESHOLD_MASK"])
        if defines.get("AKB_THRESHOLD_SHIFT") != mask_field(defines["AKB_THRESHOLD_MASK"])[0]:
            fail(f"{path}: AKB_THRESHOLD_SHIFT disagrees with its mask")
    for level in LEVELS:
        if f"AKB_LEVEL_{level}" in defines:
            result.levels[level] = defines[f"AKB_LEVEL_{level}"]
    result.id_value = defines.get("AKB_ID_VALUE")
    return result


# -----------------------------------------------------------------------------
# Verilog include
# -----------------------------------------------------------------------------
def read_include(path, registers):
    result = Map("Verilog include")
    params = {}
    widths = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]|integer)?\s*(AKB_\w+)\s*=\s*([^;]+);(.*)", line)
        if match:
            params[match.group(1)] = number(match.group(2))
            width = re.search(r"//\s*(\d+) bits", match.group(3))
            if width:
                widths[match.group(1)] = int(width.group(1))
    if not params:
        fail(f"{path}: no parameters")

    take_registers(result, registers, params)

    # A field given by its low bit carries its width in a comment
    for symbol, value in params.items():
        match = re.fullmatch(r"AKB_(CTRL|STATUS|THRESHOLD)_(?:(\w+)_)?(BIT|LSB)", symbol)
        if not match:
            continue
        reg, field = match.group(1), match.group(2) or match.group(1)
        width = 1
        if match.group(3) == "LSB":
            if symbol not in widths:
                fail(f"{path}: {symbol} gives no width")
            width = widths[symbol]
        result.fields[(reg, field)] = (value, width)
    result.id_value = params.get("AKB_ID_VALUE")
    if "AKB_CTRL_LEVEL_RSVD" in params:
        result.levels["RESERVED"] = params["AKB_CTRL_LEVEL_RSVD"]
    return result


# -----------------------------------------------------------------------------
# Compare
# -----------------------------------------------------------------------------
def compare(doc, other, checks):
    def check(what, expected, found):
        ok = expected == found
        checks.append(ok)
        if not ok:
            print(f"test-regs: {other.source} {what}: {found} against {expected} in the interface")

    def hexa(value):
        return None if value is None else f"0x{value:08X}"

    for name, offset in doc.offsets.items():
        check(f"offset of {name}", hexa(offset), hexa(other.offsets.get(name)))
        check(f"reset of {name}", hexa(doc.resets[name]), hexa(other.resets.get(name)))
        if name in other.masks and name not in ("ID", "KEY0", "KEY1", "DROPPED"):
            check(f"mask of {name}", hexa(doc.masks[name]), hexa(other.masks.get(name)))
    for name in other.offsets:
        if name not in doc.offsets:
            check(f"register {name}", None, name)

    for (reg, field), place in doc.fields.items():
        if reg in WHOLE_REGISTERS and reg != "THRESHOLD":
            continue
        check(f"{reg}.{field} (low bit, width)", place, other.fields.get((reg, field)))
    for key in other.fields:
        if key not in doc.fields:
            check(f"field {key[0]}.{key[1]}", None, key)

    check("ID value", hexa(doc.id_value), hexa(other.id_value))
    for level, value in other.levels.items():
        check(f"level code {level}", doc.levels.get(level), value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--doc", default="doc/interface.rst")
    parser.add_argument("--header", default="sw/include/akb_regs.h")
    parser.add_argument("--include", default="rtl/include/akb_regs.vh")
    args = parser.parse_args()

    doc = read_doc(args.doc)
    checks = []
    compare(doc, read_header(args.header, doc.offsets), checks)
    compare(doc, read_include(args.include, doc.offsets), checks)
    passed = sum(checks)
    failed = len(checks) - passed
    print(f"test-regs: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
