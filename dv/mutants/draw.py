#!/usr/bin/env python3
"""Draw the one-line RTL faults of the mutation table."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "result", "waiver"]
UNITS = ["cmd", "dma", "spad", "ntt", "mac", "bconv", "seq", "common"]
# units of the companion engines, drawn on their own (--unit)
COMPANION_UNITS = ["auto"]
PER_CLASS = 15
MIN_PER_UNIT = 2
MAX_PER_UNIT = 6

# The byte stream is AES-CTR over zeros keyed by a fixed pass phrase, the
# usual way to make GNU shuf repeatable. A later draw is keyed by the first
# id it adds (sulmona-mutants-m31), so the table itself records its seed.
SEED = "sulmona-mutants-1"


def stream(seed):
    return f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 </dev/zero 2>/dev/null"

# quick mode of every unit bench
TESTS = {
    "cmd": "SEEDS=1 dv/unit/cmd/run.sh",
    "dma": "dv/unit/dma/run.sh 1",
    "spad": "CONFIGS=16:14 SEEDS=1 dv/unit/spad/run.sh",
    "ntt": "NTT_CONFIGS=16:14:1 dv/unit/ntt/run.sh",
    "mac": "CONFIGS=16:14 SEEDS=1 dv/unit/mac/run.sh",
    "bconv": "dv/unit/bconv/run.sh quick",
    "seq": "CONFIGS=14_8 SEEDS=1 dv/unit/seq/run.sh",
    "auto": "dv/unit/auto/run.sh",
}

# rtl/common has no bench of its own, so each file goes to a bench that uses it
COMMON_TESTS = {
    "sm_fifo.v": "dma",
    "sm_modmul.v": "ntt",
    "sm_modred.v": "ntt",
    "sm_ram_sp.v": "spad",
    "sm_ram_1r1w.v": "bconv",
    "sm_ram_fifo.v": "bconv",
}

# ---------------------------------------------------------------------------
# lexer

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|&&|\|\||<=|>=|<<|>>|~&|~\||~\^|\^~|\+:|-:|->|\*\*|[-+*/%<>!~&|^?:=])
  | (?P<punct>[()\[\]{},;.#@])
""",
    re.VERBOSE,
)


def lex(text):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            raise ValueError(f"cannot lex {text[pos:]!r}")
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        pos = match.end()
    return tokens


def literal_value(text):
    text = text.replace("_", "").replace(" ", "")
    if "'" not in text:
        return int(text) if text.isdigit() else None
    size, _, rest = text.partition("'")
    base = rest.lstrip("sS")[:1].lower()
    digits = rest.lstrip("sS")[1:]
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}.get(base)
    try:
        return int(digits, radix) if radix else None
    except ValueError:
        return None


# ---------------------------------------------------------------------------
# candidate lines

DECLARATIONS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg", "integer",
    "genvar", "localparam", "parameter", "function", "endfunction", "task",
    "endtask", "generate", "endgenerate", "begin", "end", "else", "default",
    "always", "initial", "endcase", "real", "time",
}
SYSTEM_TASK = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop)")


def skip_label(tokens):
    """Index after a case item label (`ST_IDLE:`, `2'd1, 2'd2:`), else 0."""
    depth = 0
    for index, (kind, text, _, _) in enumerate(tokens):
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif kind == "op" and text == "?":
            return 0
        elif kind == "op" and text == ":" and depth == 0:
            return index + 1
        elif kind == "op" and text in ("=", "<="):
            return 0
    return 0


def close_paren(tokens, start):
    depth = 0
    for index in range(start, len(tokens)):
        if tokens[index][1] == "(":
            depth += 1
        elif tokens[index][1] == ")":
            depth -= 1
            if depth == 0:
                return index
    return len(tokens) - 1


