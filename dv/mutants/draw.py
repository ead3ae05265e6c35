#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and pick one fault for each."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
WORK = ROOT / "build" / "mutants" / "draw"
FILE_LIST = "rtl/ty_pta.f"
COLUMNS = ["id", "file", "line", "kind", "operator", "test", "status", "old", "new"]

# Cheapest test that runs each unit
UNIT_TESTS = [
    (r"^rtl/cmd/", "unit/cmd"),
    (r"^rtl/axi/", "unit/axi"),
    (r"^rtl/build/", "unit/build"),
    (r"^rtl/hash/", "unit/hash"),
    (r"^rtl/qry/", "unit/qry"),
    (r"^rtl/kvc/", "unit/kvc"),
    (r"^rtl/dist/", "unit/topk"),
    (r"^rtl/topk/", "unit/topk"),
    (r"^rtl/attn/ty_fp_(add|mul|exp|recip)\.sv$", "unit/fp"),
    (r"^rtl/attn/", "unit/attn"),
    (r"^rtl/out/", "unit/out"),
    (r"^rtl/ty_pta_top\.sv$", "top/attn_k8_single_page"),
    (r"^rtl/common/ty_axil_slave\.sv$", "unit/cmd"),
]

# Cheapest test that runs each unit of Tychy-LHR, by its runner's name and one test of it
LHR_TESTS = [
    (r"^rtl/lhr/ty_lhr_ingest\.sv$", "hist/lhr_ingest"),
    (r"^rtl/lhr/ty_lhr_hist", "hist/lhr_hist"),
    (r"^rtl/lhr/ty_lhr_peak", "peak/peak_s1"),
    (r"^rtl/lhr/ty_lhr_range", "range/seed1"),
    (r"^rtl/lhr/ty_lhr_(regs|wr)\.sv$", "wr/seed1"),
    (r"^rtl/lhr/ty_lhr_top\.sv$", "top/basic"),
    (r"^rtl/common/ty_axil_slave\.sv$", "wr/seed1"),
]

# Cheapest test that runs each unit of Tychy-FPS, by its runner's name and one test of it
FPS_TESTS = [
    (r"^rtl/fps/ty_fps_vox", "vox/fps_vox"),
    (r"^rtl/fps/ty_fps_accum", "accum/accum_random"),
    (r"^rtl/fps/ty_fps_(store|lanes)", "lanes/fps_lanes_basic"),
    (r"^rtl/fps/ty_fps_regs\.sv$", "top/regmap"),
    (r"^rtl/fps/ty_fps_(ctl|rd|wr|top)\.sv$", "top/smoke"),
    (r"^rtl/common/ty_axil_slave\.sv$", "top/regmap"),
]

HEADER = (
    "# Mutation table of Tychy-PTA\n"
    "#\n"
    "# Every row is a deliberate test bug: one changed RTL line that\n"
    "# dv/mutants/run_mutants.py applies to a copy of the RTL under\n"
    "# build/mutants/<id>/. The RTL in rtl/ never carries these faults.\n"
    "# Rows are only added. A row that does not build or whose line is gone\n"
    "# stays here with that status and its reason, and a waived survivor\n"
    "# has status 'waived: REASON'. Columns are separated by tabs.\n"
    "#\n")

LHR_HEADER = (
    "# Mutation table of Tychy-LHR\n"
    "#\n"
    "# Every row is a deliberate test bug: one changed RTL line that\n"
    "# dv/mutants/run_mutants.py --block lhr applies to a copy of the RTL under\n"
    "# build/mutants/lhr/<id>/. The RTL in rtl/ never carries these faults.\n"
    "# Rows are only added. A row that does not build or whose line is gone\n"
    "# stays here with that status and its reason. A waived survivor has\n"
    "# status 'waived: REASON', and a survivor proved equivalent has status\n"
    "# 'equivalent: REASON' naming its proof in dv/mutants/proofs.\n"
    "# Columns are separated by tabs.\n"
    "#\n")

