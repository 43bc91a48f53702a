#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.rst")

UNITS = ["ingress", "tracker", "flush", "sched", "route", "regs", "outbound", "drain"]
KINDS = ["control", "data"]

# the operator list, in the order used to break ties
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "and_to_or",
    "or_to_and",
    "bitand_to_bitor",
    "bitor_to_bitand",
    "plus_to_minus",
    "minus_to_plus",
    "constant_bit_flip",
    "negation_removed",
    "condition_false",
    "condition_true",
    "ternary_swap",
]

UNIT_TESTS = {
    "tracker": "unit_wr_tracker",
    "flush": "unit_flush",
    "sched": "unit_mem_sched",
}

# top-level test for the other units: the first rule whose file and line patterns both match, else the default
TOP_TEST_RULES = [
    (r"gdv_drain_regs\.sv", None, "drain_registers"),
    (r"gdv_drain_trigger\.sv|gdv_sync\.sv", None, "drain_glitch"),
    (r"gdv_drain_log\.sv", r"limit|expire|owed|_b_|bvalid", "drain_log_timeout"),
    (r"gdv_drain_seq\.sv", r"release", "drain_release_race"),
    (r"gdv_drain_seq\.sv", r"ack|clean|limit|expire|remaining", "drain_timeout"),
    (r"gdv_drain", None, "drain_idle"),
    (None, r"quiesce", "drain_handshake_edge"),
    (None, r"drain|last_err|pending", "drain_error_open_epoch"),
    (r"gdv_ingress_fault_queue\.sv", None, "faults"),
    (r"gdv_ingress_win_busy\.sv", None, "window_reprogram"),
    (r"gdv_outbound_(lookup|fw)\.sv", None, "outbound"),
    (None, r"fault", "faults"),
    (None, r"msix|pba|vector", "msix_pending"),
    (None, r"doorbell|\bdb_|_db\b|spad|scratch", "doorbell"),
    (r"gdv_regs_apb\.sv", r"\bout_", "outbound"),
    (None, r"win_busy|xlat|win_en", "window_reprogram"),
    (None, r"grp_err", "group_error"),
    (None, r"link|_down", "link_down"),
]
TOP_TEST_DEFAULT = "random_errors"

TOKEN = re.compile(
    r"""
    (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ](?![\w(])|\d[\d_]*)
  | (?P<ident>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)*)
  | (?P<op><<<|>>>|<<=|>>=|===|!==|->|\+:|-:|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|\+\+|--|\+=|-=
       |[-+*/%<>=!~&|^?:;,.(){}\[\]#@'])
  | (?P<space>\s+)
    """,
    re.X,
)

KEYWORDS = {
    "if", "else", "return", "case", "unique", "priority", "begin", "end", "assign", "default", "for",
    "inside", "endcase",
}

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "fire", "take", "keep", "pick", "grant", "busy", "full", "empty", "afull",
    "state", "count", "cnt", "credit", "ptr", "head", "tail", "open", "older", "pending", "stall", "hold", "send",
    "refill", "advance", "done", "hit", "match", "hazard", "sel", "load", "free", "alloc", "retire", "drop", "last",
    "first", "down", "stop", "start", "clear", "clr", "set", "push", "pop", "deficit", "seq", "epoch", "flag", "err",
    "error", "allow", "blocked", "wait", "phase", "mode", "kind", "room", "finish", "run", "stale", "close", "ok",
    "eligible", "inc", "dec", "limit", "timer", "left", "used", "occupancy", "remaining", "reserved", "mine",
    "bypass", "bad", "fault", "fail", "inflight", "arrived", "fetched", "found", "request", "candidate", "active",
    "up", "ack", "write", "read", "mark", "dead",
}

STAGE_SUFFIX = re.compile(r"(_(q|d|next|now|in|out|s\d|a\d))+$")

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|byte|shortint|longint|localparam|parameter"
    r"|typedef|genvar|automatic|var|import|module|endmodule|function|endfunction)\b"
    r"|^[A-Za-z_]\w*_t\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,]"
)

