#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
from collections import Counter

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.rst")
HEADER = ["Id", "Unit", "File", "Line", "Kind", "Operator", "Old", "New", "Test", "Seed", "Result"]
UNITS = ["ingress", "tracker", "flush", "sched", "route", "regs", "outbound", "drain", "mirror"]

# in the order that breaks ties
OPERATORS = [
    "eq_to_ne", "ne_to_eq", "lt_to_le", "le_to_lt", "gt_to_ge", "ge_to_gt", "and_to_or", "or_to_and",
    "bitand_to_bitor", "bitor_to_bitand", "plus_to_minus", "minus_to_plus", "constant_bit_flip",
    "negation_removed", "condition_false", "condition_true", "ternary_swap",
]
SWAPS = {
    "eq_to_ne": ("==", "!="), "ne_to_eq": ("!=", "=="), "lt_to_le": ("<", "<="), "le_to_lt": ("<=", "<"),
    "gt_to_ge": (">", ">="), "ge_to_gt": (">=", ">"), "and_to_or": ("&&", "||"), "or_to_and": ("||", "&&"),
    "bitand_to_bitor": ("&", "|"), "bitor_to_bitand": ("|", "&"), "plus_to_minus": ("+", "-"),
    "minus_to_plus": ("-", "+"),
}
BINARY = {"bitand_to_bitor", "bitor_to_bitand", "plus_to_minus", "minus_to_plus"}

# catching tests
UNIT_TESTS = {"tracker": "unit_wr_tracker", "flush": "unit_flush", "sched": "unit_mem_sched"}
UNIT_FILE_TESTS = [
    (r"gdv_mirror_hazard\.sv", "unit_mirror_hazard"),
    (r"gdv_mirror_(ring|join)\.sv", "unit_mirror_join"),
    (r"gdv_mirror_regs\.sv", "unit_mirror_regs"),
]
TOP_TESTS = [
    (r"gdv_mirror_fork\.sv", None, "mirror_smoke"),
    (r"gdv_mirror\.sv", None, "random_mixed"),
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
    (None, None, "random_errors"),
]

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
    "if", "else", "return", "case", "unique", "priority", "begin", "end", "assign", "default", "for", "inside",
    "endcase",
}

# classification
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
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\b|^(unique\s+|priority\s+)?case\b")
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


def git(*arguments, check=True):
    return subprocess.run(["git", "-C", ROOT, *arguments], check=check, capture_output=True, text=True).stdout


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def is_operand(token):
    return token[0] == "number" or (token[0] == "ident" and token[1] not in KEYWORDS) or token[1] in (")", "]", "}")


