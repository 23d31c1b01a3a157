#!/usr/bin/env python3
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
    "phase_mgr": "sys_auto_ph+sys_add_drop_low+phase_mgr_unit", "protect": "prot_uvp_timing+prot_ocp_count",
    "regs": "main_reg_access+main_reg_hold", "setpoint": "ref_ramp+main_dvfs_race",
    "sync": "prot_ocp_cycle", "telemetry": "sys_telem", "transient": "prot_tr_detect+prot_coef_transient",
    "tune": "tune_meas_unit+tune_engine_unit+tune_ctl_abort_window+tune_ctl_coef_sel+tune_ctl_abort_limit_k",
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
CONTROL_TOKENS = ("==", "!=", "<", ">", "<=", ">=", "&&", "||", "!", "?", "===")
SHAPES = {
    "if": re.compile(r"(?P<head>(end\s+)?(else\s+)?if\s*\()(?P<body>.+)(?P<tail>\)(\s*begin)?)"),
    "assign": re.compile(r"(?P<head>(assign\s+)?(?P<lhs>[A-Za-z_][\w.]*(\[[^\]]*\][\w.]*)*|\{[\w\s,.\[\]:]+\})"
                         r"\s*(?P<op><?=)\s*)(?P<body>.+)(?P<tail>;)"),
    "return": re.compile(r"(?P<head>return\s+)(?P<body>.+)(?P<tail>;)"),
}


def literal(text):
    found = re.fullmatch(r"(\d*)'s?([bodh])([0-9a-f]+)", text.replace("_", "").replace(" ", "").lower())
    if found:
        return int(found[1] or 0) or None, int(found[3], {"b": 2, "o": 8, "d": 10, "h": 16}[found[2]]), found[2]
    return (None, int(text), None) if text.isdigit() else None


def with_value(text, value):
    base, signed = literal(text)[2], "s" if re.search(r"'[sS]", text) else ""
    return text.split("'")[0].strip() + f"'{signed}{base}" + format(value, "x" if base == "h" else base) if base \
        else str(value)


def less_one(expr):
    found = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", expr)
    if found:
        return f"{found[1]}-{int(found[2]) + 1}"
    if expr.isdigit():
        return str(int(expr) - 1) if int(expr) else "1"
    return f"{expr}-1" if re.fullmatch(r"[\w.]+", expr) else f"({expr})-1"


def shape(code):
    """(kind, match) of a line that is a whole if header, assignment or return, or None."""
    for kind, pattern in SHAPES.items():
        found = pattern.fullmatch(code)
        depth = [0]
        for char in found["body"] if found else "":
            depth.append(depth[-1] + (char in "([{") - (char in ")]}"))
        if found and min(depth) == 0 == depth[-1] and not re.match(r"(if|for|while|case)\b", found["body"]):
            return kind, found
    return None