ONE_BIT = re.compile(
    r"^(?:(?:input|output|inout)\s+)?(?:logic|wire|reg|bit)\s+(?:signed\s+)?"
    r"([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*(?:\[[^\]]*\]\s*)*[;,)]?\s*$"
)

LVALUE = re.compile(r"^(?:(?:[\w, ]+):\s*)?(?:assign\s+)?([A-Za-z_]\w*(?:\[[^\]]*\]|\.[A-Za-z_]\w*)*)\s*(<=|=)(?!=)")

BEGIN_END = re.compile(r"\b(begin|end)\b")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def is_operand(token):
    if token is None:
        return False
    kind, text = token[0], token[1]
    if kind == "number":
        return True
    if kind == "ident":
        return text not in KEYWORDS
    return text in (")", "]", "}")


def depths(tokens):
    """paren+brace depth and bracket depth in front of each token"""
    paren = bracket = 0
    result = []
    for kind, text, _, _ in tokens:
        if text in ("(", "{"):
            result.append((paren, bracket))
            paren += 1
        elif text in (")", "}"):
            paren -= 1
            result.append((paren, bracket))
        elif text == "[":
            result.append((paren, bracket))
            bracket += 1
        elif text == "]":
            bracket -= 1
            result.append((paren, bracket))
        else:
            result.append((paren, bracket))
    return result


def flip_constant(text):
    if re.fullmatch(r"'[01]", text):
        return "'1" if text == "'0" else "'0"
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    size, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    plain = digits.replace("_", "")
    try:
        value = int(plain, radix) ^ 1
    except ValueError:
        return None
    if radix == 2:
        new = format(value, "b").rjust(len(plain), "0")
    elif radix == 8:
        new = format(value, "o").rjust(len(plain), "0")
    elif radix == 16:
        new = format(value, "X" if plain.isupper() or plain.isdigit() else "x").rjust(len(plain), "0")
    else:
        new = str(value)
    return f"{size}'{signed}{base}{new}"


def matching_close(tokens, index):
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position][1]
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth == 0:
                return position
    return None


