"""Mutant schemata: every row's line rewritten to pick its new or old text at run time."""
import re

import faults

PACKAGE = "tvr_mutant_pkg"
PACKAGE_FILE = "rtl/tvr_mutant_pkg.sv"
PLUSARG = "MUTANT"

PACKAGE_TEXT = f"""// Row of the mutation table picked by +{PLUSARG}=M<n>, or 0 for none.
package {PACKAGE};
  function automatic int from_plusarg();
    int row;
    row = 0;
    if (!$value$plusargs("{PLUSARG}=M%d", row)) row = 0;
    return row;
  endfunction

  int row = from_plusarg();
endpackage
"""


def row_number(row_id):
    return int(row_id[1:])


def select(row_id):
    return f"{PACKAGE}::row == {row_number(row_id)}"


def significant(tokens):
    return [t for t in tokens if t.kind != "space"]


def texts(code):
    return [t.text for t in faults.tokenize(code) if t.kind != "space"]


def normal(code):
    return " ".join(texts(code))


def close_of(tokens, start):
    """Index of the bracket that closes the one at start (significant tokens)."""
    pairs = {"(": ")", "[": "]", "{": "}", "begin": "end"}
    open_text = tokens[start]
    level = 0
    for i in range(start, len(tokens)):
        if tokens[i] == open_text:
            level += 1
        elif tokens[i] == pairs[open_text]:
            level -= 1
            if level == 0:
                return i
    return None


# REWRITE
def rewrite(old, new, row_id):
    """Return (line, form) for old and new code (no comment, no indent), or (None, reason)."""
    sel = select(row_id)
    old_line, new_line = faults.Line(old), faults.Line(new)
    old_t, new_t = texts(old), texts(new)
    if old_t == new_t:
        return None, "old and new text are the same code"
    head = 0
    while head < min(len(old_t), len(new_t)) and old_t[head] == new_t[head]:
        head += 1
    tail = 0
    while (tail < min(len(old_t), len(new_t)) - head
           and old_t[len(old_t) - 1 - tail] == new_t[len(new_t) - 1 - tail]):
        tail += 1

    # if condition
    if old_line.cond is not None and new_line.cond is not None:
        oo, oc = old_line.cond
        no, nc = new_line.cond
        before_old = faults.join(old_line.tokens[:oo + 1])
        before_new = faults.join(new_line.tokens[:no + 1])
        after_old = faults.join(old_line.tokens[oc:])
        after_new = faults.join(new_line.tokens[nc:])
        if normal(before_old) == normal(before_new) and normal(after_old) == normal(after_new):
            inner_old = faults.join(old_line.tokens[oo + 1:oc]).strip()
            inner_new = faults.join(new_line.tokens[no + 1:nc]).strip()
            return (before_old + f"(({sel}) ? ({inner_new}) : ({inner_old}))" + after_old,
                    "condition")

    words = set(old_t) | set(new_t)
    whole = (old_t[-1] == ";" and new_t[-1] == ";" and balanced(old_t) and balanced(new_t)
             and not words & {"begin", "end", "else", "if", "case", "for", "fork", "assert"})

    # continuous assignment
    if whole and old_t[0] == "assign" and new_t[0] == "assign":
        if old_line.lhs is not None and old_line.lhs_text() == new_line.lhs_text():
            lhs = old_line.lhs_text()
            rhs_old, rhs_new = old_line.rhs_text(), new_line.rhs_text()
            if rhs_old and rhs_new:
                return (f"assign {lhs} = (({sel}) ? (type({lhs})'({rhs_new})) : "
                        f"(type({lhs})'({rhs_old})));", "assign")

    # procedural statement
    if whole and old_t[0] != "assign" and new_t[0] != "assign":
        starts_ok = (old_t[0] == "return" and new_t[0] == "return") or (
            old_line.lhs is not None and new_line.lhs is not None
            and faults.significant(old_line.tokens)[0] == old_line.lhs[0]
            and faults.significant(new_line.tokens)[0] == new_line.lhs[0])
        if starts_ok:
            return f"if ({sel}) begin {new.strip()} end else begin {old.strip()} end", "statement"

    # one literal
    if head + tail + 1 == len(old_t) and head + tail + 1 == len(new_t):
        a, b = old_t[head], new_t[head]
        if same_literal_type(a, b):
            old_tokens = faults.tokenize(old)
            index = [i for i, t in enumerate(old_tokens) if t.kind != "space"][head]
            line = "".join(f"(({sel}) ? ({b}) : ({a}))" if i == index else t.text
                           for i, t in enumerate(old_tokens))
            return line, "literal"
    return None, "no form takes a run-time selection"


def balanced(tokens):
    depth = 0
    for t in tokens:
        if t in ("(", "[", "{"):
            depth += 1
        elif t in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def literal_type(text):
    """(width, signed, based) of a number token, or None for anything else."""
    text = text.replace(" ", "").replace("_", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])[0-9a-fA-F]+", text)
    if match:
        if not match.group(1):
            return None
        return int(match.group(1)), bool(match.group(2)), True
    if re.fullmatch(r"\d+", text):
        return 32, True, False
    return None