FPS_HEADER = (
    "# Mutation table of Tychy-FPS\n"
    "#\n"
    "# Every row is a deliberate test bug: one changed RTL line that\n"
    "# dv/mutants/run_mutants.py --block fps applies to a copy of the RTL under\n"
    "# build/mutants/fps/<id>/. The RTL in rtl/ never carries these faults.\n"
    "# Rows are only added. A row that does not build or whose line is gone\n"
    "# stays here with that status and its reason. A waived survivor has\n"
    "# status 'waived: REASON', and a survivor proved equivalent has status\n"
    "# 'equivalent: REASON' naming its proof in dv/mutants/proofs.\n"
    "# Columns are separated by tabs.\n"
    "#\n")

# Each block's file list, table, draw folder, row prefix, tests and header
BLOCKS = {
    "pta": (FILE_LIST, TABLE, WORK, "M", UNIT_TESTS, HEADER),
    "lhr": ("rtl/ty_lhr.f", ROOT / "dv" / "lhr" / "mutants.txt",
            ROOT / "build" / "mutants" / "lhr" / "draw", "L", LHR_TESTS, LHR_HEADER),
    "fps": ("rtl/ty_fps.f", ROOT / "dv" / "fps" / "mutants.txt",
            ROOT / "build" / "mutants" / "fps" / "draw", "F", FPS_TESTS, FPS_HEADER),
}

# Name parts that mark a signal as control
CONTROL_WORDS = {
    "state", "st", "fsm", "valid", "vld", "ready", "rdy", "count", "cnt", "ptr", "wptr", "rptr",
    "head", "tail", "busy", "done", "last", "first", "full", "empty", "flag", "err", "error",
    "abort", "pending", "start", "stop", "pop", "push", "take", "fire", "go", "hold", "stall",
    "en", "enable", "grant", "ack", "irq", "credit", "credits", "outstanding", "clear", "flush",
    "idle", "phase", "pick", "sel", "wait", "run", "active", "mode", "pass", "step", "beat",
    "beats", "index", "idx", "level", "used", "lock", "pin", "hit", "miss", "match", "alloc",
    "free", "evict", "retry", "seq", "room", "avail", "kick", "issue", "issued", "stage", "turn",
    "round", "left", "remain", "inflight", "num", "capped", "overflow", "status", "load", "halted",
    "released", "finished", "finish", "fault", "retire", "cycles", "cap", "drain", "written", "we", "inc", "resume",
}

# Name fragments that mark control inside a longer word (awready, bvalid)
CONTROL_PARTS = ("valid", "ready", "state", "count", "cnt", "ptr", "busy", "done", "last",
                 "fire", "abort", "pending", "flush", "start", "held", "full", "empty", "idle",
                 "enable", "lock", "grant", "credit", "stall", "resume", "release")

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "var", "function", "task",
    "endfunction", "endtask", "struct", "enum", "union", "import", "export", "package",
    "endpackage", "module", "endmodule", "interface", "modport", "real", "string",
}
SKIP_WORDS = {"assert", "assume", "cover", "property", "endproperty", "sequence",
              "endsequence", "initial", "final"}
STATEMENT_WORDS = {"assign", "if", "else", "end", "begin", "case", "unique", "priority",
                   "return", "for", "always_ff", "always_comb", "always", "default"}
OPERAND_END = re.compile(r"[\w)\]}']")
TYPE_RE = re.compile(r"\}\s*(\w+)\s*;|typedef\s+[^;{]*?(\w+)\s*;")


