#!/usr/bin/env python3
"""Draw RTL lines for the mutation check and append their faults to the table."""
import argparse
import hashlib
import math
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]

# Either test failing kills the fault.
UNIT_TESTS = {
    "adc_fe": "sys_telem+ref_latency", "balance": "sys_share", "comp": "comp_unit",
    "dl_cal": "prot_cal_wait+ref_edge_ol_frac", "dpwm": "dpwm_unit",
    "phase_mgr": "sys_auto_ph+sys_add_drop_low", "protect": "prot_uvp_timing+prot_ocp_count",
    "regs": "main_reg_access+main_reg_hold", "setpoint": "ref_ramp+main_dvfs_race",
    "sync": "prot_ocp_cycle", "telemetry": "sys_telem", "transient": "prot_tr_detect+prot_coef_transient",
}

# OPERATORS, in the order each class tries them
CONTROL_OPS = ("rel", "eq", "logic", "invert", "reset", "const", "drop")
DATAPATH_OPS = ("arith", "const", "bitsel", "drop")
SWAP = {"rel": {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}, "eq": {"==": "!=", "!=": "=="},
        "logic": {"&&": "||", "||": "&&"}, "arith": {"+": "-", "-": "+"}}
DROP_OPS = ("&&", "||", "+", "-", "|", "&", "^")

# LINE SELECTION
TOKEN_RE = re.compile(r"\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]\b|\d[\d_]*|[$`]?[A-Za-z_][\w$]*"
                      r"|<<<=|>>>=|===|!==|<<=|>>=|<<<|>>>|\|->|\|=>|->|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|::"
                      r"|\*\*|\S")
CONTROL_NAME_RE = re.compile(r"state|valid|_en$|_en_|^en_|enable|cnt|count|busy|done|req|ack|evt|flag|fault|"
                             r"hold|sel|run|active|start|stop|arm|lock|wait|pending|mode|ready|clear|strobe|"
                             r"trip|hit|lands|step|vld")
SKIP_RE = re.compile(r"(module|input|output|inout|logic|wire|reg|bit|byte|int|integer|localparam|parameter|"
                     r"typedef|genvar|import|export|function|endfunction|task|endtask|always\w*|initial|final|"
                     r"generate|endgenerate|case[zx]?|unique0?|priority|endcase|for|foreach|while|repeat|"
                     r"default|package|endpackage|automatic|static|struct|enum|union|assert|assume|cover|"
                     r"restrict|endmodule)\b")
STATEMENT_WORDS = ("assign", "return", "if", "else", "end", "begin", "unique", "priority", "case", "default",
                   "for", "foreach", "while", "repeat", "automatic")
DECLARATION_RE = re.compile(r"(\w+::)?\w+(\s+(signed|unsigned))?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*"
                            r"(;|,|=[^=])")
WORD_RE = re.compile(r"[\w$`']")


def literal(text):
    """(width or None, value, base letter or None) of a number, or None."""
    found = re.fullmatch(r"(\d*)'s?([bodh])([0-9a-f]+)", text.replace("_", "").replace(" ", "").lower())
    if found:
        return int(found[1] or 0) or None, int(found[3], {"b": 2, "o": 8, "d": 10, "h": 16}[found[2]]), found[2]
    return (None, int(text), None) if text.isdigit() else None


def with_value(text, value):
    base = literal(text)[2]
    signed = "s" if re.search(r"'[sS]", text) else ""
    return text.split("'")[0].strip() + "'" + signed + base + format(value, "x" if base == "h" else base) \
        if base else str(value)


def less_one(expr):
    found = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", expr)
    if found:
        return f"{found[1]}-{int(found[2]) + 1}"
    if expr.isdigit():
        return str(int(expr) - 1) if int(expr) else "1"
    return f"{expr}-1" if re.fullmatch(r"[\w.]+", expr) else f"({expr})-1"


