#!/usr/bin/env python3
"""Draws the mutant table: one-line RTL faults at random across the units (doc/test-plan.rst,
"Mutants"). Its output is dv/mutants/mutants.tsv.

Procedure. Candidate files: every rtl/<unit>/*.sv except rtl/pkg (shared definitions), the
generated register block and the technology models (EXCLUDED). Candidate lines: code outside
comments, `ifdef/`ifndef regions (assertions, cell instances), initial blocks, declarations,
loop headers, generate conditions and lines of constants only. A site is one operator or
constant of OPERATORS on a candidate line, outside [] selects. A line is control logic when it
assigns a register that its file resets, or that register's _nxt signal (the coding standard
resets control state and no datapath register), or when a part of a name in CONTROL_WORDS
names the signal it assigns (a struct field by its own name), a signal of its condition (if
lines) or a term of the one-bit condition it assigns (only &&, || and !); else it is datapath.
With random.Random(SEED), HALF lines of each class are drawn, every candidate line of the
class equally likely, then one site of the line uniformly. A fault that adds a message to
`verilator --lint-only -Wall` of its module at CONFIG is put aside and another line drawn.
Each mutant is located by file, exact original text and its occurrence among the file's
identical lines, never by line number alone.

  draw.py                write the table from the current tree (the draw, done once)
  draw.py --redraw ID    replace mutant ID, whose line has gone, by a new draw in the same unit
                         and class with random.Random(f"{SEED}:{ID}:<n>"), n = 1, 2, ... the
                         number of the redraw, recorded in the row with the commit of the tree
"""

import argparse
import random
import re
import subprocess
import sys
import tempfile
import shutil
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = 20261219
HALF = 15
CONFIG = "sensor_hub"
EXCLUDED = {
    "rtl/ctrl/pip_ctrl_regs.sv": "generated register block (PeakRDL)",
    "rtl/ctrl/pip_ctrl_regs_pkg.sv": "generated register block (PeakRDL)",
    "rtl/common/pip_fakeram_model.sv": "technology model of the kit's RAM macro",
    "rtl/common/pip_fakeregfile_model.sv": "technology model of the kit's register-file macro",
    "rtl/common/pip_icg.sv": "behavioural model of the kit's clock-gate cell",
}
# Control logic: FSMs, valid/ready, counters, pointers, arbitration, hazard checks. A name is
# control when one of its parts (split at "_", "." and digits; a trailing s dropped) is one of
# these words.
CONTROL_WORDS = set("""
    valid vld ready rdy state fsm busy stall wait kill killed flush commit cmt retire issue
    iss cnt count ctr ptr credit cred crd full empty push pop alloc free head tail pend pending
    grant gnt req arb age older oldest prio sel hz hazard raw war waw blk block ack start done
    last first live idle quiesce go hit match fire accept stop hold gate launch take emit en
    ena we re rst init run step open
""".split())
COLUMNS = ["id", "unit", "file", "line", "occurrence", "class", "original", "faulty", "bench",
           "tests", "drawn", "outcome", "resolution"]
# Replacements that keep the line's syntax and every width.
OPERATORS = {
    "==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
    "&&": "||", "||": "&&", "&": "|", "|": "&", "^": "&", "+": "-", "-": "+",
    "<<": ">>", ">>": "<<", "~": "", "1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0",
}
TOKEN_RE = re.compile(
    r"\s+|\"(?:\\.|[^\"])*\"|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]\b|\d[\d_]*|"
    r"[A-Za-z_$][\w$]*|::|\+:|-:|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|\+\+|--|"
    r"[-+*/%&|^~!<>=?:;,.(){}\[\]#@']")
DECL_RE = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|"
                     r"output|inout|genvar|import|module|endmodule|function|endfunction|"
                     r"automatic|for|case|unique|priority|default|assert|a_\w+\s*:)\b")
KEYWORDS = {"if", "else", "begin", "end", "assign", "return", "case", "default"}
OPERAND_END = re.compile(r"[\w$)\]}']$")


def units():
    return sorted(d.name for d in (ROOT / "rtl").iterdir() if d.is_dir() and d.name != "pkg")


def rtl_files(unit):
    files = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        if rel not in EXCLUDED:
            files.append(rel)
    return files


def code_part(line):
    return line.split("//", 1)[0]