def lvalue_end(tokens, start):
    """Index of the assignment operator if tokens[start:] open with `lvalue =`."""
    index = start
    if index < len(tokens) and tokens[index][1] == "{":
        depth = 0
        while index < len(tokens):
            depth += tokens[index][1] == "{"
            depth -= tokens[index][1] == "}"
            index += 1
            if depth == 0:
                break
    elif index < len(tokens) and tokens[index][0] == "name":
        index += 1
        while index < len(tokens) and tokens[index][1] in (".",):
            index += 2
        while index < len(tokens) and tokens[index][1] == "[":
            depth = 0
            while index < len(tokens):
                depth += tokens[index][1] == "["
                depth -= tokens[index][1] == "]"
                index += 1
                if depth == 0:
                    break
    else:
        return None
    if index < len(tokens) and tokens[index][1] in ("=", "<="):
        return index
    return None


def analyse(code):
    """Split a statement line into its condition, target and mutable tokens."""
    tokens = lex(code)
    if not tokens:
        return None
    start = skip_label(tokens)
    condition = False
    lhs = []
    mutable = []
    index = start
    while index < len(tokens) and tokens[index][1] in ("end", "else"):
        index += 1
    if index < len(tokens) and tokens[index][1] in ("if", "case", "casez", "while"):
        end = close_paren(tokens, index + 1)
        mutable.extend(range(index + 2, end))
        condition = True
        index = end + 1
    assign = None
    if index < len(tokens) and tokens[index][1] == "assign":
        index += 1
    if index < len(tokens):
        assign = lvalue_end(tokens, index)
    if assign is not None:
        lhs = [tokens[k][1] for k in range(index, assign) if tokens[k][0] == "name"]
        mutable.extend(range(assign + 1, len(tokens)))
    elif not condition:
        mutable.extend(range(index, len(tokens)))
    fixed = constant_tokens(tokens)
    mutable = [k for k in mutable if k not in fixed]
    return tokens, mutable, lhs, condition


def is_constant(token):
    kind, text = token[0], token[1]
    return kind == "number" or (kind == "name" and text.upper() == text and not text.startswith("`"))


def constant_tokens(tokens):
    """Tokens of part-select ranges and of operators between two constants.

    Both are fixed at elaboration, and a fault there mostly changes a width
    that the assignment truncates again.
    """
    fixed = set()
    stack = []
    for index, token in enumerate(tokens):
        if token[1] == "[":
            stack.append(index)
        elif token[1] == "]" and stack:
            open_at = stack.pop()
            inner = range(open_at + 1, index)
            depth = 0
            for k in inner:
                depth += tokens[k][1] in "([{"
                depth -= tokens[k][1] in ")]}"
                if depth == 0 and tokens[k][1] in (":", "+:", "-:"):
                    fixed.update(inner)
                    break
    for index in range(1, len(tokens) - 1):
        if tokens[index][0] == "op" and is_constant(tokens[index - 1]) and is_constant(tokens[index + 1]):
            fixed.add(index)
    return fixed


# ---------------------------------------------------------------------------
# operators, tried in order; each returns (start, end, replacement) or None


def first_op(tokens, mutable, text):
    for k in mutable:
        if tokens[k][0] == "op" and tokens[k][1] == text:
            return k
    return None


def swap(old, new):
    def apply(tokens, mutable):
        k = first_op(tokens, mutable, old)
        return None if k is None else (tokens[k][2], tokens[k][3], new)

    return f"{old} -> {new}", apply


def plus(tokens, mutable):
    k = first_op(tokens, mutable, "+")
    if k is None:
        return None
    if k + 1 < len(tokens) and tokens[k + 1][0] == "number" and literal_value(tokens[k + 1][1]) == 1:
        literal = tokens[k + 1][1].replace(" ", "")
        size = literal.partition("'")[0] if "'" in literal else ""
        replacement = "2" if not size else ("2'd2" if size == "1" else f"{size}'d2")
        return tokens[k + 1][2], tokens[k + 1][3], replacement
    return tokens[k][2], tokens[k][3], "-"


def literal(old, new):
    def apply(tokens, mutable):
        for k in mutable:
            if tokens[k][0] == "number" and tokens[k][1].replace(" ", "") == old:
                return tokens[k][2], tokens[k][3], new
        return None

    return f"{old} -> {new}", apply


