#!/usr/bin/env python3
"""Check that sw/tvr_regs.h and rtl/tvr_reg_pkg.sv describe the same register map."""
import argparse
import ast
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]

# Package constants with these prefixes are bit positions, named <NAME>_POS in C.
FIELD_PREFIXES = (
    "CTRL_",
    "MODE_",
    "STATUS_",
    "IRQ_",
    "PROT_",
    "TR_CTRL_",
    "FAULT_CLR_",
    "TUNE_CTRL_",
    "TUNE_STATUS_",
    "COMP_STATUS_",
)
MAP_PHASES = 12
# Address blocks that are not per-phase: base name and number of words
SHORT_BLOCKS = {"ADDR_TUNE_B_BASE": 4}
WORD = 0xFFFFFFFF

SV_PARAM = re.compile(r"^\s*localparam\s+(.+?)\s+([A-Za-z_]\w*)\s*=\s*([^;]+);")
SV_NUMBER = re.compile(r"^(?:(\d+)\s*)?'([sS]?)([hHdDbBoO])\s*([0-9a-fA-F_xXzZ]+)$")
C_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?(?:\s+(.*?))?\s*$")
C_NUMBER = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b")


def sv_value(text):
    text = text.strip()
    if re.fullmatch(r"\d+", text):
        return int(text)
    match = SV_NUMBER.match(text)
    if not match:
        raise ValueError(f"cannot read SystemVerilog value '{text}'")
    digits = match.group(4).replace("_", "")
    if re.search(r"[xXzZ]", digits):
        raise ValueError(f"unknown bits in '{text}'")
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3).lower()]
    value = int(digits, base)
    if match.group(1) and value >= 1 << int(match.group(1)):
        raise ValueError(f"'{text}' does not fit its size")
    return value


def read_package(path):
    params = {}
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    for number, line in enumerate(text.splitlines(), 1):
        line = line.split("//", 1)[0]
        match = SV_PARAM.match(line)
        if not match:
            if re.match(r"^\s*localparam\b", line):
                raise ValueError(f"{path.name}:{number}: cannot read '{line.strip()}'")
            continue
        kind, name, value = match.groups()
        if name in params:
            raise ValueError(f"{path.name}:{number}: {name} defined twice")
        params[name] = (kind.strip(), sv_value(value))
    return params


def c_name(name, kind):
    """Header name that carries a package constant, and its category."""
    if name.startswith("ADDR_") and kind == "addr_t":
        return "TVR_" + name, "address"
    if name.endswith("_RESET"):
        return "TVR_" + name, "reset value"
    if name.startswith(FIELD_PREFIXES) and kind == "int unsigned":
        return "TVR_" + re.sub(r"_LSB$", "", name) + "_POS", "field position"
    return "TVR_" + name, "constant"


def read_header(path):
    objects = {}
    functions = {}
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    lines = text.replace("\\\n", " ").splitlines()
    for number, line in enumerate(lines, 1):
        line = line.split("//", 1)[0]
        if not line.strip().startswith("#"):
            if line.strip():
                raise ValueError(f"{path.name}:{number}: unexpected text '{line.strip()}'")
            continue
        match = C_DEFINE.match(line)
        if not match:
            continue
        name, has_args, args, body = match.groups()
        if name in objects or name in functions:
            raise ValueError(f"{path.name}:{number}: {name} defined twice")
        if has_args:
            functions[name] = ([a.strip() for a in args.split(",") if a.strip()], body or "")
        elif body:
            objects[name] = body
    return objects, functions