class Body:
    """Tokens of the part of a line open to operators, with their nesting."""

    def __init__(self, text):
        found = list(TOKEN_RE.finditer(text))
        self.text, self.tok, self.at = text, [m.group() for m in found], [m.span() for m in found]
        self.parens, self.brackets, self.pair, stack = [], [], {}, []
        for i, t in enumerate(self.tok):
            stack += [i] if t in ("(", "[", "{") else []
            self.parens.append(sum(self.tok[k] != "[" for k in stack))
            self.brackets.append(sum(self.tok[k] == "[" for k in stack))
            if t in (")", "]", "}") and stack:
                opening = stack.pop()
                self.pair.update({i: opening, opening: i})

        # cast widths and replication counts take no operator
        self.frozen = set()
        for i, t in enumerate(self.tok):
            if t == "'" and i:
                self.frozen.update(range(self.pair[i - 1], i) if self.tok[i - 1] == ")" else [i - 1])
            if t == "{":
                end = next((k for k in range(i + 1, len(self.tok)) if self.tok[k] in (",", "}", "{")), None)
                self.frozen.update(range(i + 1, end) if end is not None and self.tok[end] == "{" else [])

    def spots(self, brackets=False):
        return [i for i in range(len(self.tok)) if i not in self.frozen and (brackets or not self.brackets[i])]

    def binary(self, i):
        return i > 0 and (re.match(r"[\w$`']", self.tok[i - 1]) is not None or self.tok[i - 1] in (")", "]", "}"))

    def splice(self, first, last, text):
        return self.text[:self.at[first][0]] + text + self.text[self.at[last][1]:]

    def operand_end(self, i):
        """The last token of the operand after the operator at i, or None."""
        tok, k = self.tok, i + 1
        while k < len(tok) and tok[k] in ("!", "~", "-"):
            k += 1
        if k < len(tok) and tok[k] in ("(", "{"):
            k = self.pair.get(k)
        elif k >= len(tok) or not re.match(r"[\w$`']", tok[k]):
            return None
        while k is not None and k + 2 < len(tok):
            if tok[k + 1] == "[" or (tok[k + 1] == "(" and re.match(r"[\w$`']", tok[k])):
                k = self.pair.get(k + 1)
            elif tok[k + 1] in (".", "::") and re.match(r"[A-Za-z_]", tok[k + 2]):
                k += 2
            elif tok[k + 1] == "'" and tok[k + 2] == "(":
                k = self.pair.get(k + 2)
            else:
                return k
        return k


def fault(name, kind, found, enums):
    body = Body(found["body"])
    tok, spots = body.tok, body.spots()

    # An enum takes no plain number, and a named constant is not a term to drop.
    if kind == "assign" and (name in ("drop", "reset", "const") and re.split(r"[\[.]", found["lhs"])[0] in enums or (
            name == "drop" and re.fullmatch(r"[A-Z][A-Z0-9_]*", body.text))):
        return None

    if name in SWAP:
        return next((body.splice(i, i, SWAP[name][tok[i]]) for i in spots
                     if tok[i] in SWAP[name] and (name != "arith" or body.binary(i))), None)
    if name == "invert" and kind == "if":
        return f"!({body.text})"
    if name == "invert":
        select = next((i for i in spots if tok[i] == "?" and not body.parens[i]), None)
        if select:
            return f"(!({body.text[:body.at[select][0]].strip()})) {body.text[body.at[select][0]:]}"
        return next((body.splice(i, i, "") for i in spots if tok[i] == "!"), None)
    if name == "reset" and kind == "assign" and found["op"] == "<=":
        value = literal(body.text)
        if value:
            return with_value(body.text, 1 - value[1]) if value[0] == 1 else ("'1" if value[1] == 0 else "'0")
        return {"'0": "'1", "'1": "'0"}.get(body.text)
    if name == "const":
        for i in (i for i in spots if not (i and tok[i - 1] == "#")):
            value = literal(tok[i])
            if tok[i] == "'0":
                return body.splice(i, i, "1")
            if value:
                top = value[0] and value[1] + 1 >= 1 << value[0]
                return body.splice(i, i, with_value(tok[i], value[1] - 1 if top else value[1] + 1))
    if name == "bitsel":
        for i in (i for i in body.spots(brackets=True) if tok[i] == "[" and body.pair.get(i)):
            close = body.pair.get(i)
            split = next((k for k in range(i + 1, close) if tok[k] in (":", "+:", "-:")
                          and body.brackets[k] == body.brackets[i]), None)
            high = body.text[body.at[i + 1][0]:body.at[(split or close) - 1][1]] if (split or close) > i + 1 else ""
            low = body.text[body.at[split + 1][0]:body.at[close - 1][1]] if split else None
            sep = tok[split] if split else ""
            if sep == ":" and low != "0":
                new = f"[{less_one(high)}:{less_one(low)}]"
            else:
                new = "[1]" if not sep and high == "0" else f"[{less_one(high)}{sep}{low or ''}]"
            if high:
                return body.text[:body.at[i][0]] + new + body.text[body.at[close][1]:]
    if name == "drop":
        for i in (i for i in spots if tok[i] in DROP_OPS and body.binary(i) and body.operand_end(i) is not None):
            return body.text[:body.at[i - 1][1]] + body.text[body.at[body.operand_end(i)][1]:]
        if kind == "assign" and not literal(body.text) and body.text not in ("'0", "'1"):
            return "'0"
    return None