def git_show(rev, path):
    return subprocess.run(["git", "show", f"{rev}:{path}"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout


def random_source(seed, label, size=1 << 20):
    """Write a fixed byte stream for shuf's --random-source."""
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{seed}-{re.sub(r'[^A-Za-z0-9]+', '_', label)}.bin"
    path.write_bytes(hashlib.shake_256(f"{seed}:{label}".encode()).digest(size))
    return path


def shuf(items, count, source):
    text = "".join(item + "\n" for item in items)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def strip_comments(lines):
    """Return each line's code with comments and strings blanked out."""
    code = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = end + 2
                continue
            if line.startswith("//", i):
                break
            if line.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) - 1 if end < 0 else end
                out.append('"' + " " * (end - i - 1) + '"')
                i = end + 1
                continue
            out.append(line[i])
            i += 1
        code.append("".join(out).rstrip())
    return code


def depths(code):
    """Paren and bracket depth before each character."""
    paren, bracket = [], []
    p = b = 0
    for ch in code:
        paren.append(p)
        bracket.append(b)
        if ch in "({":
            p += 1
        elif ch in ")}":
            p -= 1
        elif ch == "[":
            b += 1
        elif ch == "]":
            b -= 1
    return paren, bracket


def prev_char(code, pos):
    j = pos - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return code[j] if j >= 0 else ""


def matching(code, pos, open_ch, close_ch):
    depth = 0
    for j in range(pos, len(code)):
        if code[j] == open_ch:
            depth += 1
        elif code[j] == close_ch:
            depth -= 1
            if depth == 0:
                return j
    return -1


def ternary_sites(code, start):
    """Swap the arms of a ?: whose both arms lie on this line."""
    sites = []
    for q in range(start, len(code)):
        if code[q] != "?":
            continue
        depth = 0
        nested = 0
        colon = -1
        for j in range(q + 1, len(code)):
            ch = code[j]
            if ch in "([{":
                depth += 1
            elif ch in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and ch == "?":
                nested += 1
            elif depth == 0 and ch == ":":
                if nested:
                    nested -= 1
                else:
                    colon = j
                    break
        if colon < 0:
            continue
        depth = 0
        end = -1
        for j in range(colon + 1, len(code)):
            ch = code[j]
            if ch in "([{":
                depth += 1
            elif ch in ")]}":
                depth -= 1
                if depth < 0:
                    end = j
                    break
            elif depth == 0 and ch in ";,?":
                end = j if ch != "?" else -1
                break
        if end < 0:
            continue
        arm_a = code[q + 1:colon].strip()
        arm_b = code[colon + 1:end].strip()
        if not arm_a or not arm_b or arm_a == arm_b:
            continue
        new = code[:q + 1] + " " + arm_b + " : " + arm_a + code[end:]
        if code[end] in ";,":
            new = code[:q + 1] + " " + arm_b + " : " + arm_a + code[end:]
        sites.append(("?: arms swapped", new))
    return sites


def index_sites(code, start):
    sites = []
    for pos in range(start, len(code)):
        if code[pos] != "[" or not re.match(r"[\w\]]", prev_char(code, pos) or " "):
            continue
        if pos > 0 and code[pos - 1] == " ":
            continue
        end = matching(code, pos, "[", "]")
        if end < 0:
            continue
        inner = code[pos + 1:end]
        inner_paren, inner_bracket = depths(inner)
        if any(ch == ":" and inner_paren[i] == 0 and inner_bracket[i] == 0
               for i, ch in enumerate(inner)):
            continue
        if not inner.strip():
            continue
        new = code[:pos + 1] + inner + " + 1" + code[end:]
        sites.append(("index +1", new))
    return sites


OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "!=", "any"),
    ("!= to ==", r"!=(?!=)", "==", "any"),
    ("< to <=", r"(?<![<])<(?![<=])", "<=", "any"),
    ("<= to <", r"(?<![<])<=", "<", "paren"),
    ("> to >=", r"(?<![->=>])>(?![>=])", ">=", "any"),
    (">= to >", r"(?<![>])>=", ">", "any"),
    ("+ to -", r"(?<![+])\+(?![+:=])", "-", "binary"),
    ("- to +", r"(?<![-])-(?![-:>=])", "+", "binary"),
    ("&& to ||", r"&&", "||", "any"),
    ("|| to &&", r"\|\|", "&&", "any"),
    ("& to |", r"(?<![&])&(?![&=])", "|", "binary"),
    ("| to &", r"(?<![|])\|(?![|=\->])", "&", "binary"),
    ("^ to |", r"(?<![~])\^(?![~])", "|", "binary"),
    ("<< to >>", r"(?<![<])<<(?![<=])", ">>", "any"),
    (">> to <<", r"(?<![>])>>(?![>=])", "<<", "any"),
    ("! dropped", r"!(?!=)", "", "any"),
    ("~ dropped", r"~(?![&|^])", "", "unary"),
    ("1'b0 to 1'b1", r"(?<![\w'])1'b0\b", "1'b1", "any"),
    ("1'b1 to 1'b0", r"(?<![\w'])1'b1\b", "1'b0", "any"),
    ("'0 to '1", r"(?<![\w'])'0\b", "'1", "any"),
    ("'1 to '0", r"(?<![\w'])'1\b", "'0", "any"),
]


