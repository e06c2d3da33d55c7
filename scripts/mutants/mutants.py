#!/usr/bin/env python3
"""Mutant candidate lines, fault operators and the mutant table (see draw.sh and run.sh)."""

import argparse
import csv
import hashlib
import os
import re
import sys

UNITS = "prs hcl flw mem tro pbf anc ver rul vdt hif csr".split()

TABLE_COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "operator"]

# Name words that mark a control signal
CONTROL_WORDS = set(
    """valid ready state count cnt counter ptr pointer full empty busy done grant gnt fire
    stall credit credits req request ack advance hold pend pending start head tail
    idle running run enable en we push pop take issue flush phase wait block room lock level
    init sel select prod cons inflight""".split()
)

DECL_KEYWORDS = set(
    """module function task input output inout reg integer genvar localparam parameter real
    time defparam""".split()
)
SKIP_KEYWORDS = set(
    """end else begin endcase endfunction endtask endgenerate endmodule generate always initial
    default forever""".split()
)

TOKEN_RE = re.compile(
    r"""(?P<ws>\s+)
    |(?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)
    |(?P<id>[A-Za-z_$][A-Za-z0-9_$]*|`[A-Za-z_]\w*)
    |(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|.)""",
    re.X,
)

OPEN = "([{"
CLOSE = ")]}"


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.square = 0
        self.span = None
        self.repl = False


def tokenize(text):
    tokens = []
    square = 0
    for m in TOKEN_RE.finditer(text):
        if m.lastgroup == "ws":
            continue
        tok = Token(m.lastgroup, m.group(), m.start(), m.end())
        if tok.text == "]":
            square -= 1
        tok.square = square
        if tok.text == "[":
            square += 1
        tokens.append(tok)

    # Replication counts stay as they are, so a fault never changes a width
    for k, tok in enumerate(tokens):
        if tok.kind == "num" and k + 1 < len(tokens) and tokens[k + 1].text == "{":
            tok.repl = True
        if tok.text == ")":
            depth = 0
            for j in range(k, -1, -1):
                depth += tokens[j].text == ")"
                depth -= tokens[j].text == "("
                if depth == 0:
                    break
            if depth == 0 and k + 1 < len(tokens) and tokens[k + 1].text == "{":
                for t in tokens[j : k + 1]:
                    t.repl = True
    return tokens


def strip_comments(lines):
    """Blank out comments and strings, keeping every column in place."""
    out = []
    in_block = False
    for line in lines:
        chars = list(line)
        i = 0
        in_string = False
        while i < len(chars):
            two = line[i : i + 2]
            if in_block:
                if two == "*/":
                    chars[i] = chars[i + 1] = " "
                    in_block = False
                    i += 2
                    continue
                chars[i] = " "
            elif in_string:
                if line[i] == '"':
                    in_string = False
                chars[i] = " "
            elif two == "//":
                for k in range(i, len(chars)):
                    chars[k] = " "
                break
            elif two == "/*":
                chars[i] = chars[i + 1] = " "
                in_block = True
                i += 2
                continue
            elif line[i] == '"':
                in_string = True
                chars[i] = " "
            i += 1
        out.append("".join(chars))
    return out


class LineInfo:
    def __init__(self, number, raw, code):
        self.number = number
        self.raw = raw
        self.code = code
        self.tokens = tokenize(code)
        self.spans = []  # (first token, last token + 1, role)
        self.lhs = []
        self.whole_rhs = None  # (first, last + 1) of a right-hand side that ends on this line
        self.if_cond = None  # (first, last + 1) of an if condition opened and closed on this line

    def add_span(self, first, last, role):
        if last > first:
            self.spans.append((first, last, role))
            for t in self.tokens[first:last]:
                t.span = role


def find_depth0(tokens, start, texts, stop_at_assign=False):
    depth = 0
    for k in range(start, len(tokens)):
        t = tokens[k].text
        if t in OPEN:
            depth += 1
        elif t in CLOSE:
            depth -= 1
        elif depth == 0 and t in texts:
            return k
        if stop_at_assign and depth == 0 and t in ("=", "<=", "?"):
            return None
    return None