def same_literal_type(a, b):
    """Both sides of a ternary keep the width and sign each literal had on its own."""
    ta, tb = literal_type(a), literal_type(b)
    return ta is not None and ta == tb


# RESOLVE
def resolve(line, row_id, pick):
    """The code with every selection of row_id replaced by its new (pick) or old branch."""
    tokens = texts(line)
    sel = texts(select(row_id))
    out = []
    i = 0
    while i < len(tokens):
        # if (SEL) begin A end else begin B end
        if tokens[i:i + 2 + len(sel)] == ["if", "("] + sel and i + 2 + len(sel) < len(tokens):
            j = i + 2 + len(sel)
            if tokens[j:j + 2] == [")", "begin"]:
                a_end = close_of(tokens, j + 1)
                if a_end is not None and tokens[a_end + 1:a_end + 3] == ["else", "begin"]:
                    b_end = close_of(tokens, a_end + 2)
                    if b_end is not None:
                        a = tokens[j + 2:a_end]
                        b = tokens[a_end + 3:b_end]
                        out.extend(a if pick else b)
                        i = b_end + 1
                        continue
        # ((SEL) ? (A) : (B))
        if tokens[i:i + 2] == ["(", "("] and tokens[i + 2:i + 2 + len(sel)] == sel:
            j = i + 2 + len(sel)
            if tokens[j:j + 3] == [")", "?", "("]:
                a_end = close_of(tokens, j + 2)
                if a_end is not None and tokens[a_end + 1:a_end + 3] == [":", "("]:
                    b_end = close_of(tokens, a_end + 2)
                    if b_end is not None and b_end + 1 < len(tokens) and tokens[b_end + 1] == ")":
                        branch = tokens[j + 3:a_end] if pick else tokens[a_end + 3:b_end]
                        out.extend(uncast(branch))
                        i = b_end + 2
                        continue
        out.append(tokens[i])
        i += 1
    return " ".join(out)


def uncast(tokens):
    """type(L)'(X) back to X."""
    if tokens[:2] == ["type", "("]:
        end = close_of(tokens, 1)
        if end is not None and tokens[end + 1:end + 3] == ["'", "("] and tokens[-1] == ")":
            if close_of(tokens, end + 2) == len(tokens) - 1:
                return tokens[end + 3:-1]
    return tokens


# FILES
def build_files(files, rows):
    """Rewrite the rows' lines in files ({path: text}); returns (new files, placed, fallback).

    placed maps a row id to (path, line number, form); fallback maps a row id to a reason.
    """
    texts_by_path = {path: text.split("\n") for path, text in files.items()}
    placed, fallback, used = {}, {}, set()
    for row in rows:
        path = row["file"]
        if path not in texts_by_path:
            fallback[row["id"]] = f"{path} is gone"
            continue
        lines = texts_by_path[path]
        number = locate(lines, int(row["line"]), row["old"])
        if number is None:
            fallback[row["id"]] = "line not found"
            continue
        if (path, number) in used:
            fallback[row["id"]] = f"line {number} already carries another row"
            continue
        raw = lines[number - 1]
        indent = raw[:len(raw) - len(raw.lstrip())]
        old_code, old_comment = faults.split_comment(raw.strip())
        new_code, new_comment = faults.split_comment(row["new"])
        line, form = rewrite(old_code.strip(), new_code.strip(), row["id"])
        if line is None:
            fallback[row["id"]] = form
            continue
        comment = old_comment.strip()
        lines[number - 1] = indent + line + (" " + comment if comment else "")
        used.add((path, number))
        placed[row["id"]] = (path, number, form)
    return {path: "\n".join(lines) for path, lines in texts_by_path.items()}, placed, fallback


def locate(lines, number, old):
    if 1 <= number <= len(lines) and lines[number - 1].strip() == old:
        return number
    found = [n for n, line in enumerate(lines, 1) if line.strip() == old]
    return found[0] if len(found) == 1 else None


def check(files, rewritten, rows, placed):
    """Problems found when every selection is resolved back to old and new text."""
    problems = []
    by_path = {}
    for row in rows:
        if row["id"] in placed:
            by_path.setdefault(placed[row["id"]][0], []).append(row)
    for path, text in files.items():
        original = text.split("\n")
        changed = rewritten[path].split("\n")
        if len(original) != len(changed):
            problems.append(f"{path}: line count changed")
            continue
        mine = {placed[r["id"]][1]: r for r in by_path.get(path, [])}
        for number, (before, after) in enumerate(zip(original, changed), 1):
            if number not in mine:
                if before != after:
                    problems.append(f"{path}:{number}: changed without a row")
                continue
            row = mine[number]
            code = faults.split_comment(after)[0]
            old_code = faults.split_comment(before.strip())[0]
            new_code = faults.split_comment(row["new"])[0]
            for pick, want, name in ((1, new_code, "new"), (0, old_code, "old")):
                if resolve(code, row["id"], pick) != normal(want):
                    problems.append(f"{row['id']}: selection {pick} does not give the {name} text")
            picked = re.findall(PACKAGE + r"\s*::\s*row\s*==\s*(\d+)", code)
            if picked != [str(row_number(row["id"]))]:
                problems.append(f"{row['id']}: line selects rows {', '.join(picked)}")
    return problems