def operator_sites(code, start):
    """Every (operator, new code) that applies at or after column start."""
    paren, bracket = depths(code)
    sites = []
    for name, pattern, repl, where in OPERATORS:
        for match in re.finditer(pattern, code):
            pos = match.start()
            if pos < start:
                continue
            if where == "paren" and paren[pos] == 0:
                continue
            if where == "binary":
                if bracket[pos] > 0 or not OPERAND_END.match(prev_char(code, pos) or " "):
                    continue
            if where == "unary" and OPERAND_END.match(prev_char(code, pos) or " "):
                continue
            sites.append((name, code[:pos] + repl + code[match.end():]))
    sites += ternary_sites(code, start)
    sites += index_sites(code, start)
    return sites


def first_word(code):
    match = re.match(r"\s*(\w+)", code)
    return match.group(1) if match else ""


def is_declaration(code, type_names):
    word = first_word(code)
    if word in DECL_WORDS:
        return True
    if word in STATEMENT_WORDS:
        return False
    # User type followed by a name: addr_t [1:0] coord_block;
    match = re.match(r"\s*(\w+)(::\w+)?\s*(\[[^\]]*\]\s*)*\s+(\w+)", code)
    return bool(match) and (word in type_names or word.endswith("_t") or word.endswith("_e"))


def signal_shapes(code_lines):
    """Packed and unpacked dimension counts of each logic signal, and enum-typed names."""
    shapes = {}
    enums = set()
    for code in code_lines:
        match = re.match(r"\s*(?:logic|bit|wire|reg)\b\s*(?:signed\s*)?((?:\[[^\]]*\]\s*)*)(.*);",
                         code)
        if match:
            packed = len(re.findall(r"\[", match.group(1)))
            for name, unpacked in re.findall(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)", match.group(2)):
                shapes[name] = (packed, len(re.findall(r"\[", unpacked)))
            continue
        match = re.match(r"\s*(\w+_e|\w*state\w*_t)\s+((?:\w+\s*,\s*)*\w+)\s*;", code)
        if match:
            enums |= {n.strip() for n in match.group(2).split(",")}
    return shapes, enums


def is_one_bit(lhs, shapes, enums):
    match = re.match(r"\s*(\w+)((?:\s*\[[^\[\]]*(?:\[[^\]]*\][^\[\]]*)*\])*)\s*(\.|$)", lhs)
    if not match:
        return False
    name, selects = match.group(1), match.group(2)
    if name in enums:
        return True
    if name not in shapes or match.group(3) == ".":
        return False
    groups = re.findall(r"\[([^\[\]]*(?:\[[^\]]*\][^\[\]]*)*)\]", selects)
    if any(":" in g for g in groups):
        return False
    packed, unpacked = shapes[name]
    return len(groups) == packed + unpacked


def classify(code, statement_lhs, shapes=None, enums=None):
    """Control for a branch condition, a one-bit or state signal or a control name."""
    word = first_word(code)
    if word in {"if", "case", "unique", "priority"} or re.match(r"\s*end\s+else\s+if\b", code) \
            or re.match(r"\s*else\s+if\b", code):
        return "control"
    if re.match(r"\s*\w+\s*:\s*if\b", code):
        return "control"
    if statement_lhs and is_one_bit(statement_lhs, shapes or {}, enums or set()):
        return "control"
    names = statement_lhs.lower()
    while re.search(r"\[[^\[\]]*\]", names):
        names = re.sub(r"\[[^\[\]]*\]", " ", names)
    parts = {p for p in re.split(r"[^a-z0-9]+|_", names) if p}
    if parts & CONTROL_WORDS or any(word in names for word in CONTROL_PARTS):
        return "control"
    return "datapath"


def assignment_lhs(code):
    body = re.sub(r"^\s*(assign\s+|\w+\s*:\s*)", "", code)
    body = re.sub(r"^\s*for\s*\(.*?\)\s*", "", body)
    paren, bracket = depths(body)
    for match in re.finditer(r"(<=|(?<![=!<>])=(?!=))", body):
        if paren[match.start()] == 0 and bracket[match.start()] == 0:
            return body[:match.start()]
    return ""