def sites(code, operator, nonblocking):
    """(start, end, replacement) places in the code part of a line where the operator applies"""
    tokens = tokenize(code)
    if not tokens:
        return []
    levels = depths(tokens)
    found = []
    first_nonblocking = None
    if nonblocking:
        for index, token in enumerate(tokens):
            if token[1] == "<=" and levels[index] == (0, 0):
                first_nonblocking = index
                break

    simple = {
        "eq_to_ne": ("==", "!="),
        "ne_to_eq": ("!=", "=="),
        "lt_to_le": ("<", "<="),
        "gt_to_ge": (">", ">="),
        "ge_to_gt": (">=", ">"),
        "and_to_or": ("&&", "||"),
        "or_to_and": ("||", "&&"),
    }
    binary = {
        "bitand_to_bitor": ("&", "|"),
        "bitor_to_bitand": ("|", "&"),
        "plus_to_minus": ("+", "-"),
        "minus_to_plus": ("-", "+"),
    }

    for index, (kind, text, start, end) in enumerate(tokens):
        previous = tokens[index - 1] if index else None
        if operator in simple and kind == "op" and text == simple[operator][0]:
            found.append((start, end, simple[operator][1]))
        elif operator == "le_to_lt" and text == "<=" and index != first_nonblocking:
            found.append((start, end, "<"))
        elif operator in binary and kind == "op" and text == binary[operator][0] and is_operand(previous):
            if operator in ("plus_to_minus", "minus_to_plus") and levels[index][1] > 0:
                continue
            found.append((start, end, binary[operator][1]))
        elif operator == "constant_bit_flip" and kind == "number":
            flipped = flip_constant(text)
            following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
            if flipped and following != "'" and levels[index][1] == 0:
                found.append((start, end, flipped))
        elif operator == "negation_removed" and text in ("!", "~") and not is_operand(previous):
            found.append((start, end, ""))

    if operator in ("condition_false", "condition_true"):
        for index, (kind, text, start, end) in enumerate(tokens):
            if text == "if" and index + 1 < len(tokens) and tokens[index + 1][1] == "(":
                close = matching_close(tokens, index + 1)
                if close is not None and close > index + 2:
                    value = "1'b0" if operator == "condition_false" else "1'b1"
                    found.append((tokens[index + 2][2], tokens[close - 1][3], value))

    if operator == "ternary_swap":
        for index, (kind, text, start, end) in enumerate(tokens):
            if text != "?":
                continue
            level = levels[index]
            colon = None
            for position in range(index + 1, len(tokens)):
                if tokens[position][1] == ":" and levels[position] == level:
                    colon = position
                    break
                if tokens[position][1] == "?" and levels[position] == level:
                    break
            if colon is None or colon == index + 1:
                continue
            last = None
            for position in range(colon + 1, len(tokens)):
                text_here = tokens[position][1]
                if levels[position] == level and text_here in (";", ","):
                    last = position - 1
                    break
                if text_here in (")", "]", "}") and levels[position] < level:
                    last = position - 1
                    break
                if levels[position] == level and text_here == "?":
                    break
            if last is None or last <= colon:
                continue
            true_arm = code[tokens[index + 1][2]:tokens[colon - 1][3]]
            false_arm = code[tokens[colon + 1][2]:tokens[last][3]]
            if true_arm.strip() == false_arm.strip():
                continue
            between = code[tokens[colon - 1][3]:tokens[colon + 1][2]]
            found.append((tokens[index + 1][2], tokens[last][3], false_arm + between + true_arm))

    # a case label or pattern key in front of the statement is left alone
    label_end = 0
    for index, token in enumerate(tokens):
        if token[1] in ("?", "=", "<=", "(") and levels[index] == (0, 0):
            break
        if token[1] == ":" and levels[index] == (0, 0):
            label_end = token[3]
            break
    return [site for site in found if site[0] >= label_end]


def apply_site(text, site):
    start, end, replacement = site
    return text[:start] + replacement + text[end:]


def one_bit_names(lines):
    names = set()
    for text in lines:
        code = code_part(text).strip()
        match = ONE_BIT.match(code)
        if match:
            for name in match.group(1).split(","):
                names.add(name.strip())
    return names


def classify(statement_head, one_bit):
    head = code_part(statement_head).strip()
    if re.match(r"^(end\s+)?(else\s+)?if\b|^(unique\s+|priority\s+)?case\b", head):
        return "control"
    match = LVALUE.match(head)
    if not match:
        return "data"
    target = match.group(1)
    value = head[match.end():].strip().rstrip(";").strip()
    base = re.split(r"[\[.]", target)[0]
    leaf = STAGE_SUFFIX.sub("", re.sub(r"\[[^\]]*\]", "", target).split(".")[-1])
    if "." not in target and base in one_bit:
        return "control"
    if leaf.split("_")[-1] in CONTROL_WORDS:
        return "control"

    # flags, conditions and counters, whatever their names
    if re.fullmatch(r"1'b[01]|!\s*[\w.\[\]]+", value):
        return "control"
    if "?" not in value and re.search(r"==|!=|&&|\|\||<|>", value):
        return "control"
    if re.search(r"(^|\W)" + re.escape(target) + r"\s*[-+]", value):
        return "control"
    return "data"


