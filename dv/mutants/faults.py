"""Line selection, classification and fault operators for the mutation check."""
import re

# TOKENS
TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<num>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]\b|\d[\d_]*)
  | (?P<ident>[$`]?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<op><<<=|>>>=|===|!==|<<=|>>=|<<<|>>>|\|->|\|=>|<->|->|<<|>>|<=|>=|==|!=|&&|\|\||
           \+\+|--|\+:|-:|::|\*\*|~&|~\||~\^|\^~|[-+*/%<>=!~&|^?:;,.(){}\[\]@#'])
  | (?P<other>.)
""", re.VERBOSE)

STATEMENT_KEYWORDS = {"assign", "return", "if", "else", "end", "begin", "unique", "priority",
                      "case", "default", "for", "foreach", "while", "repeat", "automatic"}

EXCLUDED_STARTS = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|localparam|"
    r"parameter|typedef|genvar|import|export|function|endfunction|task|endtask|always_ff|"
    r"always_comb|always_latch|always|initial|final|generate|endgenerate|case|casez|casex|"
    r"unique|unique0|priority|endcase|for|foreach|while|repeat|begin|end|default|package|"
    r"endpackage|automatic|static|struct|enum|union|assert|assume|cover|restrict)\b")

DECLARATION_RE = re.compile(
    r"^(\w+::)?\w+(\s+(signed|unsigned))?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*(;|,|=[^=])")

CONTROL_NAME_RE = re.compile(
    r"(state|valid|_en$|_en_|^en_|enable|cnt|count|busy|done|req|ack|evt|flag|fault|hold|"
    r"sel|run|active|start|stop|arm|lock|wait|pending|mode|ready|clear|strobe|trip|hit|"
    r"lands|step|vld)")

CONTROL_OPS = ("rel", "eq", "logic", "invert", "reset", "const", "drop")
DATAPATH_OPS = ("arith", "const", "bitsel", "drop")

SWAP = {
    "rel": {"<": "<=", "<=": "<", ">": ">=", ">=": ">"},
    "eq": {"==": "!=", "!=": "=="},
    "logic": {"&&": "||", "||": "&&"},
    "arith": {"+": "-", "-": "+"},
}

BINARY_LEFT = ("ident", "num")
DROP_OPS = ("&&", "||", "+", "-", "|", "&", "^")


class Token:
    __slots__ = ("kind", "text", "depth", "bracket", "frozen")

    def __init__(self, kind, text):
        self.kind = kind
        self.text = text
        self.depth = 0
        self.bracket = 0
        self.frozen = False


def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        tokens.append(Token(match.lastgroup, match.group()))
    return tokens


def join(tokens):
    return "".join(t.text for t in tokens)


def significant(tokens):
    return [i for i, t in enumerate(tokens) if t.kind != "space"]


def matching(tokens, start, open_text, close_text):
    level = 0
    for i in range(start, len(tokens)):
        if tokens[i].text == open_text:
            level += 1
        elif tokens[i].text == close_text:
            level -= 1
            if level == 0:
                return i
    return None


def annotate(tokens):
    """Mark paren depth, bracket depth, and freeze cast widths and replication counts."""
    depth = bracket = 0
    for t in tokens:
        if t.text in ("(", "{"):
            depth += 1
        if t.text == "[":
            bracket += 1
        t.depth = depth
        t.bracket = bracket
        if t.text in (")", "}"):
            depth -= 1
        if t.text == "]":
            bracket -= 1
    sig = significant(tokens)
    for n, i in enumerate(sig):
        # width of a cast: WIDTH'(x) or (expr)'(x)
        if tokens[i].text == "'" and n > 0:
            j = sig[n - 1]
            if tokens[j].text == ")":
                start = matching_open(tokens, j)
                if start is not None:
                    for k in range(start, j + 1):
                        tokens[k].frozen = True
            else:
                tokens[j].frozen = True
        # replication count: {count {value}}
        if tokens[i].text == "{":
            for m in range(n + 1, len(sig)):
                k = sig[m]
                if tokens[k].text in (",", "}", ";"):
                    break
                if tokens[k].text == "{" and tokens[k].depth == tokens[i].depth + 1:
                    for q in range(i + 1, k):
                        tokens[q].frozen = True
                    break


# LINE STRUCTURE
class Line:
    """One source line split into a fixed head, an optional condition, the lvalue and the rest."""

    def __init__(self, code):
        self.tokens = tokenize(code)
        annotate(self.tokens)
        self.mutable = set()  # token indices open to operators
        self.cond = None  # (open, close) token indices of an if condition
        self.assign_op = None
        self.lhs = None
        self.rhs = None  # (first, last) token indices of a whole one-line right-hand side
        self.analyse()

    def analyse(self):
        tokens = self.tokens
        sig = significant(tokens)
        n = 0
        while n < len(sig) and tokens[sig[n]].text in ("end", "else", "begin"):
            n += 1
        if n < len(sig) and tokens[sig[n]].text == "if":
            if n + 1 >= len(sig) or tokens[sig[n + 1]].text != "(":
                return
            close = matching(tokens, sig[n + 1], "(", ")")
            if close is None:
                # condition continues on the next line
                self.mutable.update(range(sig[n + 1] + 1, len(tokens)))
                return
            self.cond = (sig[n + 1], close)
            self.mutable.update(range(sig[n + 1] + 1, close))
            rest = [i for i in sig if i > close]
            if not rest or tokens[rest[0]].text == "begin":
                return
            self.statement(rest)
            return
        rest = sig[n:]
        # case item label
        for m, i in enumerate(rest):
            text = tokens[i].text
            if text in ("?", "=", "<=", "(", "[", "{"):
                break
            if text == ":" and tokens[i].depth == 0:
                rest = rest[m + 1:]
                break
        if rest and tokens[rest[0]].text == "begin":
            return
        self.statement(rest)

    def statement(self, sig):
        tokens = self.tokens
        if not sig:
            return
        start = 0
        if tokens[sig[0]].text in ("assign", "return"):
            start = 1
        # an lvalue is an identifier or a concatenation, with selects and fields
        first = sig[start] if start < len(sig) else None
        if first is not None and (tokens[first].kind == "ident" or tokens[first].text == "{"):
            for m in range(start, len(sig)):
                i = sig[m]
                t = tokens[i]
                if t.text in ("=", "<=") and t.depth == 0 and t.bracket == 0:
                    self.assign_op = i
                    self.lhs = (first, i - 1)
                    body = sig[m + 1:]
                    if body and tokens[body[-1]].text == ";":
                        self.rhs = (body[0], body[-2]) if len(body) > 1 else None
                    self.mutable.update(range(i + 1, len(tokens)))
                    return
                if t.kind not in ("ident", "num", "space") and t.text not in (
                        "[", "]", ":", ".", ",", "{", "}", "-", "+", "'", "+:", "-:", "(", ")"):
                    break
                if t.text in ("(", ")") and t.bracket == 0:
                    break
        if tokens[sig[0]].text == "return":
            self.mutable.update(range(sig[1] if len(sig) > 1 else len(tokens), len(tokens)))
            return
        # a continuation of an expression from the line above
        self.mutable.update(range(sig[0], len(tokens)))

    def lhs_text(self):
        if self.lhs is None:
            return ""
        return join(self.tokens[self.lhs[0]:self.lhs[1] + 1]).strip()

    def rhs_text(self):
        if self.rhs is None:
            return ""
        return join(self.tokens[self.rhs[0]:self.rhs[1] + 1]).strip()

    def open_tokens(self, in_brackets=False):
        for i in sorted(self.mutable):
            t = self.tokens[i]
            if t.kind == "space" or t.frozen:
                continue
            if t.bracket and not in_brackets:
                continue
            yield i, t

    def prev_sig(self, i):
        for k in range(i - 1, -1, -1):
            if self.tokens[k].kind != "space":
                return self.tokens[k]
        return None

    def is_binary(self, i):
        prev = self.prev_sig(i)
        return prev is not None and (prev.kind in BINARY_LEFT or prev.text in (")", "]", "}"))

    def render(self, replace):
        return "".join(replace.get(i, t.text) for i, t in enumerate(self.tokens))


# OPERATORS
def op_swap(line, name):
    for i, t in line.open_tokens():
        if t.text in SWAP[name] and i != line.assign_op:
            if name == "arith" and not line.is_binary(i):
                continue
            return line.render({i: SWAP[name][t.text]})
    return None


def op_invert(line):
    tokens = line.tokens
    if line.cond is not None:
        open_i, close_i = line.cond
        inner = join(tokens[open_i + 1:close_i])
        return line.render({open_i: "(!(" + inner + "))", **{k: "" for k in range(open_i + 1, close_i + 1)}})
    for i, t in line.open_tokens():
        if t.text == "?":
            operand = operand_before(line, i)
            if operand is not None:
                return line.render({operand: "!" + tokens[operand].text})
    for i, t in line.open_tokens():
        if t.text == "!":
            return line.render({i: ""})
    return None


def matching_open(tokens, close):
    """Index of the "(" that the ")" at index close matches, or None."""
    level = 0
    for k in range(close, -1, -1):
        if tokens[k].text == ")":
            level += 1
        elif tokens[k].text == "(":
            level -= 1
            if level == 0:
                return k
    return None


def operand_before(line, i):
    """Index of the first token of the operand that ends just before token i."""
    tokens = line.tokens
    k = i - 1
    while k >= 0 and tokens[k].kind == "space":
        k -= 1
    if k < 0:
        return None
    if tokens[k].text == ")":
        return matching_open(tokens, k)
    if tokens[k].kind in ("ident", "num"):
        return k
    return None


def operand_after(line, i):
    """Last token index of the operand that starts after token i."""
    tokens = line.tokens
    k = i + 1
    while k < len(tokens) and tokens[k].kind == "space":
        k += 1
    while k < len(tokens) and tokens[k].text in ("!", "~", "-"):
        k += 1
    if k >= len(tokens):
        return None
    t = tokens[k]
    if t.text in ("(", "{"):
        end = matching(tokens, k, t.text, ")" if t.text == "(" else "}")
        if end is None:
            return None
        k = end
    elif t.kind in ("ident", "num"):
        pass
    else:
        return None
    # selects, fields, calls and casts that follow
    while True:
        j = k + 1
        if j < len(tokens) and tokens[j].text == "[":
            end = matching(tokens, j, "[", "]")
            if end is None:
                return None
            k = end
        elif j + 1 < len(tokens) and tokens[j].text in (".", "::") and tokens[j + 1].kind == "ident":
            k = j + 1
        elif j < len(tokens) and tokens[j].text == "(" and tokens[k].kind == "ident":
            end = matching(tokens, j, "(", ")")
            if end is None:
                return None
            k = end
        elif j + 1 < len(tokens) and tokens[j].text == "'" and tokens[j + 1].text == "(":
            end = matching(tokens, j + 1, "(", ")")
            if end is None:
                return None
            k = end
        else:
            return k


def constant_value(text):
    """Width (or None) and value of a literal, or None for a fill literal."""
    text = text.replace("_", "").replace(" ", "")
    match = re.fullmatch(r"(\d*)'[sS]?([bBoOdDhH])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()]
        width = int(match.group(1)) if match.group(1) else None
        return width, int(match.group(3), base), match.group(2).lower()
    if re.fullmatch(r"\d+", text):
        return None, int(text), None
    return None


def format_constant(width, value, base, original):
    if base is None:
        return str(value)
    digits = {"b": "b", "o": "o", "d": "d", "h": "x"}[base]
    body = format(value, digits)
    prefix = original.split("'")[0].strip()
    signed = "s" if re.search(r"'[sS]", original) else ""
    return f"{prefix}'{signed}{base}{body}"


def op_const(line):
    for i, t in line.open_tokens():
        if t.kind != "num":
            continue
        prev = line.prev_sig(i)
        if prev is not None and prev.text == "#":
            continue
        if t.text == "'0":
            return line.render({i: "1"})
        if t.text == "'1":
            continue
        parsed = constant_value(t.text)
        if parsed is None:
            continue
        width, value, base = parsed
        new = value + 1
        if width is not None and new >= (1 << width):
            new = value - 1
        return line.render({i: format_constant(width, new, base, t.text)})
    return None


def op_reset(line):
    if line.assign_op is None or line.tokens[line.assign_op].text != "<=" or line.rhs is None:
        return None
    if line.rhs[0] != line.rhs[1]:
        return None
    i = line.rhs[0]
    text = line.tokens[i].text
    if text == "'0":
        return line.render({i: "'1"})
    if text == "'1":
        return line.render({i: "'0"})
    parsed = constant_value(text)
    if parsed is None:
        return None
    width, value, base = parsed
    if width == 1:
        return line.render({i: format_constant(1, 1 - value, base, text)})
    return line.render({i: "'1" if value == 0 else "'0"})


def op_bitsel(line):
    tokens = line.tokens
    for i, t in line.open_tokens(in_brackets=True):
        if t.text != "[" or t.frozen:
            continue
        close = matching(tokens, i, "[", "]")
        if close is None:
            return None
        inner = tokens[i + 1:close]
        split = None
        for k, s in enumerate(inner):
            if s.text in (":", "+:", "-:") and s.bracket == t.bracket:
                split = k
                break
        high = join(inner if split is None else inner[:split]).strip()
        low = None if split is None else join(inner[split + 1:]).strip()
        if not high:
            continue
        sep = "" if split is None else inner[split].text
        if split is not None and sep == ":" and low not in ("0", None):
            new = f"[{less_one(high)}:{less_one(low)}]"
        elif split is None and high == "0":
            new = "[1]"
        else:
            new = f"[{less_one(high)}" + ("" if split is None else f"{sep}{low}") + "]"
        return line.render({i: new, **{k: "" for k in range(i + 1, close + 1)}})
    return None


def less_one(expr):
    match = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", expr)
    if match:
        return f"{match.group(1)}-{int(match.group(2)) + 1}"
    if re.fullmatch(r"\d+", expr):
        return str(int(expr) - 1) if int(expr) > 0 else "1"
    return f"{expr}-1" if re.fullmatch(r"[\w.]+", expr) else f"({expr})-1"


def op_drop(line):
    for i, t in line.open_tokens():
        if t.text in DROP_OPS and i != line.assign_op and line.is_binary(i):
            end = operand_after(line, i)
            if end is None:
                continue
            start = i
            while start > 0 and line.tokens[start - 1].kind == "space":
                start -= 1
            return line.render({k: "" for k in range(start, end + 1)})
    if line.rhs is not None and line.assign_op is not None:
        first, last = line.rhs
        text = join(line.tokens[first:last + 1]).strip()
        if constant_value(text) is not None or text in ("'0", "'1"):
            return None
        return line.render({first: "'0", **{k: "" for k in range(first + 1, last + 1)}})
    return None


OPERATORS = {
    "rel": lambda line: op_swap(line, "rel"),
    "eq": lambda line: op_swap(line, "eq"),
    "logic": lambda line: op_swap(line, "logic"),
    "arith": lambda line: op_swap(line, "arith"),
    "invert": op_invert,
    "reset": op_reset,
    "const": op_const,
    "bitsel": op_bitsel,
    "drop": op_drop,
}


# CLASSIFICATION
def classify(line):
    if line.cond is not None:
        return "control"
    for i, t in line.open_tokens(in_brackets=False):
        if i == line.assign_op:
            continue
        if t.text in ("==", "!=", "<", ">", "<=", ">=", "&&", "||", "!", "?", "==="):
            return "control"
    rhs = line.rhs_text()
    if rhs and (constant_value(rhs) is not None or rhs in ("'0", "'1")):
        return "control"
    name = re.split(r"[\[.]", line.lhs_text() or "")[0]
    if name and CONTROL_NAME_RE.search(name.lower()):
        return "control"
    return "datapath"


def fault(line, kind, enums=()):
    """First operator of the class list that changes the line."""
    target = re.split(r"[\[.]", line.lhs_text() or "")[0]
    rhs = line.rhs_text()
    for name in CONTROL_OPS if kind == "control" else DATAPATH_OPS:
        # an enum takes no plain number, and a named constant is not a term to drop
        if name in ("drop", "reset", "const") and target in enums:
            continue
        if name == "drop" and re.fullmatch(r"[A-Z][A-Z0-9_]*", rhs):
            continue
        new = OPERATORS[name](line)
        if new is not None and new != line.render({}):
            return name, new
    return None, None


# CANDIDATE LINES
def split_comment(text):
    at = text.find("//")
    if at < 0:
        return text, ""
    return text[:at], text[at:]


def candidates(path, text):
    """Yield (line number, stripped text, class, operator, new stripped text)."""
    lines = text.split("\n")
    enums = set(re.findall(r"^\s*\w+_e\s+(\w+)\s*;", text, re.MULTILINE))
    in_header = False
    skip_until_semicolon = False
    skip_until_close = False
    ifdef_stack = []
    for number, raw in enumerate(lines, 1):
        code, comment = split_comment(raw)
        stripped = code.strip()
        directive = re.match(r"`(ifndef|ifdef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                ifdef_stack.append(macro == "SYNTHESIS")
            elif word == "endif" and ifdef_stack:
                ifdef_stack.pop()
            elif word in ("else", "elsif") and ifdef_stack:
                ifdef_stack[-1] = False
            continue
        if any(ifdef_stack):
            continue
        if comment.strip() == "// ASSERTIONS":
            break
        if not stripped or stripped.startswith("`"):
            continue
        if stripped.startswith("module"):
            in_header = True
        if in_header:
            if stripped.endswith(");") or stripped == ");":
                in_header = False
            continue
        if skip_until_semicolon:
            if stripped.endswith(";"):
                skip_until_semicolon = False
            continue
        if skip_until_close:
            if stripped in (");", ")"):
                skip_until_close = False
            continue
        first_word = re.match(r"[\w$`]*", stripped).group()
        excluded = bool(EXCLUDED_STARTS.match(stripped)) and first_word not in ("end", "begin")
        if first_word in ("end", "begin") and not re.search(r"\bif\s*\(", stripped):
            excluded = True
        if re.match(r"^\w+\s*:\s*(assert|assume|cover)\b", stripped) or re.match(r"^\w+\s*:$", stripped):
            skip_until_semicolon = not stripped.endswith(";")
            continue
        if re.match(r"^(typedef|localparam|parameter|function|task)\b", stripped) and not stripped.endswith(";"):
            if first_word == "typedef" or first_word in ("localparam", "parameter"):
                skip_until_semicolon = True
            continue
        if stripped.startswith(".") or re.match(r"^\)\s*\w+\s*\($", stripped):
            continue
        if re.match(r"^\w+\s*#\s*\($", stripped) or re.match(r"^\w+\s+\w+\s*\($", stripped):
            skip_until_close = True
            continue
        if excluded:
            continue
        if first_word not in STATEMENT_KEYWORDS and DECLARATION_RE.match(stripped):
            if not stripped.endswith(";") and not stripped.endswith(","):
                skip_until_semicolon = True
            continue
        if "\t" in raw:
            continue
        # the reset condition is left alone, its values are flipped instead
        if re.fullmatch(r"(end\s+else\s+)?if\s*\(\s*!i_rst_n\s*\)\s*begin", stripped):
            continue
        line = Line(code)
        kind = classify(line)
        name, new_code = fault(line, kind, enums)
        if name is None:
            continue
        indent = len(code) - len(code.lstrip())
        new_text = (new_code[indent:].rstrip() + (" " + comment.strip() if comment else "")).strip()
        yield number, raw.strip(), kind, name, new_text


def apply(text, number, old, new):
    """Return the file text with line number replaced, or None if the line is not the old one."""
    lines = text.split("\n")
    if number < 1 or number > len(lines) or lines[number - 1].strip() != old:
        return None
    raw = lines[number - 1]
    indent = raw[:len(raw) - len(raw.lstrip())]
    lines[number - 1] = indent + new
    return "\n".join(lines)