def candidates(path, text, type_names):
    """Lines of one file where an operator applies, with their kind and sites."""
    lines = text.splitlines()
    code_lines = strip_comments(lines)
    shapes, enums = signal_shapes(code_lines)
    result = []
    cond_depth = 0
    in_header = False
    header_paren = 0
    in_assert = False
    statement_lhs = ""
    continuing = False
    for number, (raw, code) in enumerate(zip(lines, code_lines), 1):
        stripped = code.strip()

        # Preprocessor blocks hold assertions and simulation-only code
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            cond_depth += 1
            continue
        if re.match(r"`endif\b", stripped):
            cond_depth -= 1
            continue
        if cond_depth or stripped.startswith("`") or not stripped:
            continue

        # Module header and port list
        if re.match(r"(module|package|interface)\b", stripped):
            in_header = True
            header_paren = 0
        if in_header:
            header_paren += code.count("(") - code.count(")")
            if header_paren == 0 and (re.search(r"\)\s*;$", stripped)
                                      or re.match(r"module\s+\w+\s*;", stripped)):
                in_header = False
            continue

        # Assertions
        if in_assert or first_word(code) in SKIP_WORDS or re.match(r"\w+\s*:\s*assert\b", stripped):
            in_assert = not stripped.endswith(";")
            continue
        if re.match(r"\w+\s*:\s*$", stripped):
            continue

        # Declarations, named port connections and generate constructs
        ends = stripped.endswith((";", "begin", "end", "endcase")) or re.search(
            r"begin\s*:\s*\w+$", stripped)
        if not continuing:
            if is_declaration(code, type_names) or stripped.startswith(".") or \
                    re.search(r"begin\s*:\s*g_\w+$", stripped) or \
                    re.match(r"(\w+\s*#\s*\(|\)\s*\w+\s*\(|\w+\s+u_\w+\s*\()", stripped):
                statement_lhs = ""
                continuing = not ends and not stripped.startswith(".")
                continue
            statement_lhs = assignment_lhs(code)
        elif first_word(code) in DECL_WORDS or stripped.startswith("."):
            continuing = not ends
            continue
        continuing = not ends

        # Loop headers are left alone; a body on the same line is used
        start = 0
        match = re.match(r"\s*for\s*\(", code)
        if match:
            close = matching(code, match.end() - 1, "(", ")")
            if close < 0:
                continue
            start = close + 1
            statement_lhs = assignment_lhs(code[start:])

        sites = operator_sites(code, start)
        if not sites or not raw.startswith(code):
            continue
        kind = classify(code[start:] if start else code, statement_lhs, shapes, enums)
        result.append((path, number, raw, kind, sites))
    return result


def design_files(rev, shared=()):
    """Units of the file list, or only the named shared files of rtl/common in it."""
    listed = []
    for line in git_show(rev, FILE_LIST).splitlines():
        line = line.strip()
        if not line or line.startswith(("//", "#", "+", "-")):
            continue
        listed.append(line)
    for path in shared:
        if not path.startswith("rtl/common/") or path.endswith("_pkg.sv"):
            raise SystemExit(f"{path}: --shared takes only files of rtl/common")
        if path not in listed:
            raise SystemExit(f"{path} is not in {FILE_LIST}")
    if shared:
        return list(dict.fromkeys(shared))
    return [p for p in listed if not p.endswith("_pkg.sv") and not p.startswith("rtl/common/")]


def test_for(path):
    for pattern, test in UNIT_TESTS:
        if re.search(pattern, path):
            return test
    raise SystemExit(f"no test is named for {path}")