def remove(op):
    def apply(tokens, mutable):
        k = first_op(tokens, mutable, op)
        return None if k is None else (tokens[k][2], tokens[k][3], "")

    return f"{op}x -> x", apply


def index_step(tokens, mutable):
    chosen = set(mutable)
    for k in mutable:
        if (
            tokens[k][1] == "["
            and k + 2 in chosen
            and tokens[k + 1][0] == "name"
            and tokens[k + 2][1] == "]"
            and not tokens[k + 1][1].isupper()
            and not tokens[k + 1][1].startswith("`")
        ):
            name = tokens[k + 1][1]
            return tokens[k + 1][2], tokens[k + 1][3], f"{name} + 1"
    return None


OPERATORS = [
    swap("==", "!="),
    swap("!=", "=="),
    swap("&&", "||"),
    swap("||", "&&"),
    swap("<", "<="),
    swap("<=", "<"),
    swap(">", ">="),
    swap(">=", ">"),
    ("+ 1 -> + 2, + -> -", plus),
    swap("-", "+"),
    literal("1'b1", "1'b0"),
    literal("1'b0", "1'b1"),
    remove("!"),
    remove("~"),
    ("[i] -> [i + 1]", index_step),
    swap("^", "|"),
    swap("&", "|"),
    swap("|", "&"),
]


def mutate(line):
    """The first operator that applies to the line, as (name, new line)."""
    code = line.split("//", 1)[0]
    result = analyse(code)
    if result is None:
        return None
    tokens, mutable, _, _ = result
    for name, apply in OPERATORS:
        hit = apply(tokens, mutable)
        if hit:
            start, end, replacement = hit
            return name, line[:start] + replacement + line[end:]
    return None


# ---------------------------------------------------------------------------
# classes

CONTROL_WORDS = {
    "state", "st", "fsm", "valid", "ready", "vld", "rdy", "cnt", "count",
    "counter", "busy", "done", "start", "en", "ena", "enable", "we", "re",
    "flag", "full", "empty", "last", "first", "req", "grant", "gnt", "ack",
    "stall", "go", "idle", "pend", "pending", "issue", "credit", "credits",
    "wait", "ptr", "fire", "hs", "take", "push", "pop", "room", "avail", "hit",
    "phase", "step", "run", "active", "open", "cancel", "err", "error", "lock",
    "owner", "turn", "beat", "beats", "left", "remain", "iter", "round", "kick",
    "drain", "flush", "hold", "block", "free", "alloc", "retire", "launch",
    "accept", "stop", "halt", "irq", "tick", "rr", "prio", "sel", "mask",
    "armed", "arm", "allow", "clear", "set", "ok", "can", "need", "hazard",
    "fatal", "abort", "write", "read", "drop", "inc", "dec", "drained",
    "timeout", "status", "toggle", "upper",
}


def is_control(lhs, condition):
    if condition:
        return True
    for name in lhs:
        words = name.lower().split("_")
        if any(word in CONTROL_WORDS for word in words):
            return True
    return False


# ---------------------------------------------------------------------------
# scan


def unit_of(path):
    return path.parent.name