class Analyser:
    """Line-by-line statement tracker for the house RTL style."""

    def __init__(self):
        self.cont = None
        self.case_depth = 0

    def line(self, info):
        toks = info.tokens
        i = 0
        if self.cont is not None:
            i = self.continue_statement(info, 0)
        while i < len(toks) and self.cont is None:
            i = self.start_statement(info, i)

    # Statement that began on an earlier line (or earlier on this one)
    def continue_statement(self, info, i):
        toks = info.tokens
        cont = self.cont
        kind = cont["kind"]
        first = i
        k = i
        while k < len(toks):
            t = toks[k].text
            if t in OPEN:
                cont["depth"] += 1
            elif t in CLOSE:
                cont["depth"] -= 1
                if kind in ("cond", "loop") and cont["depth"] == 0:
                    if kind == "cond":
                        info.add_span(first, k, cont["role"])
                        if cont.get("line") == info.number and cont.get("if"):
                            info.if_cond = (first, k)
                        if cont.get("lhs"):
                            info.lhs.append(cont["lhs"])
                    self.cont = None
                    return k + 1
            elif t == ";" and cont["depth"] == 0 and kind not in ("cond", "loop"):
                if kind == "expr":
                    info.add_span(first, k, "expr")
                    info.lhs.append(cont["lhs"])
                    if cont.get("line") == info.number:
                        info.whole_rhs = (first, k)
                self.cont = None
                return k + 1
            k += 1
        if kind in ("expr", "cond"):
            info.add_span(first, len(toks), cont.get("role", "expr"))
            if cont.get("lhs"):
                info.lhs.append(cont["lhs"])
        return len(toks)

    def begin(self, info, kind, i, depth=0, **extra):
        self.cont = dict(kind=kind, depth=depth, line=info.number, **extra)
        return self.continue_statement(info, i)

    def start_statement(self, info, i):
        toks = info.tokens
        t = toks[i]
        word = t.text
        nxt = toks[i + 1].text if i + 1 < len(toks) else ""

        if word == "endcase":
            self.case_depth -= 1
            return i + 1
        if word == "begin" and nxt == ":":
            return i + 3
        if word == "always":
            k = i + 1
            if k < len(toks) and toks[k].text == "@":
                k += 1
                if k < len(toks) and toks[k].text == "*":
                    return k + 1
                return self.begin(info, "loop", k)
            return k
        if word == "default":
            return i + 2 if nxt == ":" else i + 1
        if word in SKIP_KEYWORDS:
            return i + 1
        if word in DECL_KEYWORDS or word.startswith("`"):
            return self.begin(info, "skip", i + 1)
        if word == "wire":
            eq = find_depth0(toks, i, ("=",))
            if eq is None:
                return self.begin(info, "skip", i + 1)
            return self.begin(info, "expr", eq + 1, lhs=toks[eq - 1].text)
        if word == "assign":
            eq = find_depth0(toks, i, ("=",))
            if eq is None:
                return len(toks)
            return self.begin(info, "expr", eq + 1, lhs=nxt)
        if word == "if" and nxt == "(":
            return self.begin(info, "cond", i + 2, depth=1, role="cond", **{"if": True})
        if word in ("case", "casez", "casex") and nxt == "(":
            self.case_depth += 1
            return self.begin(info, "cond", i + 2, depth=1, role="cond")
        if word in ("for", "while", "repeat") and nxt == "(":
            return self.begin(info, "loop", i + 1)

        # Case item: a label list ending in a colon before any assignment
        if self.case_depth > 0:
            colon = find_depth0(toks, i, (":",), stop_at_assign=True)
            if colon is not None:
                info.add_span(i, colon, "label")
                return colon + 1

        # Instance: module name, then parameters or an instance name and a port list
        if t.kind == "id" and (nxt == "#" or (i + 2 < len(toks) and toks[i + 1].kind == "id"
                                              and toks[i + 2].text == "(")):
            return self.begin(info, "skip", i + 1)

        # Procedural assignment
        if t.kind == "id" or word == "{":
            eq = find_depth0(toks, i, ("=", "<="))
            if eq is not None:
                lhs = word if t.kind == "id" else next((x.text for x in toks[i:eq] if x.kind == "id"), "")
                return self.begin(info, "expr", eq + 1, lhs=lhs)
        return len(toks)


def is_control_name(name):
    return any(word in CONTROL_WORDS for word in name.lower().split("_"))


def analyse_file(path):
    with open(path) as f:
        raw = f.read().split("\n")
    code = strip_comments(raw)
    analyser = Analyser()
    infos = []
    for n, (r, c) in enumerate(zip(raw, code), 1):
        info = LineInfo(n, r, c)
        analyser.line(info)
        infos.append(info)
    return infos