class Evaluator:
    OPS = {
        ast.Add: lambda a, b: a + b,
        ast.Sub: lambda a, b: a - b,
        ast.Mult: lambda a, b: a * b,
        ast.LShift: lambda a, b: a << b,
        ast.RShift: lambda a, b: a >> b,
        ast.BitOr: lambda a, b: a | b,
        ast.BitAnd: lambda a, b: a & b,
        ast.BitXor: lambda a, b: a ^ b,
    }

    def __init__(self, objects):
        self.objects = objects
        self.cache = {}

    def value(self, name, stack=()):
        if name in self.cache:
            return self.cache[name]
        if name in stack:
            raise ValueError(f"{name} refers to itself")
        result = self.expression(self.objects[name], {}, stack + (name,))
        self.cache[name] = result
        return result

    def expression(self, text, bound, stack=()):
        def identifier(match):
            word = match.group(0)
            if word in bound:
                return str(bound[word])
            if word in self.objects:
                return str(self.value(word, stack))
            raise ValueError(f"unknown name {word} in '{text}'")

        python = C_NUMBER.sub(lambda m: str(int(m.group(1), 0)), text)
        python = re.sub(r"\b[A-Za-z_]\w*\b", identifier, python)
        return self.walk(ast.parse(python, mode="eval").body) & WORD

    def walk(self, node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.BinOp) and type(node.op) in self.OPS:
            return self.OPS[type(node.op)](self.walk(node.left), self.walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~self.walk(node.operand) & WORD
        raise ValueError("unsupported expression")


def check(package_path, header_path):
    problems = []
    params = read_package(package_path)
    objects, functions = read_header(header_path)
    evaluator = Evaluator(objects)

    # PACKAGE TO HEADER
    expected = {}
    for name, (kind, value) in params.items():
        header_name, category = c_name(name, kind)
        expected[header_name] = (name, category, value)
        if header_name not in objects:
            problems.append(f"{category} {name} has no {header_name} in the header")
            continue
        got = evaluator.value(header_name)
        if got != value:
            problems.append(f"{category} {name}: package {value:#x}, header {got:#x}")

    # HEADER ENTRIES WITHOUT A PACKAGE CONSTANT
    for name in objects:
        if name in expected:
            continue
        if name.endswith("_MSK") and name[:-4] + "_POS" in expected:
            position = evaluator.value(name[:-4] + "_POS")
            mask = evaluator.value(name)
            low = (mask & -mask).bit_length() - 1
            contiguous = mask != 0 and ((mask >> low) + 1) & (mask >> low) == 0
            if not contiguous or low != position:
                problems.append(f"{name} {mask:#x} does not start at bit {position}")
            continue
        problems.append(f"header entry {name} has no counterpart in the package")
    for name in functions:
        problems.extend(check_function(name, functions[name], expected, evaluator))
    if not re.match(r"\s*#\s*ifndef\s+(\w+)\s*\n\s*#\s*define\s+\1\s*\n", header_path.read_text()):
        problems.append("header does not open with an include guard")

    # MAP CONSISTENCY
    problems.extend(check_map(params))
    return problems


def check_function(name, definition, expected, evaluator):
    args, body = definition
    if name == "TVR_ADDR_COEF":
        base = expected.get("TVR_ADDR_COEF_BASE")
        stride = expected.get("TVR_COEF_BANK_STRIDE")
        if base is None or stride is None or len(args) != 2:
            return [f"{name} does not match the package coefficient layout"]
        for bank in range(2):
            for coef in range(7):
                got = evaluator.expression(body, {args[0]: bank, args[1]: coef})
                want = base[2] + stride[2] * bank + 4 * coef
                if got != want:
                    return [f"{name}({bank}, {coef}) is {got:#x}, package {want:#x}"]
        return []
    base = expected.get(name + "_BASE")
    if base is None or base[1] != "address" or len(args) != 1:
        return [f"header macro {name} has no per-phase base in the package"]
    for k in range(SHORT_BLOCKS.get(base[0], MAP_PHASES)):
        got = evaluator.expression(body, {args[0]: k})
        if got != base[2] + 4 * k:
            return [f"{name}({k}) is {got:#x}, package {base[2] + 4 * k:#x}"]
    return []


def check_map(params):
    problems = []
    width = params.get("ADDR_W", ("", 12))[1]
    used = {}
    for name, (kind, value) in params.items():
        if kind != "addr_t":
            continue
        if value % 4 or value >= 1 << width:
            problems.append(f"address {name} {value:#x} is not a word address")
        if name == "ADDR_COEF_BASE":
            stride = params.get("COEF_BANK_STRIDE", ("", 32))[1]
            span = [value + stride * b + 4 * i for b in range(2) for i in range(7)]
        elif name.endswith("_BASE"):
            span = [value + 4 * k for k in range(SHORT_BLOCKS.get(name, MAP_PHASES))]
        else:
            span = [value]
        for address in span:
            if address in used:
                problems.append(f"{name} and {used[address]} share address {address:#x}")
            used[address] = name
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", default=str(ROOT / "rtl" / "tvr_reg_pkg.sv"))
    parser.add_argument("--header", default=str(ROOT / "sw" / "tvr_regs.h"))
    args = parser.parse_args()
    try:
        problems = check(pathlib.Path(args.package), pathlib.Path(args.header))
    except (OSError, ValueError, KeyError, SyntaxError) as error:
        print(f"TEST FAILED: {error}")
        return 1
    for problem in problems:
        print(problem)
    if problems:
        print(f"TEST FAILED: {len(problems)} mismatch(es), first: {problems[0]}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