def candidates(text):
    """(line number, old text, class, operator, new text) of every line open to a fault."""
    enums, ifdefs = set(re.findall(r"^\s*\w+_e\s+(\w+)\s*;", text, re.M)), []
    for number, raw in enumerate(text.split("\n"), 1):
        code, mark, comment = raw.partition("//")
        code, comment = code.strip(), (mark + comment).strip()
        directive = re.match(r"`(ifn?def|else|elsif|endif)\b\s*(\w*)", code)
        if directive and directive[1] in ("ifdef", "ifndef"):
            ifdefs.append(directive[2] == "SYNTHESIS")
        elif directive and ifdefs:
            ifdefs[-1:] = [] if directive[1] == "endif" else [False]
        if comment == "// ASSERTIONS" and not any(ifdefs):
            return

        # A tab would split the table row. The reset condition is left alone, its values are flipped
        # instead, and a sink for unused inputs drives nothing.
        found = shape(code) if not any(ifdefs) and "\t" not in raw else None
        if not found or re.fullmatch(r"!\s*i_rst_n", found[1]["body"].strip()) or (
                found[1].groupdict().get("lhs") or "").startswith("unused"):
            continue
        kind, found = found
        body = Body(found["body"])
        control = kind == "if" or any(body.tok[i] in CONTROL_TOKENS for i in body.spots())
        control = control or literal(body.text) or body.text in ("'0", "'1") or (
            kind == "assign" and CONTROL_NAME_RE.search(re.split(r"[\[.]", found["lhs"])[0].lower()))
        for name in CONTROL_OPS if control else DATAPATH_OPS:
            new = fault(name, kind, found, enums)
            if new is not None and new != found["body"]:
                line = found["head"] + new + found["tail"]
                yield number, raw.strip(), "control" if control else "datapath", name, f"{line} {comment}".strip()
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


def changed_lines(name, revision):
    """Line numbers of the file that differ from the revision."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--", name],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for found in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(found[1]), int(found[2] or 1)
        numbers.update(range(start, start + count))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True, help="a seed not drawn before")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table")
    parser.add_argument("--unit", action="append", default=[], help="draw from this unit only")
    parser.add_argument("--changed-since", help="draw only lines changed since this revision")
    args = parser.parse_args()
    rows, text = read_table(args.table), args.table.read_text()
    if f"seed {args.seed}," in text and not args.dry_run:
        sys.exit(f"seed {args.seed} was drawn before; a later draw takes a new seed")

    # CANDIDATES, less the lines in the table
    taken = {(r["file"], r["old"]) for r in rows} | {(r["file"], r["line"]) for r in rows}
    pool = {"control": [], "datapath": []}
    for path in sorted((ROOT / "rtl").glob("tvr_*.sv")):
        name, unit = path.relative_to(ROOT).as_posix(), re.sub(r"^(dpwm|regs|tune)_.*", r"\1", path.stem[4:])
        if path.name.endswith("_pkg.sv") or path.name == "tvr_top.sv" or (args.unit and unit not in args.unit):
            continue
        changed = changed_lines(name, args.changed_since) if args.changed_since else None
        for number, old, kind, operator, new in candidates(path.read_text()):
            if changed is not None and number not in changed:
                continue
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
    scope = "".join(f", unit {u}" for u in args.unit) + (
        f", lines changed since {args.changed_since}" if args.changed_since else "")
    note = f"# draw: seed {args.seed}, {args.control} control and {args.datapath} datapath lines{scope}, RTL at {revision}"
    if args.dry_run:
        print("\n".join([note] + lines))
    else:
        args.table.write_text(text.rstrip("\n") + "\n" + "\n".join([note] + lines) + "\n")
        print(f"{len(lines)} rows appended to {args.table}")


if __name__ == "__main__":
    main()