def candidates(lines):
    """eligible lines of one file: (line number, text, kind, operators, nonblocking)"""
    one_bit = one_bit_names(lines)
    counts = {}
    for text in lines:
        counts[text.strip()] = counts.get(text.strip(), 0) + 1

    result = []
    depth = 0
    region = None
    region_depth = 0
    nonblocking = False
    reset_depth = None
    statement_head = None
    statement_open = False

    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        stripped = code.strip()
        depth_before = depth
        lowest = depth
        for word in BEGIN_END.findall(code):
            depth += 1 if word == "begin" else -1
            lowest = min(lowest, depth)

        if not stripped:
            continue

        if region is None:
            always = re.match(r"^always(_ff|_comb|_latch)?\b", stripped)
            if always:
                region = "always" if "begin" in BEGIN_END.findall(code) else "always_pending"
                region_depth = depth_before
                nonblocking = always.group(1) in (None, "_ff")
                statement_open = False
                reset_depth = None
                continue
            if re.match(r"^function\b", stripped):
                region = "function"
                statement_open = False
                continue
            if re.match(r"^assign\b", stripped):
                statement_head = stripped
                eligible(result, number, text, statement_head, one_bit, counts, False)
                if not stripped.endswith(";"):
                    region = "assign"
            continue

        if region == "always_pending":
            region = "always"
            region_depth = depth_before
            if "begin" not in BEGIN_END.findall(code):
                region = None
                continue

        if region == "assign":
            eligible(result, number, text, statement_head, one_bit, counts, False)
            if stripped.endswith(";"):
                region = None
            continue

        if region == "function" and re.match(r"^endfunction\b", stripped):
            region = None
            continue

        ended = region == "always" and depth <= region_depth

        # reset branch
        if re.search(r"\bif\s*\(\s*[!~]\s*rst_n\s*\)", stripped):
            reset_depth = depth_before
            continue
        if reset_depth is not None:
            if lowest > reset_depth:
                if ended:
                    region = None
                continue
            reset_depth = None

        if DECLARATION.match(stripped) or re.match(r"^for\s*\(", stripped) or "rst_n" in stripped:
            statement_open = False
            if ended:
                region = None
            continue

        if not statement_open or re.match(r"^(end\s+)?(else\s+)?if\b|^(unique\s+|priority\s+)?case\b", stripped):
            statement_head = stripped
        statement_open = not (
            stripped.endswith((";", "begin", ":", "end", "else"))
            or re.match(r"^(end\s+)?(else\s+)?if\b.*\)$", stripped)
            or re.match(r"^(unique\s+|priority\s+)?case\b", stripped)
        )
        eligible(result, number, text, statement_head, one_bit, counts, region == "always" and nonblocking)
        if ended:
            region = None
    return result


def eligible(result, number, text, statement_head, one_bit, counts, nonblocking):
    stripped = text.strip()
    if counts.get(stripped, 0) != 1 or "`" in stripped or '"' in stripped or "$" in stripped:
        return
    code = code_part(text)
    applicable = [operator for operator in OPERATORS if sites(code, operator, nonblocking)]
    if not applicable:
        return
    result.append((number, text, classify(statement_head, one_bit), applicable, nonblocking))


def unit_files(unit, reader):
    files = []
    for entry in reader(f"rtl/{unit}.f").splitlines():
        entry = entry.strip()
        if entry and not entry.startswith("-") and not entry.startswith("//") and not entry.endswith("_pkg.sv"):
            files.append(f"rtl/{entry}")
    return files


def git_reader(revision):
    def read(path):
        return subprocess.run(["git", "-C", ROOT, "show", f"{revision}:{path}"], check=True, capture_output=True,
                              text=True).stdout
    return read


def tree_reader(path):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read()


def shuffle(lines, seed):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
        name = handle.name
    try:
        # a keyed cipher stream as the random source, because the output of yes gives a badly mixed order
        source = 'openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null'
        command = f'shuf --random-source=<({source}) "$2"'
        done = subprocess.run(["bash", "-c", command, "shuf", str(seed), name], check=True, capture_output=True,
                              text=True)
    finally:
        os.unlink(name)
    return done.stdout.splitlines()


def used_ids(table_path):
    """ids of every row the table has ever held, so that a removed row's id is not given again"""
    log = subprocess.run(["git", "-C", ROOT, "log", "-p", "--format=", "--", os.path.relpath(table_path, ROOT)],
                         check=True, capture_output=True, text=True).stdout
    return [int(found) for found in re.findall(r"^[-+ ]   \* - (\d\d)$", log, re.M)]