class Line:
    """Tokens of one line, those open to operators, and its if condition or assignment."""

    def __init__(self, code):
        self.code = code
        found = list(TOKEN_RE.finditer(code))
        tok = self.tok = [m.group() for m in found]
        self.at = [m.span() for m in found]
        self.cond = self.assign = self.rhs = None
        self.lhs = self.rhs_text = self.target = ""
        self.open, self.frozen, self.depth = set(), set(), []
        parens = brackets = 0
        for t in tok:
            parens += t in ("(", "{")
            brackets += t == "["
            self.depth.append((parens, brackets))
            parens -= t in (")", "}")
            brackets -= t == "]"
        for i, t in enumerate(tok):
            if t == "'" and i:  # cast width
                self.frozen.update(range(self.open_of(i - 1), i) if tok[i - 1] == ")" else [i - 1])
            if t == "{":  # replication count
                inner = next((k for k in range(i + 1, len(tok)) if tok[k] in (",", "}", ";") or (
                    tok[k] == "{" and self.depth[k][0] == self.depth[i][0] + 1)), None)
                if inner is not None and tok[inner] == "{":
                    self.frozen.update(range(i + 1, inner))
        first = next((i for i, t in enumerate(tok) if t not in ("end", "else", "begin")), len(tok))
        if tok[first:first + 1] != ["if"]:
            label = next((i for i in range(first, len(tok)) if tok[i] in ("?", "=", "<=", "(", "[", "{") or (
                tok[i] == ":" and self.depth[i][0] == 0)), None)
            first = label + 1 if label is not None and tok[label] == ":" else first  # case item label
            if tok[first:first + 1] not in ([], ["begin"]):
                self.statement(first)
        elif tok[first + 1:first + 2] == ["("]:
            close = self.close_of(first + 1)
            if close is None:  # the condition goes on
                self.open.update(range(first + 2, len(tok)))
                return
            self.cond = (first + 1, close)
            self.open.update(range(first + 2, close))
            if tok[close + 1:close + 2] not in ([], ["begin"]):
                self.statement(close + 1)
        self.rhs_text = self.text(*self.rhs) if self.rhs else ""
        self.target = re.split(r"[\[.]", self.lhs)[0]

    def close_of(self, start):
        level, closing = 0, {"(": ")", "[": "]", "{": "}"}[self.tok[start]]
        for i in range(start, len(self.tok)):
            level += (self.tok[i] == self.tok[start]) - (self.tok[i] == closing)
            if level == 0:
                return i
        return None

    def open_of(self, close):
        level = 0
        for i in range(close, -1, -1):
            level += (self.tok[i] == ")") - (self.tok[i] == "(")
            if level == 0:
                return i
        return close + 1

    def statement(self, first):
        first += self.tok[first] in ("assign", "return")
        for i in range(first, len(self.tok) if re.match(r"[A-Za-z_$`{]", (self.tok[first:] or [" "])[0]) else first):
            t = self.tok[i]
            if t in ("=", "<=") and self.depth[i] == (0, 0):
                self.assign, self.lhs = i, self.text(first, i - 1)
                self.rhs = (i + 1, len(self.tok) - 2) if len(self.tok) > i + 2 and self.tok[-1] == ";" else None
                first = i + 1
                break
            if not re.fullmatch(r"[\w$`']+|[\[\]:.,{}+'()-]|\+:|-:", t) or (t in "()" and not self.depth[i][1]):
                break
        self.open.update(range(first, len(self.tok)))

    def text(self, first, last):
        return self.code[self.at[first][0]:self.at[last][1]] if first <= last else ""

    def spots(self, brackets=False):
        return [i for i in sorted(self.open) if i not in self.frozen and i != self.assign
                and (brackets or not self.depth[i][1])]

    def binary(self, i):
        return i > 0 and (WORD_RE.match(self.tok[i - 1]) is not None or self.tok[i - 1] in (")", "]", "}"))

    def splice(self, start, end, text):
        return self.code[:start] + text + self.code[end:]

    def operand_end(self, i):
        tok, k = self.tok, i + 1
        while k < len(tok) and tok[k] in ("!", "~", "-"):
            k += 1
        if k >= len(tok) or not (tok[k] in ("(", "{") or WORD_RE.match(tok[k])):
            return None
        k = self.close_of(k) if tok[k] in ("(", "{") else k
        while k is not None and k + 2 < len(tok):
            if tok[k + 1] == "[" or (tok[k + 1] == "(" and re.match(r"[\w$`]", tok[k])):
                k = self.close_of(k + 1)
            elif tok[k + 1] in (".", "::") and re.match(r"[A-Za-z_]", tok[k + 2]):
                k += 2
            elif tok[k + 1] == "'" and tok[k + 2] == "(":
                k = self.close_of(k + 2)
            else:
                break
        return k

    # FAULTS
    def fault(self, name):
        spots, tok, at = self.spots(), self.tok, self.at
        if name in SWAP:
            return next((self.splice(*at[i], SWAP[name][tok[i]]) for i in spots
                         if tok[i] in SWAP[name] and (name != "arith" or self.binary(i))), None)
        if name == "invert":
            if self.cond:
                start, close = self.cond
                return self.splice(at[start][0], at[close][1], f"(!({self.code[at[start][1]:at[close][0]]}))")
            for i in spots:
                if tok[i] == "?" and i and (tok[i - 1] == ")" or WORD_RE.match(tok[i - 1])):
                    start = at[self.open_of(i - 1) if tok[i - 1] == ")" else i - 1][0]
                    return self.splice(start, start, "!")
            return next((self.splice(*at[i], "") for i in spots if tok[i] == "!"), None)
        if name == "reset" and self.rhs and self.rhs[0] == self.rhs[1] and tok[self.assign] == "<=":
            text, value = tok[self.rhs[0]], literal(tok[self.rhs[0]])
            flipped = {"'0": "'1", "'1": "'0"}.get(text)
            if value:
                flipped = with_value(text, 1 - value[1]) if value[0] == 1 else ("'1" if value[1] == 0 else "'0")
            return self.splice(*at[self.rhs[0]], flipped) if flipped else None
        if name == "const":
            for i in (i for i in spots if not (i and tok[i - 1] == "#")):
                value = literal(tok[i])
                if tok[i] == "'0":
                    return self.splice(*at[i], "1")
                if value:
                    number = value[1] - 1 if value[0] and value[1] + 1 >= 1 << value[0] else value[1] + 1
                    return self.splice(*at[i], with_value(tok[i], number))
        if name == "bitsel":
            for i in (i for i in self.spots(brackets=True) if tok[i] == "["):
                close = self.close_of(i)
                if close is None:
                    return None
                split = next((k for k in range(i + 1, close) if tok[k] in (":", "+:", "-:")
                              and self.depth[k][1] == self.depth[i][1]), None)
                high, sep = self.text(i + 1, (split or close) - 1), tok[split] if split else ""
                low = self.text(split + 1, close - 1) if split else None
                if sep == ":" and low != "0":
                    new = f"[{less_one(high)}:{less_one(low)}]"
                else:
                    new = "[1]" if not sep and high == "0" else f"[{less_one(high)}{sep}{low or ''}]"
                if high:
                    return self.splice(at[i][0], at[close][1], new)
        if name == "drop":
            for i in spots:
                end = self.operand_end(i) if tok[i] in DROP_OPS and self.binary(i) else None
                if end is not None:
                    return self.splice(at[i - 1][1], at[end][1], "")
            if self.rhs_text and not literal(self.rhs_text) and self.rhs_text not in ("'0", "'1"):
                return self.splice(at[self.rhs[0]][0], at[self.rhs[1]][1], "'0")
        return None