def statement_targets(code, stmt):
    """Names that decide the class of a line: the assigned signal, or the condition's signals."""
    text = stmt.strip()
    m = re.match(r"^(?:end\s+)?(?:else\s+)?if\s*\((.*)", text)
    if m:
        return re.findall(r"[A-Za-z_][\w]*", m[1])
    m = re.match(r"^\.(\w+)\s*\(", text)
    if m:
        return [m[1]]
    m = re.match(r"^return\b", text)
    if m:
        return re.findall(r"[A-Za-z_][\w]*", text[6:])
    m = re.match(r"^(?:assign\s+)?(?:[\w', ]+:\s*)?([A-Za-z_][\w.]*)[\w.\[\]:+\- ]*(<=|=)(?!=)",
                 text)
    if m:
        # A one-bit condition (only &&, || and ! on named signals) is control logic when one
        # of its terms is.
        rhs = text[m.end():]
        if re.fullmatch(r"[\w.\[\]\s()!&|;]*", rhs) and not re.search(r"(?<!&)&(?!&)|(?<!\|)\|(?!\|)",
                                                                    rhs):
            return [m[1]] + re.findall(r"[A-Za-z_][\w]*", rhs)
        return [m[1]]
    return re.findall(r"[A-Za-z_][\w]*", code)


def line_sites(code):
    """Mutation sites of one line's code: (column, token, replacement)."""
    sites = []
    depth = 0  # inside [] selects
    prev = ""
    col = 0
    lhs_done = False
    for m in TOKEN_RE.finditer(code):
        tok = m.group(0)
        col = m.start()
        if tok.isspace():
            continue
        if tok == "[":
            depth += 1
        elif tok == "]":
            depth -= 1
        elif depth == 0 and tok in OPERATORS:
            binary = OPERAND_END.search(prev) is not None
            ok = True
            if tok in ("&", "|", "^", "+", "-", "<", ">", "<<", ">>", "<=", ">=") and not binary:
                ok = False  # reduction or unary operator
            if tok == "<=" and not lhs_done:
                ok = False  # the non-blocking assignment
                lhs_done = True
            if tok == "~" and binary:
                ok = False
            if ok:
                sites.append((col, tok, OPERATORS[tok]))
        if tok in ("=", "<=") and depth == 0:
            lhs_done = True
        prev = tok
    return sites


def reset_state(lines):
    """Names of the registers a file resets, with their _nxt signals: its control state (the
    coding standard resets control state and leaves datapath registers without reset)."""
    names = set()
    depth = None
    for text in lines:
        code = code_part(text).strip()
        m = re.match(r"^if\s*\(\s*!\s*i_rst_n\s*\)\s*(.*)$", code)
        if m and depth is None:
            if m[1].startswith("begin"):
                depth = 1
                continue
            code = m[1]
            depth = 0
        if depth is None:
            continue
        m = re.match(r"^([A-Za-z_]\w*)[\w.\[\]:+\- ]*<=", code)
        if m:
            names.add(m[1])
            if m[1].endswith("_r"):
                names.add(m[1][:-2] + "_nxt")
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            depth = None
    return names


def is_control(names, state):
    # A field of a struct is classed by its own name (o_rsp.valid, snap.offset), a register by
    # the name it is reset under.
    def words(name):
        return {w[:-1] if w.endswith("s") and len(w) > 3 else w
                for w in re.split(r"[_.\d]+", name.lower()) if w}
    return any(n.split(".")[0] in state or words(n.split(".")[-1]) & CONTROL_WORDS
               for n in names)


def candidates(unit):
    """Candidate lines of a unit: dicts with file, line number, text, occurrence and sites."""
    out = []
    for rel in rtl_files(unit):
        lines = (ROOT / rel).read_text().splitlines()
        state = reset_state(lines)
        seen = {}
        for text in lines:
            seen[text] = seen.get(text, 0) + 1
        occ = {}
        cond_depth = 0
        in_initial = False
        stmt = ""
        for num, text in enumerate(lines, 1):
            occ[text] = occ.get(text, 0) + 1
            code = code_part(text)
            s = code.strip()
            if re.match(r"^`(ifdef|ifndef)\b", s):
                cond_depth += 1
                continue
            if re.match(r"^`endif\b", s):
                cond_depth -= 1
                continue
            if re.match(r"^initial\b", s):
                in_initial = True
            start_of_stmt = stmt == ""
            stmt = stmt + " " + s if not start_of_stmt else s
            ends = s.endswith((";", "begin", "end", ")", ",")) or re.search(r"\bbegin\b", s)
            full = stmt
            if ends:
                stmt = ""
            if cond_depth or in_initial or not s:
                if in_initial and re.match(r"^end\b", s):
                    in_initial = False
                continue
            if DECL_RE.match(s):
                if not s.endswith(";"):
                    stmt = "decl"
                continue
            if full.startswith("decl"):
                if s.endswith(";"):
                    stmt = ""
                continue
            if re.search(r"\bbegin\s*:\s*\w", s) or "$error" in s or "$fatal" in s:
                continue  # generate conditions and elaboration checks
            names = re.findall(r"[A-Za-z_$][\w$]*", re.sub(r"\d*'\w+", "", code))
            if not [n for n in names if n not in KEYWORDS and not re.fullmatch(r"[A-Z_0-9]+", n)]:
                continue  # constants only (a parameter condition)
            sites = line_sites(code)
            if not sites:
                continue
            targets = statement_targets(code, full)
            cls = "control" if is_control(targets, state) else "datapath"
            out.append({"unit": unit, "file": rel, "line": num, "text": text,
                        "occurrence": f"{occ[text]}/{seen[text]}", "class": cls,
                        "sites": sites})
    return out