def active_lines(lines):
    """Line numbers outside `ifdef branches that simulation does not compile."""
    stack = []
    active = []
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if stripped.startswith(("`ifdef", "`ifndef")):
            taken = stripped.startswith("`ifndef")
            stack.append(taken)
            continue
        if stripped.startswith("`else"):
            stack[-1] = not stack[-1]
            continue
        if stripped.startswith("`endif"):
            stack.pop()
            continue
        if all(stack):
            active.append(number)
    return set(active)


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        relative = path.relative_to(ROOT)
        if relative.parts[1] == "top":
            continue
        lines = path.read_text().splitlines()
        active = active_lines(lines)
        in_comment = False
        in_header = False
        in_declaration = False
        for number, line in enumerate(lines, 1):
            code = line
            if in_comment:
                if "*/" not in code:
                    continue
                code = code.split("*/", 1)[1]
                in_comment = False
            code = re.sub(r"/\*.*?\*/", "", code)
            if "/*" in code:
                code = code.split("/*", 1)[0]
                in_comment = True
            code = code.split("//", 1)[0].strip()
            if not code or number not in active:
                continue
            first = re.match(r"[`\w]+", code)
            first = first.group() if first else ""

            # module header and port list
            if first == "module":
                in_header = True
            if in_header:
                if re.search(r"\)\s*;", code):
                    in_header = False
                continue

            # declarations, including those spread over lines
            if in_declaration:
                in_declaration = not code.endswith(";")
                continue
            if first in DECLARATIONS and first not in ("else", "default", "begin", "end"):
                in_declaration = first not in ("always", "initial", "generate", "endgenerate",
                                               "endmodule", "end", "endfunction", "endcase",
                                               "endtask") and not code.endswith(";")
                continue
            if first.startswith("`"):
                continue

            # instances and their connection lists
            if code.startswith((".", ")", "(", "#")) or re.match(r"\w+\s*#?\s*\(", code) and first not in (
                "if", "case", "casez", "for", "while", "assign"
            ):
                continue
            if re.match(r"\w+\s+\w+\s*\(", code) and first not in ("else",):
                continue
            if first == "for" or SYSTEM_TASK.search(code):
                continue
            if re.fullmatch(r"(end|begin|else|default\s*:|:\s*\w+|\s)+(begin)?(\s*:\s*\w+)?", code):
                continue
            mutation = mutate(line)
            if mutation is None:
                continue
            result = analyse(line.split("//", 1)[0])
            _, _, lhs, condition = result
            rows.append(
                {
                    "file": str(relative),
                    "line": number,
                    "unit": unit_of(relative),
                    "class": "control" if is_control(lhs, condition) else "datapath",
                    "old": line,
                    "new": mutation[1],
                    "operator": mutation[0],
                }
            )
    return rows


def shuffled(rows, seed):
    """The rows in the order of one seeded shuf over their keys."""
    keys = "\n".join(f"{row['file']}:{row['line']}" for row in rows) + "\n"
    order = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<({stream(seed)})"],
        input=keys,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    by_key = {f"{row['file']}:{row['line']}": row for row in rows}
    return [by_key[key] for key in order]


def draw(rows, seed=SEED, live=()):
    """Rows that bring the live rows up to PER_CLASS of each class.

    For the first draw there are no live rows. A later draw counts the live
    rows against the unit caps and class quotas and fills the rest.
    """
    pools = {cls: shuffled([r for r in rows if r["class"] == cls], seed) for cls in ("control", "datapath")}
    taken = []
    count = {unit: 0 for unit in UNITS}
    quota = {"control": PER_CLASS, "datapath": PER_CLASS}
    for row in live:
        count[row["unit"]] = count.get(row["unit"], 0) + 1
        quota[row["class"]] -= 1

    def take(row):
        taken.append(row)
        count[row["unit"]] = count.get(row["unit"], 0) + 1
        quota[row["class"]] -= 1
        pools[row["class"]].remove(row)

    # two rows for every unit, one of each class where it has both
    for unit in UNITS:
        for cls in ("control", "datapath"):
            if count[unit] >= MIN_PER_UNIT or quota[cls] <= 0:
                continue
            pick = next((r for r in pools[cls] if r["unit"] == unit), None)
            if pick:
                take(pick)
        while count[unit] < MIN_PER_UNIT:
            spare = [r for cls in pools for r in pools[cls][:] if r["unit"] == unit and quota[cls] > 0]
            if not spare:
                sys.exit(f"unit {unit} has too few candidate lines")
            take(spare[0])

    # the rest in shuf order, capped per unit
    for cls in ("control", "datapath"):
        for row in list(pools[cls]):
            if quota[cls] <= 0:
                break
            if count.get(row["unit"], 0) < MAX_PER_UNIT:
                take(row)
    return taken


def test_of(row):
    unit = row["unit"]
    if unit == "common":
        unit = COMMON_TESTS[Path(row["file"]).name]
    return TESTS[unit]