def flip_constant(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    match = re.fullmatch(r"(\d*'[sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    prefix, base, digits = match.groups()
    plain = digits.replace("_", "")
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    try:
        value = int(plain, radix) ^ 1
    except ValueError:
        return None
    spec = {2: "b", 8: "o", 10: "d", 16: "x" if re.search("[a-f]", plain) else "X"}[radix]
    return prefix + base + format(value, spec).rjust(len(plain), "0")


def sites(code, nonblocking):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return {}
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    texts = [token[1] for token in tokens]

    # paren and brace depth, bracket depth, equal for an opener and its closer
    levels = []
    paren = bracket = 0
    for text in texts:
        paren -= text in (")", "}")
        bracket -= text == "]"
        levels.append((paren, bracket))
        paren += text in ("(", "{")
        bracket += text == "["

    # the first top-level <= of a clocked statement assigns
    assignment = None
    if nonblocking:
        assignment = next((index for index, text in enumerate(texts) if text == "<=" and levels[index] == (0, 0)), None)

    found = {operator: [] for operator in OPERATORS}
    for index, (kind, text, start, end) in enumerate(tokens):
        operand = index > 0 and is_operand(tokens[index - 1])
        for operator, (old, new) in SWAPS.items():
            if text != old or (operator in BINARY and not operand) or (operator == "le_to_lt" and index == assignment):
                continue
            if operator in ("plus_to_minus", "minus_to_plus") and levels[index][1] > 0:
                continue
            found[operator].append((start, end, new))
        if kind == "number" and levels[index][1] == 0 and texts[index + 1:index + 2] != ["'"]:
            flipped = flip_constant(text)
            if flipped:
                found["constant_bit_flip"].append((start, end, flipped))
        if text in ("!", "~") and not operand:
            found["negation_removed"].append((start, end, ""))

        if text == "if" and texts[index + 1:index + 2] == ["("]:
            depth = 0
            for close in range(index + 1, len(tokens)):
                depth += texts[close] in ("(", "[", "{")
                depth -= texts[close] in (")", "]", "}")
                if depth == 0:
                    break
            if depth == 0 and close > index + 2:
                found["condition_false"].append((tokens[index + 2][2], tokens[close - 1][3], "1'b0"))
                found["condition_true"].append((tokens[index + 2][2], tokens[close - 1][3], "1'b1"))

        if text == "?":
            level = levels[index]
            colon = last = None
            for position in range(index + 1, len(tokens)):
                if texts[position] in (":", "?") and levels[position] == level:
                    colon = position if texts[position] == ":" else None
                    break
            if colon is None or colon == index + 1:
                continue
            for position in range(colon + 1, len(tokens)):
                if levels[position] == level and texts[position] == "?":
                    break
                if (levels[position] == level and texts[position] in (";", ",")) or (
                        texts[position] in (")", "]", "}") and levels[position] < level):
                    last = position - 1
                    break
            if last is None or last <= colon:
                continue
            true_arm = code[tokens[index + 1][2]:tokens[colon - 1][3]]
            false_arm = code[tokens[colon + 1][2]:tokens[last][3]]
            if true_arm.strip() != false_arm.strip():
                between = code[tokens[colon - 1][3]:tokens[colon + 1][2]]
                found["ternary_swap"].append((tokens[index + 1][2], tokens[last][3], false_arm + between + true_arm))

    # a case label or pattern key in front of the statement is left alone
    label_end = 0
    for index, text in enumerate(texts):
        if levels[index] == (0, 0) and text in ("?", "=", "<=", "(", ":"):
            label_end = tokens[index][3] if text == ":" else 0
            break
    return {operator: [site for site in places if site[0] >= label_end] for operator, places in found.items()}


def classify(head, one_bit):
    head = code_part(head).strip()
    if CONDITION.match(head):
        return "control"
    match = LVALUE.match(head)
    if not match:
        return "data"
    target = match.group(1)
    value = head[match.end():].strip().rstrip(";").strip()
    leaf = STAGE_SUFFIX.sub("", re.sub(r"\[[^\]]*\]", "", target).split(".")[-1])
    if ("." not in target and re.split(r"[\[.]", target)[0] in one_bit) or leaf.split("_")[-1] in CONTROL_WORDS:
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
    """eligible lines of one file: (line number, text, kind, sites of each applicable operator)"""
    one_bit = set()
    for text in lines:
        match = ONE_BIT.match(code_part(text).strip())
        if match:
            one_bit.update(name.strip() for name in match.group(1).split(","))
    counts = Counter(text.strip() for text in lines)
    result = []

    def eligible(number, text, nonblocking):
        stripped = text.strip()
        if counts[stripped] != 1 or "`" in stripped or '"' in stripped or "$" in stripped:
            return
        found = {operator: places for operator, places in sites(code_part(text), nonblocking).items() if places}
        if found:
            result.append((number, text, classify(head, one_bit), found))

    depth = region_depth = 0
    region = head = reset_depth = None
    nonblocking = statement_open = False
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        stripped = code.strip()
        depth_before = lowest = depth
        words = BEGIN_END.findall(code)
        for word in words:
            depth += 1 if word == "begin" else -1
            lowest = min(lowest, depth)
        if not stripped:
            continue

        # block starts
        if region is None:
            always = re.match(r"^always(_ff|_comb|_latch)?\b", stripped)
            if always:
                region = "always" if "begin" in words else "always_pending"
                region_depth = depth_before
                nonblocking = always.group(1) in (None, "_ff")
                statement_open = False
                reset_depth = None
            elif re.match(r"^function\b", stripped):
                region = "function"
                statement_open = False
            elif re.match(r"^assign\b", stripped):
                head = stripped
                eligible(number, text, False)
                region = None if stripped.endswith(";") else "assign"
            continue
        if region == "always_pending":
            region_depth = depth_before
            if "begin" not in words:
                region = None
                continue
            region = "always"
        if region == "assign":
            eligible(number, text, False)
            region = None if stripped.endswith(";") else "assign"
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
                region = None if ended else region
                continue
            reset_depth = None

        if DECLARATION.match(stripped) or re.match(r"^for\s*\(", stripped) or "rst_n" in stripped:
            statement_open = False
        else:
            if not statement_open or CONDITION.match(stripped):
                head = stripped
            statement_open = not (stripped.endswith((";", "begin", ":", "end", "else"))
                                  or re.match(r"^(end\s+)?(else\s+)?if\b.*\)$", stripped)
                                  or re.match(r"^(unique\s+|priority\s+)?case\b", stripped))
            eligible(number, text, region == "always" and nonblocking)
        region = None if ended else region
    return result


def shuffle(lines, seed):
    # a keyed cipher stream as the random source, because the output of yes gives a badly mixed order
    source = f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 < /dev/zero 2> /dev/null"
    return subprocess.run(["bash", "-c", f"shuf --random-source=<({source})"], input="\n".join(lines) + "\n",
                          check=True, capture_output=True, text=True).stdout.splitlines()


def read_table(path=TABLE):
    with open(path) as handle:
        text = handle.read()
    cells = []
    for line in text.split(".. list-table:: Mutants\n", 1)[1].splitlines():
        if line.startswith("   * - "):
            cells.append([line[7:]])
        elif line.startswith("     - "):
            cells[-1].append(line[7:])
        elif line and not line.startswith("   :"):
            break
    rows = [dict(zip(HEADER, row)) for row in cells[1:]]
    for row in rows:
        row.update((key, row[key][2:-2]) for key in ("File", "Old", "New"))
    return rows, text


def write_table(rows, text, path=TABLE):
    head, tail = text.split(".. list-table:: Mutants\n", 1)
    rest = re.search(r"^\S", tail, re.M)
    cells = [HEADER] + [[f"``{row[key]}``" if key in ("File", "Old", "New") else row[key] for key in HEADER]
                        for row in rows]
    body = "".join("   * - " + "\n     - ".join(row) + "\n" for row in cells)
    with open(path, "w") as handle:
        handle.write(head + ".. list-table:: Mutants\n   :header-rows: 1\n\n" + body
                     + ("\n" + tail[rest.start():] if rest else ""))


def catching_test(unit, path, text, seeds):
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit], 1
    for file_rule, test in UNIT_FILE_TESTS:
        if re.search(file_rule, path):
            return test, 1
    for file_rule, text_rule, test in TOP_TESTS:
        if re.search(file_rule or "", path) and re.search(text_rule or "", code_part(text), re.I):
            return test, seeds.get(test, 1)


def draw(arguments):
    table, text = read_table(arguments.table)
    if table and not arguments.add:
        raise SystemExit("the table already holds rows, and later draws only add rows (use --add N)")
    units = arguments.units or UNITS
    taken = {(row["File"], row["Old"]) for row in table}

    # eligible lines at the revision
    pool = {}
    for unit in units:
        for entry in git("show", f"{arguments.revision}:rtl/{unit}.f").splitlines():
            entry = entry.strip()
            if not entry or entry.startswith(("-", "//")) or entry.endswith("_pkg.sv"):
                continue
            path = f"rtl/{entry}"
            before = set()
            if arguments.changed_since:
                old = git("show", f"{arguments.changed_since}:{path}", check=False)
                before = {line.strip() for line in old.splitlines()}
            for number, line, kind, found in candidates(git("show", f"{arguments.revision}:{path}").splitlines()):
                if (path, line.strip()) not in taken and line.strip() not in before:
                    pool[f"{unit}\t{path}\t{number}"] = (unit, path, number, line, kind, found)

    # shuffled order, except that every unit gets at least one line of each kind
    wanted = arguments.add or 30
    left = {"control": wanted // 2, "data": wanted - wanted // 2}
    have = {(row["Unit"], row["Kind"]) for row in table}
    offered = {(entry[0], entry[4]) for entry in pool.values()}
    chosen = []
    for key in shuffle(sorted(pool), arguments.seed):
        unit, kind = pool[key][0], pool[key][4]
        missing = sum(1 for other in units if (other, kind) in offered and (other, kind) not in have)
        if left[kind] == 0 or ((unit, kind) in have and left[kind] <= missing):
            continue
        chosen.append(pool[key])
        left[kind] -= 1
        have.add((unit, kind))

    # least used operator at its first place
    uses = Counter(row["Operator"] for row in table)
    seeds = {}
    with open(os.path.join(ROOT, "dv", "tests", "cases", "regression.list")) as handle:
        for fields in (line.split("#", 1)[0].split() for line in handle):
            if fields:
                seeds.setdefault(fields[0], int(fields[1]) if len(fields) > 1 else 1)
    history = git("log", "-p", "--format=", "--", os.path.relpath(arguments.table, ROOT))
    # an id is never given twice, so the ids of removed rows count too
    used = re.findall(r"^[-+ ]   \* - (\d\d)$", history, re.M) + [row["Id"] for row in table]
    next_id = max(map(int, used), default=0) + 1
    chosen.sort(key=lambda entry: (UNITS.index(entry[0]), entry[1], entry[2]))
    for unit, path, number, line, kind, found in chosen:
        operator = min(found, key=lambda name: (uses[name], OPERATORS.index(name)))
        uses[operator] += 1
        start, end, replacement = found[operator][0]
        test, seed = catching_test(unit, path, line, seeds)
        table.append(dict(zip(HEADER, [f"{next_id:02d}", unit, path, str(number), kind, operator, line.strip(),
                                       (line[:start] + replacement + line[end:]).strip(), test, str(seed), "not run"])))
        next_id += 1
    write_table(table, text, arguments.table)
    print(f"{len(chosen)} rows added from {len(pool)} eligible lines at {arguments.revision}, seed {arguments.seed}")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--add", type=int, default=0, help="rows to add to a table that holds rows")
    parser.add_argument("--revision", default="HEAD", help="commit to draw from")
    parser.add_argument("--units", nargs="+", choices=UNITS, help="draw from these units only")
    parser.add_argument("--changed-since", help="draw only lines that the file did not have at this commit")
    parser.add_argument("--table", default=TABLE)
    draw(parser.parse_args())