def faulty_text(cand, site):
    col, tok, rep = site
    return cand["text"][:col] + rep + cand["text"][col + len(tok):]


LINT_BASE = {}


def lint_msgs(tree, module):
    res = subprocess.run(["verilator", "--lint-only", "-Wall", "--top-module", module,
                          "lint/verilator.vlt", "-f", f"rtl/{CONFIG}.f"], cwd=tree,
                         capture_output=True, text=True)
    return {line for line in res.stderr.splitlines() if line.startswith("%")}


def lint_ok(cand, faulty):
    """The fault adds no Verilator -Wall message to the lint of its module (in a copy of rtl/)."""
    module = Path(cand["file"]).stem
    if module not in LINT_BASE:
        LINT_BASE[module] = lint_msgs(ROOT, module)
    tmp = Path(tempfile.mkdtemp(prefix="pipmut"))
    try:
        shutil.copytree(ROOT / "rtl", tmp / "rtl")
        shutil.copytree(ROOT / "lint", tmp / "lint")
        path = tmp / cand["file"]
        lines = path.read_text().splitlines(keepends=True)
        lines[cand["line"] - 1] = faulty + "\n"
        path.write_text("".join(lines))
        return lint_msgs(tmp, module) <= LINT_BASE[module]
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


# Bench of each unit (file name prefix -> bench; "" is the unit's default): the bench that
# instantiates the file's module. A module that only pip_top instantiates (rtl/ctrl, rtl/top,
# the cluster's scalar port) runs TOP_TESTS of top_vpu.
BENCHES = {
    "cluster": {"pip_fma": "fma", "pip_div": "div", "pip_fpmisc": "fpmisc", "pip_imul": "imul",
                "pip_cluster_sport": "top_vpu", "": "seq_cluster"},
    "common": {"pip_arb": "common_arb", "pip_lzc": "common_count",
               "pip_popcount": "common_count", "pip_credit": "common_credit",
               "pip_fifo": "common_fifo", "pip_ram": "common_ram",
               "pip_secded": "common_secded", "pip_skid": "common_skid"},
    "ctrl": {"": "top_vpu"}, "top": {"": "top_vpu"},
    "dec": {"": "dec"}, "hif": {"": "hif"}, "lsu": {"": "lsu"}, "perm": {"": "top_vpu"},
    "sched": {"": "sched"}, "seq": {"": "seq"}, "valu": {"": "valu"}, "vrf": {"": "vrf"},
    "wb": {"": "wb"},
}
# ctrl and clkgate are not among them: both fail on the unmutated tree (known issues).
TOP_TESTS = "directed,rand_s1,rand_mem,axi_errors,ordering,quiesce,rand_cluster_mix"
# The permute unit's mutants run the top-level permute tests: the unit bench (dv/tests/perm)
# checks the previous permute specification and fails on the unmutated tree (known issues).
PERM_TOP_TESTS = "rand_perm,rand_perm_mix,perm_ecc"
# Tests of a bench that fail on the unmutated tree (doc/known-issues.rst): never run.
SKIP_TESTS = {"seq_cluster": ["a1_random_s1"], "dec": ["kill"]}


def bench_of(unit, rel):
    name = Path(rel).stem
    table = BENCHES[unit]
    for prefix in sorted(table, key=len, reverse=True):
        if prefix and name.startswith(prefix):
            return table[prefix]
    if "" not in table:
        sys.exit(f"draw.py: no bench for {rel}")
    return table[""]


def tests_of(bench, unit=""):
    if bench == "top_vpu":
        return PERM_TOP_TESTS if unit == "perm" else TOP_TESTS
    skip = SKIP_TESTS.get(bench, [])
    return "all" if not skip else "all-" + ",".join(skip)