def classify(line):
    if line.cond or any(line.tok[i] in ("==", "!=", "<", ">", "<=", ">=", "&&", "||", "!", "?", "===")
                        for i in line.spots()) or literal(line.rhs_text) or line.rhs_text in ("'0", "'1"):
        return "control"
    return "control" if CONTROL_NAME_RE.search(line.target.lower()) else "datapath"


def candidates(text):
    """(line number, old text, class, operator, new text) of every line open to a fault."""
    enums = set(re.findall(r"^\s*\w+_e\s+(\w+)\s*;", text, re.M))
    skipping, ifdefs = None, []
    for number, raw in enumerate(text.split("\n"), 1):
        code, mark, comment = raw.partition("//")
        code, comment = code.strip(), (mark + comment).strip()
        directive = re.match(r"`(ifn?def|else|elsif|endif)\b\s*(\w*)", code)
        if directive and directive[1] in ("ifdef", "ifndef"):
            ifdefs.append(directive[2] == "SYNTHESIS")
        elif directive and ifdefs:
            ifdefs[-1:] = [] if directive[1] == "endif" else [False]
        if directive or any(ifdefs):
            continue
        if comment == "// ASSERTIONS":
            return
        if not code or code.startswith("`"):
            continue
        word = re.match(r"[\w$`]*", code)[0]
        if code.startswith("module"):
            skipping = r"\);$"
        if skipping:  # module header, instance ports, or the rest of a declaration or assertion
            skipping = None if re.search(skipping, code) else skipping
            continue
        if re.match(r"\w+\s*:\s*(assert|assume|cover)\b|\w+\s*:$", code):
            skipping = None if code.endswith(";") else ";$"
            continue
        if word in ("typedef", "localparam", "parameter", "function", "task") and not code.endswith(";"):
            skipping = ";$" if word in ("typedef", "localparam", "parameter") else None
            continue
        if re.match(r"\w+\s*#\s*\($|\w+\s+\w+\s*\($", code):
            skipping = r"^\);?$"
            continue
        if code.startswith(".") or re.match(r"\)\s*\w+\s*\($", code) or (
                SKIP_RE.match(code) if word not in ("end", "begin") else not re.search(r"\bif\s*\(", code)):
            continue
        if word not in STATEMENT_WORDS and DECLARATION_RE.match(code):
            skipping = None if code.endswith((";", ",")) else ";$"
            continue
        # the reset condition is left alone, its values are flipped instead
        if "\t" in raw or re.fullmatch(r"(end\s+else\s+)?if\s*\(\s*!i_rst_n\s*\)\s*begin", code):
            continue
        line = Line(code)
        kind = classify(line)
        for name in CONTROL_OPS if kind == "control" else DATAPATH_OPS:
            # an enum takes no plain number, and a named constant is not a term to drop
            if (name in ("drop", "reset", "const") and line.target in enums) or (
                    name == "drop" and re.fullmatch(r"[A-Z][A-Z0-9_]*", line.rhs_text)):
                continue
            new = line.fault(name)
            if new is not None and new != code:
                yield number, raw.strip(), kind, name, (new.rstrip() + " " + comment).strip()
                break