def filter_spans(info):
    """Drop reset and elaboration-time conditions; keep the rest."""
    if any(t.text == "rst_n" for t in info.tokens):
        return False
    kept = []
    for first, last, role in info.spans:
        ids = [t.text for t in info.tokens[first:last] if t.kind == "id" and not t.text.startswith("$")]
        if role == "cond" and ids and all(x == x.upper() for x in ids):
            for t in info.tokens[first:last]:
                t.span = None
            continue
        kept.append((first, last, role))
    info.spans = kept
    return bool(kept)


def classify(info):
    if any(role in ("cond", "label") for _, _, role in info.spans):
        return "control"
    if any(is_control_name(name) for name in info.lhs):
        return "control"
    return "data"


# ---------------------------------------------------------------------------
# Fault operators


def span_tokens(info):
    return [k for k, t in enumerate(info.tokens) if t.span is not None]


def replace(info, first, last, new):
    """Replace tokens first..last-1 of the line by new text."""
    toks = info.tokens
    return info.raw[: toks[first].start] + new + info.raw[toks[last - 1].end :]


def swap_pair(info, table):
    for k in span_tokens(info):
        t = info.tokens[k]
        if t.text in table:
            return replace(info, k, k + 1, table[t.text])
    return None


def op_eq_ne(info):
    return swap_pair(info, {"==": "!=", "!=": "=="})


def op_and_or(info):
    return swap_pair(info, {"&&": "||", "||": "&&"})


def op_lt_le(info):
    return swap_pair(info, {"<": "<=", "<=": "<"})


def op_gt_ge(info):
    return swap_pair(info, {">": ">=", ">=": ">"})


def op_add_sub(info):
    toks = info.tokens
    for k in span_tokens(info):
        t = toks[k]
        if t.text in "+-" and t.kind == "op" and t.square == 0 and not t.repl and k > 0:
            before = toks[k - 1]
            if before.span is not None and (before.kind in ("id", "num") or before.text in CLOSE):
                return replace(info, k, k + 1, "-" if t.text == "+" else "+")
    return None


def wrap(info, first, last, prefix):
    toks = info.tokens
    inner = info.raw[toks[first].start : toks[last - 1].end]
    return replace(info, first, last, prefix + "(" + inner + ")")


def top_level_ops(info, first, last):
    depth = 0
    found = set()
    for t in info.tokens[first:last]:
        if t.text in OPEN:
            depth += 1
        elif t.text in CLOSE:
            depth -= 1
        elif depth == 0:
            found.add(t.text)
    return found


def op_not_cond(info):
    if info.if_cond:
        return wrap(info, info.if_cond[0], info.if_cond[1], "!")
    if info.whole_rhs:
        first, last = info.whole_rhs
        ops = top_level_ops(info, first, last)
        if ops & {"&&", "||", "==", "!=", "<", "<=", ">", ">="} and not ops & {"?", ","}:
            return wrap(info, first, last, "!")
    return None


def op_const_bit(info):
    for k in span_tokens(info):
        m = re.fullmatch(r"1'([bd])([01])", info.tokens[k].text)
        if m:
            return replace(info, k, k + 1, "1'%s%d" % (m.group(1), 1 - int(m.group(2))))
    return None


def op_drop_term(info):
    toks = info.tokens
    for k in span_tokens(info):
        op = toks[k].text
        if op not in ("&&", "||"):
            continue
        stops = {"||", "?", ":", ";", ","} | ({"&&"} if op == "&&" else set())
        depth = 0
        end = None
        for j in range(k + 1, len(toks)):
            t = toks[j].text
            if t in OPEN:
                depth += 1
            elif t in CLOSE:
                depth -= 1
                if depth < 0:
                    end = j
                    break
            elif depth == 0 and t in stops:
                end = j
                break
        else:
            if depth == 0:
                end = len(toks)
        if end is None or end == k + 1 or any(toks[j].span is None for j in range(k, end)):
            continue
        cut_from = toks[k - 1].end if k > 0 else toks[k].start
        return info.raw[:cut_from] + info.raw[toks[end - 1].end :]
    return None