def write_rows(out, rows, first):
    for number, row in enumerate(rows, first):
        fields = [f"m{number:02d}", row["file"], str(row["line"]), row["unit"], row["class"],
                  row["old"], row["new"], test_of(row), "not run", ""]
        if any("\t" in field for field in fields):
            sys.exit(f"tab in {row['file']}:{row['line']}")
        out.write("\t".join(fields) + "\n")


def add(rows):
    """Append rows to the table until PER_CLASS live rows of each class stand."""
    from run import locate_in, read_table, squeeze

    table = read_table()
    # a row that did not build has left the count like one whose line is gone
    live = [row for row in table if locate_in(ROOT, row) is not None and row["result"] != "build error"
            and row["unit"] not in COMPANION_UNITS]
    # A line that any row has drawn is never drawn again, nor a line with the
    # same text in that file, which the runner could not tell apart.
    drawn = {(row["file"], squeeze(row["old"])) for row in table}
    fresh = [row for row in rows if (row["file"], squeeze(row["old"])) not in drawn]
    first = max(int(row["id"][1:]) for row in table) + 1
    seed = f"sulmona-mutants-m{first:02d}"
    classes = {cls: sum(row["class"] == cls for row in live) for cls in ("control", "datapath")}
    print(f"{len(live)} live rows of {len(table)} ({classes['control']} control, "
          f"{classes['datapath']} datapath)")
    if len(live) >= 2 * PER_CLASS:
        print("nothing to draw")
        return
    added = draw(fresh, seed, live)
    added.sort(key=lambda r: (UNITS.index(r["unit"]), r["file"], r["line"]))
    with TABLE.open("a") as out:
        write_rows(out, added, first)
    print(f"{len(added)} rows m{first:02d} to m{first + len(added) - 1:02d} added with seed {seed}")


def add_unit(rows, unit, count):
    """Append count rows of a companion unit, half of each class, keyed by the first new id."""
    from run import read_table, squeeze

    table = read_table()
    if any(row["unit"] == unit for row in table):
        sys.exit(f"unit {unit} has rows already; its draw is made once")
    drawn = {(row["file"], squeeze(row["old"])) for row in table}
    fresh = [row for row in rows if row["unit"] == unit and (row["file"], squeeze(row["old"])) not in drawn]
    first = max(int(row["id"][1:]) for row in table) + 1
    seed = f"sulmona-mutants-m{first:02d}"
    added = []
    for cls in ("control", "datapath"):
        pool = shuffled([row for row in fresh if row["class"] == cls], seed)
        want = count // 2 if cls == "control" else count - count // 2
        if len(pool) < want:
            sys.exit(f"unit {unit} has {len(pool)} {cls} candidate lines, {want} wanted")
        added += pool[:want]
    added.sort(key=lambda r: (r["file"], r["line"]))
    with TABLE.open("a") as out:
        write_rows(out, added, first)
    print(f"{len(added)} rows m{first:02d} to m{first + len(added) - 1:02d} of {unit} added with seed {seed}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--add", action="store_true", help="add rows to the table in place of gone ones")
    parser.add_argument("--unit", choices=COMPANION_UNITS, help="draw the rows of a companion unit")
    parser.add_argument("--rows", type=int, default=4, help="rows to draw with --unit")
    args = parser.parse_args()

    rows = candidates()
    if args.list:
        for row in rows:
            print(f"{row['class']:8} {row['file']}:{row['line']}: {row['operator']}: {row['old'].strip()}")
        total = {cls: sum(r["class"] == cls for r in rows) for cls in ("control", "datapath")}
        print(f"{len(rows)} candidates, {total['control']} control, {total['datapath']} datapath")
        return
    if args.add:
        add([row for row in rows if row["unit"] not in COMPANION_UNITS])
        return
    if args.unit:
        add_unit(rows, args.unit, args.rows)
        return
    if TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; the draw is made once and later draws only add rows (--add)")

    drawn = draw(rows)
    drawn.sort(key=lambda r: (UNITS.index(r["unit"]), r["file"], r["line"]))
    with TABLE.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        write_rows(out, drawn, 1)
    print(f"{len(drawn)} rows written to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