def read_table(path):
    rows = []
    for number, text in enumerate(path.read_text().split("\n"), 1):
        if text and not text.startswith("#"):
            if len(text.split("\t")) != len(COLUMNS):
                sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields")
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def shuffle(keys, seed):
    """shuf with a byte stream fixed by the seed, SHA-256 of seed:counter."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(1 << 15)))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def pick(order, count):
    """Shuffled order with at most an even share per unit, then filled up."""
    share = math.ceil(count / max(1, len({c["unit"] for c in order})))
    chosen = []
    for candidate in order:
        if len(chosen) < count and sum(c["unit"] == candidate["unit"] for c in chosen) < share:
            chosen.append(candidate)
    return chosen + [c for c in order if c not in chosen][:count - len(chosen)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="a seed not drawn before")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table")
    args = parser.parse_args()
    rows, text = read_table(args.table), args.table.read_text()
    if f"seed {args.seed}," in text and not args.dry_run:
        sys.exit(f"seed {args.seed} was drawn before; a later draw takes a new seed")

    # CANDIDATES, less the lines in the table
    taken = {(r["file"], r["old"]) for r in rows} | {(r["file"], r["line"]) for r in rows}
    pool = {"control": [], "datapath": []}
    for path in sorted((ROOT / "rtl").glob("tvr_*.sv")):
        name, unit = path.relative_to(ROOT).as_posix(), re.sub(r"^(dpwm|regs)_.*", r"\1", path.stem[4:])
        if path.name.endswith("_pkg.sv") or path.name == "tvr_top.sv":
            continue
        for number, old, kind, operator, new in candidates(path.read_text()):
            if (name, old) not in taken and (name, str(number)) not in taken:
                pool[kind].append({"unit": unit, "file": name, "line": number, "class": kind,
                                   "operator": operator, "old": old, "new": new})
    drawn = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        by_key = {f"{c['file']}:{c['line']}": c for c in pool[kind]}
        chosen = pick([by_key[k] for k in shuffle(sorted(by_key), f"{args.seed}:{kind}")], count)
        if len(chosen) < count:
            sys.exit(f"only {len(chosen)} {kind} lines to draw from, {count} asked")
        drawn += sorted(chosen, key=lambda c: (c["file"], c["line"]))

    # MAPPED TESTS, passing on both builds
    passing = {}
    for entry in (ROOT / "dv" / "tests.list").read_text().splitlines():
        fields = entry.split(None, 3)
        if len(fields) == 4 and fields[2] == "pass" and not entry.startswith("#"):
            passing.setdefault(fields[0], set()).update(fields[1].split(","))
    for unit in sorted({c["unit"] for c in drawn}):
        failing = [t for t in UNIT_TESTS.get(unit, "-").split("+") if passing.get(t) != {"large", "small"}]
        if failing:
            sys.exit(f"test {failing[0]} of unit {unit} is not mapped or not pass on both builds")

    first = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    lines = ["\t".join(str(dict(c, id=f"M{first + n:02d}", test=UNIT_TESTS[c["unit"]], waiver="-")[k])
                       for k in COLUMNS) for n, c in enumerate(drawn)]
    revision = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                              capture_output=True, text=True).stdout.strip() or "unknown"
    note = f"# draw: seed {args.seed}, {args.control} control and {args.datapath} datapath lines, RTL at {revision}"
    if args.dry_run:
        print("\n".join([note] + lines))
    else:
        args.table.write_text(text.rstrip("\n") + "\n" + "\n".join([note] + lines) + "\n")
        print(f"{len(lines)} rows appended to {args.table}")


if __name__ == "__main__":
    main()