def pick(rng, pool, taken, drawn_id, rejects):
    """Draws one lint-clean fault from pool (candidate lines); returns a row."""
    while True:
        free = [c for c in pool if (c["file"], c["text"], c["occurrence"]) not in taken]
        if not free:
            sys.exit(f"draw.py: no candidate line left for {drawn_id}")
        cand = rng.choice(free)
        site = rng.choice(cand["sites"])
        taken.add((cand["file"], cand["text"], cand["occurrence"]))
        faulty = faulty_text(cand, site)
        if not lint_ok(cand, faulty):
            rejects.append(f"{cand['file']}:{cand['line']}: {faulty.strip()}")
            print(f"draw: lint rejects {cand['file']}:{cand['line']}: {faulty.strip()}")
            continue
        bench = bench_of(cand["unit"], cand["file"])
        return {"unit": cand["unit"], "file": cand["file"], "line": str(cand["line"]),
                "occurrence": cand["occurrence"], "class": cand["class"],
                "original": cand["text"], "faulty": faulty, "bench": bench,
                "tests": tests_of(bench, cand["unit"]), "outcome": "not run", "resolution": "-"}


def git_commit():
    return subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout.strip()


HEADER = """\
# Mutant table of `make mutants` (doc/test-plan.rst, "Mutants").
# These are DELIBERATE TEST FAULTS: each row is one line of the RTL with one operator or constant
# changed. They are planted only in copies of the tree under build/mutants/, never in rtl/, to
# show that the unit's tests fail on them. The draw is generated by dv/mutants/draw.py (seed
# {seed}, tree of commit {commit}, configuration {config}); outcome and resolution are written by
# dv/mutants/run.py --record from the last run of `make mutants`.
# Columns (tab-separated): {columns}
# original/faulty: the whole line, located by file, exact text and occurrence (k/n: k-th of the
# file's n identical lines); line: its number at the draw, for reading only. tests: all | all-<skipped,...>
# | <test,...> of the bench at {config}. drawn: commit and seed of the draw (or of a redraw).
"""


def write_table(rows, commit):
    with open(TABLE, "w") as fh:
        fh.write(HEADER.format(seed=SEED, commit=commit, config=CONFIG,
                               columns=" ".join(COLUMNS)))
        fh.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            fh.write("\t".join(row[c] for c in COLUMNS) + "\n")


def read_table():
    rows = []
    for num, line in enumerate(TABLE.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE.relative_to(ROOT)}:{num}: expected {len(COLUMNS)} fields")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--redraw", metavar="ID", help="replace the mutant ID by a new draw")
    opts = parser.parse_args()
    commit = git_commit()
    pools = {}
    for unit in units():
        for cand in candidates(unit):
            pools.setdefault(cand["class"], []).append(cand)
    if opts.redraw:
        rows = read_table()
        idx = next((i for i, r in enumerate(rows) if r["id"] == opts.redraw), None)
        if idx is None:
            sys.exit(f"draw.py: no mutant {opts.redraw} in the table")
        old = rows[idx]
        count = 1 + len(re.findall(r"redraw", old["drawn"]))
        rng = random.Random(f"{SEED}:{old['id']}:{count}")
        taken = {(r["file"], r["original"], r["occurrence"]) for r in rows}
        pool = [c for c in pools[old["class"]] if c["unit"] == old["unit"]]
        row = pick(rng, pool, taken, old["id"], [])
        row["id"] = old["id"]
        row["drawn"] = f"{commit} seed {SEED} redraw {count} (was {old['file']}:{old['line']})"
        rows[idx] = row
        first = re.search(r"tree of commit (\w+)", TABLE.read_text())
        write_table(rows, first[1] if first else commit)
        print(f"draw: {old['id']} redrawn: {row['file']}:{row['line']}: {row['faulty'].strip()}")
        return 0
    rng = random.Random(SEED)
    rows = []
    taken = set()
    rejects = []
    for cls in ("control", "datapath"):
        pool = sorted(pools[cls], key=lambda c: (c["file"], c["line"]))
        print(f"draw: {cls}: {len(pool)} candidate lines")
        for _ in range(HALF):
            row = pick(rng, pool, taken, cls, rejects)
            row["id"] = f"M{len(rows) + 1:02d}"
            row["drawn"] = f"{commit} seed {SEED}"
            rows.append(row)
    write_table(rows, commit)
    print(f"draw: {len(rows)} mutants, {len(rejects)} draws put aside by lint; "
          f"{TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