def bump_number(text):
    m = re.fullmatch(r"(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if m:
        width = int(m.group(1))
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[m.group(3).lower()]
        value = int(m.group(4).replace("_", ""), base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[base].format(value)
        return "%s'%s%s%s" % (m.group(1), m.group(2), m.group(3), digits)
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def op_const_inc(info):
    toks = info.tokens
    for k in span_tokens(info):
        t = toks[k]
        if t.kind != "num" or t.square != 0 or t.repl or re.match(r"1'", t.text):
            continue
        new = bump_number(t.text)
        if new:
            return replace(info, k, k + 1, new)
    return None


def op_bit_index(info):
    toks = info.tokens
    for k in span_tokens(info):
        if toks[k].text != "[" or k + 2 >= len(toks) or toks[k + 2].text != "]":
            continue
        index = toks[k + 1]
        if index.kind == "num" and re.fullmatch(r"\d+", index.text):
            return replace(info, k + 1, k + 2, str(int(index.text) ^ 1))
        if index.kind == "id" and index.text == index.text.upper():
            return replace(info, k + 1, k + 2, index.text + " ^ 1")
    return None


def op_bitwise(info):
    return swap_pair(info, {"&": "|", "|": "&", "^": "|"})


def op_invert_data(info):
    if info.whole_rhs:
        return wrap(info, info.whole_rhs[0], info.whole_rhs[1], "~")
    return None


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("and_or", op_and_or),
    ("lt_le", op_lt_le),
    ("gt_ge", op_gt_ge),
    ("add_sub", op_add_sub),
    ("not_cond", op_not_cond),
    ("const_bit", op_const_bit),
    ("drop_term", op_drop_term),
    ("const_inc", op_const_inc),
    ("bit_index", op_bit_index),
    ("bitwise", op_bitwise),
]


def pick_fault(info, row_id):
    """First operator that applies, from a start that rotates with the row id.

    A plain copy has none of them, so the inverted value is the fallback and
    stays outside the rotation."""
    start = (row_id - 1) % len(OPERATORS)
    order = [OPERATORS[(start + n) % len(OPERATORS)] for n in range(len(OPERATORS))]
    for name, func in order + [("invert_data", op_invert_data)]:
        new = func(info)
        if new is not None and new != info.raw:
            return name, new
    return None, None


# ---------------------------------------------------------------------------
# Candidates


def unit_files(root, unit):
    """RTL files of the unit's own folder that its file list compiles."""
    flist = os.path.join(root, "rtl", unit, unit + ".f")
    files = []
    with open(flist) as f:
        for line in f:
            path = line.strip()
            if path.startswith("rtl/%s/" % unit) and path.endswith(".v"):
                files.append(path)
    return files


def candidates(root, units):
    rows = []
    for unit in units:
        for path in unit_files(root, unit):
            for info in analyse_file(os.path.join(root, path)):
                if not info.spans or "\t" in info.raw or not filter_spans(info):
                    continue
                if pick_fault(info, 1)[0] is None:
                    continue
                rows.append((unit, path, info.number, classify(info), info.raw))
    return rows


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def cmd_candidates(args):
    taken = {(r["file"], r["line"], r["old"]) for r in read_table(args.exclude)} if args.exclude else set()
    out = csv.writer(sys.stdout, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar=None, lineterminator="\n")
    for unit, path, number, cls, text in candidates(args.root, args.units):
        if (path, str(number), text) not in taken:
            out.writerow((unit, path, number, cls, text))


def cmd_stream(args):
    """Fixed byte stream from a seed, for shuf --random-source."""
    out = sys.stdout.buffer
    for counter in range(args.bytes // 32 + 1):
        out.write(hashlib.sha256(("%s/%d" % (args.seed, counter)).encode()).digest())


def largest_remainder(total, weights, caps):
    alloc = {u: 0 for u in weights}
    for _ in range(total):
        free = [u for u in weights if alloc[u] < caps[u]]
        if not free:
            break
        weight_sum = sum(weights[u] for u in free) or 1
        # Unit furthest below its proportional share, ties to list order
        best = max(free, key=lambda u: (weights[u] / weight_sum * total - alloc[u], -list(weights).index(u)))
        alloc[best] += 1
    return alloc


def cmd_quota(args):
    counts = {u: {"control": 0, "data": 0} for u in args.units}
    with open(args.candidates) as f:
        for line in f:
            fields = line.rstrip("\n").split("\t")
            if fields[0] in counts:
                counts[fields[0]][fields[3]] += 1
    avail = {u: counts[u]["control"] + counts[u]["data"] for u in args.units}

    # Lines per unit: the minimum first, the rest in proportion to the candidates
    base = {u: min(args.min, avail[u]) for u in args.units}
    rest = args.count - sum(base.values())
    if rest < 0:
        sys.exit("quota: %d lines cannot give %d to each of %d units" % (args.count, args.min, len(args.units)))
    extra = largest_remainder(rest, avail, {u: avail[u] - base[u] for u in args.units})
    total = {u: base[u] + extra[u] for u in args.units}
    if sum(total.values()) < args.count:
        sys.exit("quota: only %d candidate lines for %d mutants" % (sum(total.values()), args.count))

    # Control and data split, odd shares alternating, then moved where lines run short
    want_control = (args.count + 1) // 2
    control = {}
    odd = 0
    for u in args.units:
        control[u] = total[u] // 2
        if total[u] % 2:
            control[u] += 1 - odd
            odd ^= 1
    for u in args.units:
        control[u] = min(control[u], counts[u]["control"])
        control[u] = max(control[u], total[u] - counts[u]["data"])
    for _ in range(args.count):
        diff = sum(control.values()) - want_control
        if diff == 0:
            break
        for u in args.units:
            if diff > 0 and control[u] > 0 and total[u] - control[u] < counts[u]["data"]:
                control[u] -= 1
                break
            if diff < 0 and control[u] < min(total[u], counts[u]["control"]):
                control[u] += 1
                break
        else:
            sys.exit("quota: cannot reach %d control lines" % want_control)
    for u in args.units:
        print("%s\tcontrol\t%d" % (u, control[u]))
        print("%s\tdata\t%d" % (u, total[u] - control[u]))


def cmd_next_id(args):
    rows = read_table(args.table)
    print(max([int(r["id"]) for r in rows] + [0]) + 1)


def cmd_rows(args):
    row_id = args.first_id
    out = csv.writer(sys.stdout, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar=None, lineterminator="\n")
    infos = {}
    with open(args.picks) as f:
        for line in f:
            unit, path, number, cls, text = line.rstrip("\n").split("\t", 4)
            if path not in infos:
                infos[path] = analyse_file(os.path.join(args.root, path))
            info = infos[path][int(number) - 1]
            if info.raw != text:
                sys.exit("rows: %s:%s changed during the draw" % (path, number))
            filter_spans(info)
            name, new = pick_fault(info, row_id)
            out.writerow((row_id, unit, path, number, text, new, cls, "test-" + unit, name))
            row_id += 1


def cmd_apply(args):
    """Plant one row in the copy at root; print where, or 'gone'."""
    rows = [r for r in read_table(args.table) if r["id"] == args.id]
    if len(rows) != 1:
        sys.exit("apply: no row %s in %s" % (args.id, args.table))
    row = rows[0]
    path = os.path.join(args.root, row["file"])
    if not os.path.exists(path):
        print("gone")
        return
    with open(path) as f:
        lines = f.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        where = number
    else:
        # A line that moved is still the drawn line if its text is unique in the file
        matches = [n for n, line in enumerate(lines, 1) if line == row["old"]]
        if len(matches) != 1:
            print("gone")
            return
        where = matches[0]
    lines[where - 1] = row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))
    print(where)


