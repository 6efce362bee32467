#!/usr/bin/env python3
"""Compare include/cw_dcls_regs.h with the register and fault include files."""

import argparse
import ast
import operator
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

LOCALPARAM = re.compile(r"localparam\s+(?:\[([^\]]*)\]\s*)?(\w+)\s*=\s*([^;]+);", re.S)
FIELD_RANGE = re.compile(r"\s*(\w+_W)\s*-\s*1\s*:\s*0\s*")
WORD_WIDTHS = ("CW_REG_DATA_W", "CW_REG_OFFSET_W")
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(?)\s*(.*?)\s*$")
SIZED = re.compile(r"(?:\d+)?'([hdbo])([0-9a-fA-F_]+)")
C_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")

BINARY = {
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def verilog_value(text, known):
    text = text.strip()
    sized = SIZED.fullmatch(text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[sized.group(1)]
        return int(sized.group(2).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    if text in known:
        return known[text]
    return None


def read_verilog(path):
    values = {}
    raw = {}
    codes = set()
    for width, name, text in LOCALPARAM.findall(strip_comments(path.read_text())):
        raw[name] = text.strip()
        value = verilog_value(text, values)
        if value is not None:
            values[name] = value
        field = FIELD_RANGE.fullmatch(width)
        if field and field.group(1) not in WORD_WIDTHS:
            codes.add(name)
    return values, raw, codes


def c_value(text, known):
    tree = ast.parse(C_SUFFIX.sub(r"\1", text), mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in known:
            return known[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in BINARY:
            return BINARY[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~walk(node.operand) & 0xFFFFFFFF
        raise ValueError(text)

    return walk(tree)


def read_header(path):
    values = {}
    for line in strip_comments(path.read_text()).splitlines():
        match = DEFINE.match(line)
        if not match or match.group(2) or not match.group(3):
            continue
        try:
            values[match.group(1)] = c_value(match.group(3), values)
        except (SyntaxError, ValueError):
            pass
    return values


def class_masks(fault, fault_raw):
    names = [item.strip() for item in fault_raw["CW_FAULT_CLASS_MAP"].strip("{} \n").split(",")]
    width = fault["CW_FAULT_SRC_W"]
    if len(names) != width:
        raise ValueError("CW_FAULT_CLASS_MAP has %d entries for %d sources" % (len(names), width))
    masks = {}
    for position, name in enumerate(reversed(names)):
        key = "CW_FAULT_" + name.replace("CW_", "", 1) + "_MASK"
        masks[key] = masks.get(key, 0) | (1 << position)
    return masks


class Checker:
    def __init__(self):
        self.checks = 0
        self.errors = []

    def equal(self, what, expected, actual):
        self.checks += 1
        if actual is None:
            self.errors.append("%s: missing in the header" % what)
        elif expected is None:
            self.errors.append("%s: missing in the RTL include files" % what)
        elif expected != actual:
            self.errors.append("%s: RTL 0x%X, header 0x%X" % (what, expected, actual))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", type=pathlib.Path, default=ROOT)
    args = parser.parse_args()

    include = args.root / "rtl" / "include"
    regmap, _, regmap_codes = read_verilog(include / "cw_regmap.vh")
    params, _, _ = read_verilog(include / "cw_params.vh")
    fault, fault_raw, _ = read_verilog(include / "cw_fault.vh")
    header = read_header(args.root / "include" / "cw_dcls_regs.h")
    check = Checker()

    # offsets, both ways
    rtl_regs = {name[len("CW_REG_"):]: value for name, value in regmap.items()
                if name.startswith("CW_REG_") and not name.endswith("_W")}
    header_regs = {name[len("CW_REG_"):]: value for name, value in header.items()
                   if name.startswith("CW_REG_")}
    for reg in sorted(set(rtl_regs) | set(header_regs)):
        check.equal("offset of " + reg, rtl_regs.get(reg), header_regs.get(reg))

    # A register without its own reset constant resets to zero, apart from the
    # identification, the build options present and the boot self-test that
    # STATUS shows as pending.
    build_all = 0
    for name, value in regmap.items():
        if name.startswith("CW_BUILD_"):
            build_all |= 1 << value
    derived = {"ID": regmap.get("CW_ID_VALUE"), "BUILD": build_all}
    if "CW_STATUS_SELFTEST_BUSY" in regmap:
        derived["STATUS"] = 1 << regmap["CW_STATUS_SELFTEST_BUSY"]
    for reg in sorted(rtl_regs):
        name = "CW_%s_RESET" % reg
        expected = regmap.get(name, derived.get(reg, 0))
        check.equal("reset value of " + reg, expected, header.get(name))
    for name in sorted(header):
        if name.endswith("_RESET") and name[3:-6] not in rtl_regs:
            check.equal(name, regmap.get(name), header[name])

    # keys and named values, both ways
    for name in sorted(regmap):
        if "_KEY" in name or name.endswith(("_VALUE", "_MIN", "_MAX")):
            check.equal(name, regmap[name], header.get(name))
    for name in sorted(header):
        if "_KEY" in name and name not in regmap:
            check.equal(name, None, header[name])

    # address map
    for name in sorted(set(params) & set(header)):
        check.equal(name, params[name], header[name])

    # single-bit fields of the register map and fault sources
    skip = ("CW_REG_", "CW_FAULT_CLASS")
    for source, table in (("cw_regmap.vh", regmap), ("cw_fault.vh", fault)):
        for name, value in sorted(table.items()):
            if name.startswith(skip) or name.endswith(("_W", "_RESET", "_VALUE", "_MIN", "_MAX")):
                continue
            if "_KEY" in name or name.startswith("CW_CLASS_"):
                continue
            if source == "cw_regmap.vh" and name in regmap_codes:
                check.equal("%s value %s" % (source, name), value, header.get(name))
                continue
            if name.endswith("_LSB"):
                base = name[:-len("_LSB")]
                check.equal("%s field %s shift" % (source, base), value, header.get(base + "_SHIFT"))
                continue
            check.equal("%s field %s shift" % (source, name), value, header.get(name + "_SHIFT"))
            check.equal("%s field %s mask" % (source, name), 1 << value, header.get(name + "_MASK"))

    # fault sources fill FAULT_STATUS from bit 0, once each, and the header names no other
    sources = {name: value for name, value in fault.items()
               if name.startswith("CW_FAULT_") and not name.startswith("CW_FAULT_CLASS") and not name.endswith("_W")}
    positions = sorted(sources.values())
    check.equal("fault source positions", list(range(fault["CW_FAULT_SRC_W"])) == positions, True)
    for name in sorted(header):
        if name.startswith("CW_FAULT_") and name.endswith("_SHIFT") and name[:-len("_SHIFT")] not in sources:
            check.equal(name, None, header[name])

    # fault classes, which together cover every source
    masks = class_masks(fault, fault_raw)
    for name, mask in sorted(masks.items()):
        check.equal(name, mask, header.get(name))
    covered = 0
    for name, value in header.items():
        if name.startswith("CW_FAULT_CLASS_") and name.endswith("_MASK"):
            covered |= value
    check.equal("fault classes together", (1 << fault["CW_FAULT_SRC_W"]) - 1, covered)

    for error in check.errors:
        print("check_regs_header: " + error)
    print("check_regs_header: %d passed, %d failed" % (check.checks - len(check.errors), len(check.errors)))
    return 1 if check.errors else 0


if __name__ == "__main__":
    sys.exit(main())