def regression_seeds():
    seeds = {}
    with open(os.path.join(ROOT, "dv", "tests", "cases", "regression.list")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] not in seeds:
                seeds[fields[0]] = int(fields[1]) if len(fields) > 1 else 1
    return seeds


def catching_test(unit, path, text, seeds):
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit], 1
    for file_rule, text_rule, test in TOP_TEST_RULES:
        if file_rule and not re.search(file_rule, path):
            continue
        if text_rule and not re.search(text_rule, code_part(text), re.I):
            continue
        return test, seeds.get(test, 1)
    return TOP_TEST_DEFAULT, seeds.get(TOP_TEST_DEFAULT, 1)


# table

HEADER = ["Id", "Unit", "File", "Line", "Kind", "Operator", "Old", "New", "Test", "Seed", "Result"]


def read_table(path=None):
    path = path or os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return [], None
    with open(path) as handle:
        text = handle.read()
    rows = []
    current = None
    inside = False
    for line in text.splitlines():
        if line.startswith(".. list-table:: Mutants"):
            inside = True
            continue
        if not inside:
            continue
        start = re.match(r"^   \* - (.*)$", line)
        more = re.match(r"^     - (.*)$", line)
        if start:
            current = [start.group(1)]
            rows.append(current)
        elif more and current is not None:
            current.append(more.group(1))
        elif line and not line.startswith("   :"):
            break
    if not rows:
        return [], text
    if rows[0] != HEADER:
        raise SystemExit(f"{path}: unexpected table header {rows[0]}")
    table = []
    for cells in rows[1:]:
        row = dict(zip(HEADER, cells))
        for key in ("Old", "New", "File"):
            row[key] = unliteral(row[key])
        table.append(row)
    return table, text


def literal(text):
    return f"``{text}``"


def unliteral(text):
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def render_rows(table):
    out = [f"   * - {HEADER[0]}"] + [f"     - {name}" for name in HEADER[1:]]
    for row in table:
        cells = dict(row)
        for key in ("Old", "New", "File"):
            cells[key] = literal(cells[key])
        out.append(f"   * - {cells[HEADER[0]]}")
        out.extend(f"     - {cells[name]}" for name in HEADER[1:])
    return "\n".join(out) + "\n"


def write_table(table, text=None, path=None):
    path = path or os.path.join(ROOT, TABLE)
    if text is None or ".. list-table:: Mutants" not in text:
        raise SystemExit(f"{path}: no mutant table to write into")
    head, marker, tail = text.partition(".. list-table:: Mutants")
    lines = tail.splitlines(keepends=True)
    options = []
    index = 1
    while index < len(lines) and lines[index].startswith("   :"):
        options.append(lines[index])
        index += 1
    while index < len(lines) and (lines[index].startswith("   ") or lines[index].strip() == ""):
        index += 1
    rest = "".join(lines[index:])
    body = head + marker + "\n" + "".join(options) + "\n" + render_rows(table)
    if rest:
        body += "\n" + rest
    with open(path, "w") as handle:
        handle.write(body)


def changed_lines(path, revision):
    """stripped lines of a file that its version at the given revision does not have"""
    try:
        old = git_reader(revision)(path)
    except subprocess.CalledProcessError:
        return None
    return {line.strip() for line in old.splitlines()}