def read_table():
    rows = []
    if not TABLE.is_file():
        return rows
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="pta",
                        help="block whose file list and table are used")
    parser.add_argument("--seed", required=True, help="seed of shuf's random source")
    parser.add_argument("--count", type=int, default=30, help="lines to draw, half control")
    parser.add_argument("--rev", default="HEAD", help="committed revision to draw from")
    parser.add_argument("--add", action="store_true",
                        help="append a new draw to an existing table")
    parser.add_argument("--shared", action="append", default=[], metavar="FILE",
                        help="draw only from this file of rtl/common, which draws otherwise leave out")
    parser.add_argument("--pools", action="store_true",
                        help="write the candidate lines to build/mutants/draw and stop")
    args = parser.parse_args()

    # Select the block
    global FILE_LIST, TABLE, WORK, UNIT_TESTS
    FILE_LIST, TABLE, WORK, prefix, UNIT_TESTS, header = BLOCKS[args.block]

    existing = read_table()
    if existing and not args.add and not args.pools:
        print(f"{TABLE.relative_to(ROOT)} exists; later draws only add rows (--add)")
        return 1
    if args.count % 2:
        print("the count must be even, to split control and datapath equally")
        return 1

    # Collect candidate lines from the committed design
    rev = subprocess.run(["git", "rev-parse", args.rev], cwd=ROOT, check=True,
                         capture_output=True, text=True).stdout.strip()
    files = design_files(rev, args.shared)
    texts = {path: git_show(rev, path) for path in files}
    type_names = set()
    for path in [p for p in git_show(rev, FILE_LIST).split() if p.endswith("_pkg.sv")] + files:
        text = texts.get(path) or git_show(rev, path)
        type_names |= {n for pair in TYPE_RE.findall(text) for n in pair if n}
    taken = {(row["file"], int(row["line"])) for row in existing}
    pools = {"control": [], "datapath": []}
    sites = {}
    for path in files:
        for _, number, raw, kind, line_sites in candidates(path, texts[path], type_names):
            if (path, number) in taken:
                continue
            key = f"{path}:{number}"
            pools[kind].append(key)
            sites[key] = (raw, line_sites)
    WORK.mkdir(parents=True, exist_ok=True)
    for kind, keys in pools.items():
        (WORK / f"{kind}.txt").write_text("".join(
            f"{k}\t{sites[k][0].strip()}\n" for k in keys))
        print(f"{kind}: {len(keys)} candidate lines in {len(files)} files", flush=True)
    if args.pools:
        return 0

    # Draw the lines, then one fault on each
    drawn = []
    for kind in ("control", "datapath"):
        source = random_source(args.seed, kind)
        for key in shuf(pools[kind], args.count // 2, source):
            drawn.append((kind, key))
    order = {path: i for i, path in enumerate(files)}
    drawn.sort(key=lambda d: (order[d[1].rsplit(":", 1)[0]], int(d[1].rsplit(":", 1)[1])))

    rows = []
    next_id = len(existing) + 1
    for kind, key in drawn:
        path, number = key.rsplit(":", 1)
        raw, line_sites = sites[key]
        labels = [f"{i}" for i in range(len(line_sites))]
        choice = int(shuf(labels, 1, random_source(args.seed, key))[0])
        operator, new_code = line_sites[choice]
        # Keep a trailing comment, so the new line differs from the old only by the fault
        tail = raw.rstrip()[len(strip_comments([raw])[0]):]
        old = raw.strip()
        new = (new_code + tail).strip()
        rows.append({"id": f"{prefix}{next_id:02d}", "file": path, "line": number, "kind": kind,
                     "operator": operator, "test": test_for(path), "status": "active",
                     "old": old, "new": new})
        next_id += 1

    # Write the table, or append to it
    block = f" --block {args.block}" if args.block != "pta" else ""
    shared = "".join(f" --shared {path}" for path in args.shared)
    command = f"python3 dv/mutants/draw.py{block}{shared} --seed {args.seed} --count {args.count}" + \
        (f" --rev {args.rev}" if args.rev != "HEAD" else "") + (" --add" if args.add else "")
    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True,
                                  text=True).stdout.splitlines()[0]
    with open(TABLE, "a" if existing else "w") as out:
        if not existing:
            out.write(header)
        out.write(f"# Draw: {command}\n")
        out.write(f"# Drawn from commit {rev} with {shuf_version}\n")
        if not existing:
            out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    for row in rows:
        print(f"{row['id']} {row['kind']:8} {row['file']}:{row['line']} {row['operator']}")
    print(f"{len(rows)} rows written to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