def cmd_field(args):
    rows = [r for r in read_table(args.table) if r["id"] == args.id]
    if len(rows) != 1:
        sys.exit("field: no row %s in %s" % (args.id, args.table))
    print(rows[0][args.name])


def cmd_select(args):
    for row in read_table(args.table):
        if args.units and row["unit"] not in args.units:
            continue
        if args.ids and row["id"] not in args.ids:
            continue
        print("%s\t%s" % (row["id"], row["unit"]))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)

    p = sub.add_parser("candidates")
    p.add_argument("--root", default=".")
    p.add_argument("--exclude")
    p.add_argument("units", nargs="*", default=UNITS)
    p.set_defaults(func=cmd_candidates)

    p = sub.add_parser("stream")
    p.add_argument("seed")
    p.add_argument("--bytes", type=int, default=1 << 16)
    p.set_defaults(func=cmd_stream)

    p = sub.add_parser("quota")
    p.add_argument("--count", type=int, required=True)
    p.add_argument("--min", type=int, default=2)
    p.add_argument("candidates")
    p.add_argument("units", nargs="+")
    p.set_defaults(func=cmd_quota)

    p = sub.add_parser("next-id")
    p.add_argument("table")
    p.set_defaults(func=cmd_next_id)

    p = sub.add_parser("rows")
    p.add_argument("--root", default=".")
    p.add_argument("--first-id", type=int, required=True)
    p.add_argument("picks")
    p.set_defaults(func=cmd_rows)

    p = sub.add_parser("apply")
    p.add_argument("table")
    p.add_argument("id")
    p.add_argument("root")
    p.set_defaults(func=cmd_apply)

    p = sub.add_parser("field")
    p.add_argument("table")
    p.add_argument("id")
    p.add_argument("name")
    p.set_defaults(func=cmd_field)

    p = sub.add_parser("select")
    p.add_argument("table")
    p.add_argument("--units", nargs="*")
    p.add_argument("--ids", nargs="*")
    p.set_defaults(func=cmd_select)

    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