def draw(arguments):
    reader = git_reader(arguments.revision) if arguments.revision else tree_reader
    units = arguments.units or UNITS
    table, text = read_table(arguments.table)
    if table and not arguments.add:
        raise SystemExit("the table already holds rows, and later draws only add rows (use --add N)")
    wanted = arguments.add or arguments.count
    per_kind = {"control": wanted // 2, "data": wanted - wanted // 2}
    taken_lines = {(row["File"], row["Old"]) for row in table}

    pool = {}
    for unit in units:
        for path in unit_files(unit, reader):
            lines = reader(path).splitlines()
            before = changed_lines(path, arguments.changed_since) if arguments.changed_since else None
            for number, line, kind, applicable, nonblocking in candidates(lines):
                if (path, line.strip()) in taken_lines:
                    continue
                if before is not None and line.strip() in before:
                    continue
                key = f"{unit}\t{path}\t{number}"
                pool[key] = (unit, path, number, line, kind, applicable, nonblocking)

    order = shuffle(sorted(pool), arguments.seed)

    # shuffled order, except that every unit gets at least one line of each kind
    chosen = []
    count = {kind: 0 for kind in KINDS}
    have = {(unit, kind): False for unit in units for kind in KINDS}
    for row in table:
        if row["Unit"] in units:
            have[(row["Unit"], row["Kind"])] = True
    offered = {(entry[0], entry[4]) for entry in pool.values()}
    for key in order:
        unit, path, number, line, kind, applicable, nonblocking = pool[key]
        if count[kind] >= per_kind[kind]:
            continue
        missing = sum(1 for other in units if not have[(other, kind)] and (other, kind) in offered)
        if have[(unit, kind)] and per_kind[kind] - count[kind] <= missing:
            continue
        chosen.append(pool[key])
        count[kind] += 1
        have[(unit, kind)] = True

    uses = {operator: 0 for operator in OPERATORS}
    for row in table:
        uses[row["Operator"]] = uses.get(row["Operator"], 0) + 1
    seeds = regression_seeds()
    next_id = max([int(row["Id"]) for row in table] + used_ids(arguments.table), default=0) + 1
    chosen.sort(key=lambda entry: (UNITS.index(entry[0]), entry[1], entry[2]))
    for unit, path, number, line, kind, applicable, nonblocking in chosen:
        operator = min(applicable, key=lambda name: (uses[name], OPERATORS.index(name)))
        uses[operator] += 1
        site = sites(code_part(line), operator, nonblocking)[0]
        new = apply_site(line, site)
        test, seed = catching_test(unit, path, line, seeds)
        table.append({
            "Id": f"{next_id:02d}",
            "Unit": unit,
            "File": path,
            "Line": str(number),
            "Kind": kind,
            "Operator": operator,
            "Old": line.strip(),
            "New": new.strip(),
            "Test": test,
            "Seed": str(seed),
            "Result": "not run",
        })
        next_id += 1

    write_table(table, text, arguments.table)
    summary = {}
    for row in table:
        summary.setdefault(row["Unit"], {"control": 0, "data": 0})[row["Kind"]] += 1
    for unit in UNITS:
        counts = summary.get(unit, {"control": 0, "data": 0})
        print(f"{unit:10s} control {counts['control']:2d} data {counts['data']:2d}")
    source = "the working tree"
    if arguments.revision:
        source = subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", arguments.revision], check=True,
                                capture_output=True, text=True).stdout.strip()
    print(f"{len(table)} rows, {len(pool)} eligible lines, seed {arguments.seed}, drawn from {source}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", type=int, default=0)
    parser.add_argument("--revision", default="HEAD", help="commit to draw from, or empty for the working tree")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--list", action="store_true", help="print the eligible lines and stop")
    parser.add_argument("--units", nargs="+", choices=UNITS, help="draw from these units only")
    parser.add_argument("--changed-since", help="draw only lines that the file did not have at this commit")
    arguments = parser.parse_args()

    if arguments.list:
        reader = git_reader(arguments.revision) if arguments.revision else tree_reader
        for unit in arguments.units or UNITS:
            for path in unit_files(unit, reader):
                for number, line, kind, applicable, _ in candidates(reader(path).splitlines()):
                    print(f"{kind:7s} {path}:{number}: {line.strip()}  [{' '.join(applicable)}]")
        return 0
    draw(arguments)
    return 0


if __name__ == "__main__":
    sys.exit(main())
