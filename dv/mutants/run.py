#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv (doc/test-plan.rst, "Mutants"); `make mutants`.

  run.py check        parse the table, find every original line exactly as recorded and
                      check that each can be guarded
  run.py list         <id>:<bench> of every mutant (for make)
  run.py build        mutant schemata: one copy of rtl/ (build/mutants/src, dv/ and lint/
                      linked) holding every mutant behind a run-time guard, each bench with
                      mutants built once from it (dv/run_tests.py --src-root, -O1); the
                      mutants' tests run there with no mutant selected, the unmutated design:
                      they must pass, and their run times give each test's time-out
  run.py one ID       the mutant's tests on its bench's simulator with +pip_mutant=ID, the
                      test that killed it last time first, then the shortest, until the first
                      failure
  run.py summary      the table with this run's outcomes (build/mutants/mutants.tsv), the
                      survivors and `mutants: N killed, N survived, N equivalent, N waived`;
                      fails on a survivor neither proved equivalent nor waived, on more than
                      two waivers or on a missing result
  run.py summary --record   also writes this run's outcomes into dv/mutants/mutants.tsv
  run.py summary --no-proofs   runs no equivalence proof (their survivors count as survived)

Killed: some test fails. A time-out (5 times the test's run time on the unmutated copy, at
least 60 s) is not a kill. The build goes through dv/run_tests.py at CONFIG and takes part in
make's jobserver under make -jN; each `one` runs its tests one after another in one job slot.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import types
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv"))
import draw  # noqa: E402  (table format)
import run_tests  # noqa: E402  (benches and tests lists)

CONFIG = draw.CONFIG
TIMEOUT_FACTOR = 5
TIMEOUT_MIN = 60.0
MAX_WAIVED = 2
RESULT_RE = re.compile(r"^(PASS|FAIL|XPASS|XFAIL) (\S+) ([\d.]+) s(?:: (.*))?$")


def fail(msg):
    print(f"mutants: {msg}", flush=True)
    sys.exit(1)


def read_rows():
    """The table's rows; every malformed line is an error."""
    errors = []
    rows = []
    ids = set()
    try:
        lines = draw.TABLE.read_text().splitlines()
    except OSError as exc:
        fail(f"cannot read {draw.TABLE}: {exc}")
    header = False
    for num, line in enumerate(lines, 1):
        where = f"{draw.TABLE.relative_to(ROOT)}:{num}"
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == draw.COLUMNS:
            header = True
            continue
        if len(fields) != len(draw.COLUMNS) or not header:
            errors.append(f"{where}: cannot parse (expected the header, then "
                          f"{len(draw.COLUMNS)} tab-separated fields)")
            continue
        row = dict(zip(draw.COLUMNS, fields))
        bad = []
        if not re.fullmatch(r"M\d\d", row["id"]) or row["id"] in ids:
            bad.append("id")
        if row["class"] not in ("control", "datapath"):
            bad.append("class")
        if not re.fullmatch(r"(\d+)/(\d+)", row["occurrence"]):
            bad.append("occurrence")
        if not row["file"].startswith("rtl/") or row["file"] in draw.EXCLUDED:
            bad.append("file")
        if row["original"] == row["faulty"]:
            bad.append("faulty (same as original)")
        if not re.fullmatch(r"all(-[\w,]+)?|[\w,]+", row["tests"]):
            bad.append("tests")
        if not re.fullmatch(r"-|test .+|equivalent: \w+|waived: .+", row["resolution"]):
            bad.append("resolution")
        if bad:
            errors.append(f"{where}: bad field(s): {', '.join(bad)}")
            continue
        ids.add(row["id"])
        rows.append(row)
    if not rows and not errors:
        errors.append(f"{draw.TABLE.relative_to(ROOT)}: no mutant")
    for err in errors:
        print(f"ERROR {err}")
    if errors:
        fail(f"{len(errors)} table error(s)")
    return rows


def locate(row, root):
    """Line index of the mutant's original line in root's copy of its file, or an error."""
    path = root / row["file"]
    if not path.is_file():
        return None, f"{row['id']}: {row['file']} not found"
    lines = path.read_text().splitlines()
    k, n = (int(x) for x in row["occurrence"].split("/"))
    hits = [i for i, text in enumerate(lines) if text == row["original"]]
    if len(hits) != n or not 1 <= k <= n:
        return None, (f"{row['id']}: original line found {len(hits)} times in {row['file']}, "
                      f"recorded {n} (draw a replacement: dv/mutants/draw.py --redraw "
                      f"{row['id']})")
    return hits[k - 1], None


def selected_tests(row):
    """Test ids of the mutant's bench at CONFIG."""
    errors = []
    benches = {b.name: b for b in run_tests.read_benches(errors)}
    if row["bench"] not in benches:
        fail(f"{row['id']}: no bench {row['bench']}")
    names = [t for t, cfgs, _ in benches[row["bench"]].tests if CONFIG in cfgs]
    spec = row["tests"]
    if spec == "all" or spec.startswith("all-"):
        skip = spec[4:].split(",") if spec.startswith("all-") else []
        missing = [t for t in skip if t not in names]
        chosen = [t for t in names if t not in skip]
    else:
        missing = [t for t in spec.split(",") if t not in names]
        chosen = [t for t in spec.split(",") if t in names]
    if missing:
        fail(f"{row['id']}: no test {', '.join(missing)} in {row['bench']} at {CONFIG}")
    # A test listed as failing in doc/known-issues.rst fails on the unmutated design, so it
    # cannot judge a mutant: it is left out (and named by `run.py build`).
    errors = []
    known = run_tests.read_known_issues(errors)
    if errors:
        fail(f"doc/known-issues.rst: {errors[0]}")
    ids = [f"{CONFIG}/{row['bench']}/{t}" for t in chosen]
    return [t for t in ids if run_tests.known_reason(known, t) is None]


def runner(build_dir, tests, extra, log):
    """dv/run_tests.py on the given tests; returns {test id: (state, seconds, detail)}."""
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--config", CONFIG,
           "--build-dir", str(build_dir), *extra]
    for tid in tests:
        cmd += ["--test", tid]
    # Under make the jobserver decides (its pipe descriptors, if any, are passed on); outside
    # make one slot of its own.
    auth = re.search(r"--jobserver-auth=(\d+),(\d+)", os.environ.get("MAKEFLAGS", ""))
    fds = tuple(int(x) for x in auth.groups()) if auth else ()
    if "--jobserver-auth" not in os.environ.get("MAKEFLAGS", ""):
        cmd += ["-j", "1"]
    with open(log, "w") as fh:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, pass_fds=fds)
        fh.write(proc.stdout)
    results = {}
    build_failed = None
    for line in proc.stdout.splitlines():
        m = RESULT_RE.match(line)
        if m:
            results[m[2]] = (m[1], float(m[3]), m[4] or "")
        elif line.startswith("SKIP "):
            results[line.split()[1].rstrip(":")] = ("SKIP", 0.0, "")
        elif line.startswith("BUILD FAILED"):
            build_failed = line
        elif line.startswith("ERROR"):
            fail(f"runner: {line} ({log})")
    return results, build_failed


def cmd_check(_opts):
    rows = read_rows()
    errors = [err for row in rows for err in [locate(row, ROOT)[1]] if err]
    for err in errors:
        print(f"ERROR {err}")
    if errors:
        fail(f"{len(errors)} mutant(s) not found as recorded in the tree")
    for row in rows:
        selected_tests(row)
        if guarded(row, row["original"]) is None:
            fail(f"{row['id']}: no guard for the line (fault outside the right-hand side of "
                 f"an assignment or return)")
    print(f"mutants: table of {len(rows)} mutants parsed, every original line found")


def cmd_list(_opts):
    rows = read_rows()
    print(" ".join(f"{r['id']}:{r['bench']}" for r in rows))


def guarded(row, text):
    """The mutant's line behind its run-time guard (mutant schemata): the right-hand side of
    its assignment (or return) becomes `(pip_mut_pkg::sel == N) ? (faulty) : (original)`, so
    the copy runs the original unless the simulator gets +pip_mutant=M<N>."""
    orig, faulty = row["original"], row["faulty"]
    if text != orig:
        return None
    code = orig.split("//", 1)[0].rstrip()
    depth = 0
    op = None
    for m in draw.TOKEN_RE.finditer(code):
        tok = m.group(0)
        if tok in "([{":
            depth += 1
        elif tok in ")]}":
            depth -= 1
        elif depth == 0 and tok in ("=", "<=", "return"):
            op = m.end()
            break
    tail = len(code) - len(code.rstrip(";")) if code.endswith(";") else None
    if op is None or tail != 1:
        return None
    fcode = faulty.split("//", 1)[0].rstrip()
    # The fault must lie in the right-hand side, which both lines then share around it.
    if fcode[:op] != code[:op] or not fcode.endswith(";"):
        return None
    rhs_o, rhs_f = code[op:-1].strip(), fcode[op:-1].strip()
    num = int(row["id"][1:])
    return f"{code[:op]} (pip_mut_pkg::sel == {num}) ? ({rhs_f}) : ({rhs_o});"


MUT_PKG = """// Generated by dv/mutants/run.py (mutant schemata, doc/test-plan.rst "Mutants"),
// only in the mutants' copy of the tree, never in rtl/. sel is N of +pip_mutant=M<N>, else 0.
package pip_mut_pkg;
  function automatic int unsigned active_id();
    int unsigned v;
    if (!$value$plusargs("pip_mutant=M%d", v)) v = 0;
    return v;
  endfunction
  int unsigned sel = active_id();
endpackage
"""


def schemata(rows, src):
    """Copies rtl/ to src/rtl with every mutant of rows behind its guard; dv/ and lint/ linked."""
    shutil.rmtree(src, ignore_errors=True)
    src.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", src / "rtl")
    for name in ("dv", "lint"):
        (src / name).symlink_to(ROOT / name)
    for row in rows:
        idx, err = locate(row, src)
        if err:
            fail(err)
        path = src / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        line = guarded(row, lines[idx].rstrip("\n"))
        if line is None:
            fail(f"{row['id']}: no guard for the line (fault outside the right-hand side of an "
                 f"assignment or return)")
        lines[idx] = line + "\n"
        path.write_text("".join(lines))
    (src / "rtl" / "pip_mut_pkg.sv").write_text(MUT_PKG)
    for cfg in run_tests.CONFIGS:
        flist = src / "rtl" / f"{cfg}.f"
        flist.write_text("rtl/pip_mut_pkg.sv\n" + flist.read_text())


def cmd_build(opts):
    """One mutated copy holding every mutant, each bench built once from it; the tests of the
    bench's mutants run there with no mutant selected (the unmutated design): they must pass,
    and their run times give each test's time-out."""
    rows = read_rows()
    tests = sorted({t for r in rows for t in selected_tests(r)})
    errors = []
    known = run_tests.read_known_issues(errors)
    left_out = sorted({f"{CONFIG}/{b.name}/{t}" for b in run_tests.read_benches(errors)
                       if b.name in {r["bench"] for r in rows}
                       for t, cfgs, _ in b.tests if CONFIG in cfgs} - set(tests))
    for tid in left_out:
        if run_tests.known_reason(known, tid) is not None:
            print(f"mutants: {tid} left out: listed as failing in doc/known-issues.rst")
    schemata(rows, opts.dir / "src")
    results, build_failed = runner(opts.dir / "build", tests,
                                   ["--src-root", str(opts.dir / "src"), "--timeout", "600"],
                                   opts.dir / "build.log")
    bad = [t for t in tests if results.get(t, ("none",))[0] != "PASS"]
    if build_failed or bad:
        fail(f"unmutated copy at {CONFIG}: {build_failed or ''} tests not passing: "
             f"{', '.join(bad)} ({opts.dir / 'build.log'})")
    times = {t: results[t][1] for t in tests}
    (opts.dir / "times.json").write_text(json.dumps(times, indent=1))
    print(f"mutants: unmutated copy: {len(tests)} tests passed, longest "
          f"{max(times.values()):.1f} s")


def cmd_one(opts):
    rows = {r["id"]: r for r in read_rows()}
    row = rows.get(opts.name)
    if row is None:
        fail(f"no mutant {opts.name}")
    times = json.loads((opts.dir / "times.json").read_text())
    tests = selected_tests(row)
    # The test that killed it last time first, then the shortest.
    last = re.match(r"killed by (\w+):", row["outcome"])
    tests.sort(key=lambda t: (not last or t.split("/")[-1] != last[1], times[t]))
    bench = {b.name: b for b in run_tests.read_benches([])}[row["bench"]]
    plusargs = {t: p for t, _, p in bench.tests}
    out = opts.dir / row["id"]
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    sim = opts.dir / "build" / CONFIG / row["bench"] / "obj" / run_tests.EXE
    build = types.SimpleNamespace(sim=lambda: sim, out=out)
    res = {"id": row["id"], "tests": len(tests), "outcome": "survived"}
    touts = []
    passed = 0
    for tid in tests:
        test = tid.split("/")[-1]
        timeout = round(max(TIMEOUT_MIN, TIMEOUT_FACTOR * times[tid]))
        ok, why, elapsed, _ = run_tests.run_test(
            build, test, plusargs[test] + [f"+pip_mutant={row['id']}"], timeout)
        print(f"{'PASS' if ok else 'FAIL'} {row['id']} {tid} {elapsed:.1f} s"
              f"{': ' + why if why else ''}", flush=True)
        if ok:
            passed += 1
        elif why.startswith("time-out"):
            touts.append(tid.split("/")[-1])
        else:
            res["outcome"] = "killed"
            res["detail"] = f"{tid.split('/')[-1]}: {why}"
            break
    if res["outcome"] == "survived":
        res["detail"] = (f"time-out: {', '.join(touts)}; " if touts else "") + \
            f"{passed} tests passed"
    (opts.dir / f"{row['id']}.json").write_text(json.dumps(res))
    print(f"mutants: {row['id']} {row['bench']} {res['outcome']}: {res['detail']}", flush=True)


def flat_files(tree, flist):
    """Source files of a file list (and the lists it includes) as absolute paths in tree."""
    files = []
    words = [w for line in (tree / flist).read_text().splitlines()
             for w in re.split(r"//|#", line, 1)[0].split()]
    i = 0
    while i < len(words):
        if words[i] == "-f":
            files += flat_files(tree, words[i + 1])
            i += 2
            continue
        if not words[i].startswith(("-", "+")):
            files.append(str(tree / words[i]))
        i += 1
    return files


def proved(row, opts):
    """Runs the equivalence proof of a survivor (resolution `equivalent: <module>`); True when
    sby proves it. With dv/mutants/proofs/<id>.sby.in, that proof: @GOLD@ is the file list of
    the repository's rtl/, @GATE@ the mutated file with its module renamed <module>_mutant,
    @PROOFS@ dv/mutants/proofs. Otherwise equiv.sby.in: a miter of <module> from the repository
    (@GOLD@) and from a copy of rtl/ with the fault (@GATE@)."""
    top = row["resolution"].split(":", 1)[1].strip()
    out = opts.dir / "proofs" / row["id"]
    shutil.rmtree(out, ignore_errors=True)
    src = out / "src"
    shutil.copytree(ROOT / "rtl", src / "rtl")
    idx, err = locate(row, src)
    if err:
        print(f"ERROR {err}")
        return False
    path = src / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    lines[idx] = row["faulty"] + "\n"
    path.write_text("".join(lines))
    own = HERE / "proofs" / f"{row['id']}.sby.in"
    gold = out / "gold.f"
    gold.write_text("\n".join(flat_files(ROOT, f"rtl/{CONFIG}.f")) + "\n")
    if own.is_file():
        mod = path.stem
        gate = out / f"{mod}_mutant.sv"
        gate.write_text(re.sub(rf"\b(module|endmodule :) {mod}\b", rf"\1 {mod}_mutant",
                               path.read_text()))
        text = own.read_text().replace("@GATE@", str(gate)).replace("@PROOFS@",
                                                                     str(HERE / "proofs"))
    else:
        flist = out / "gate.f"
        flist.write_text("\n".join(flat_files(src, f"rtl/{CONFIG}.f")) + "\n")
        text = (HERE / "proofs" / "equiv.sby.in").read_text().replace("@GATE@", str(flist))
    text = text.replace("@GOLD@", str(gold)).replace("@TOP@", top)
    cfg = out / f"{row['id']}.sby"
    cfg.write_text(text)
    env = dict(os.environ, TMPDIR="/tmp", TERM="xterm")
    proc = subprocess.run(["sby", "-f", "-d", str(out / "work"), str(cfg)], cwd=out, env=env,
                          capture_output=True, text=True)
    (out / "sby.log").write_text(proc.stdout + proc.stderr)
    ok = proc.returncode == 0 and re.search(r"DONE \(PASS", proc.stdout) is not None
    print(f"{row['id']}: equivalence of {top} with the mutant "
          f"{'proved' if ok else 'NOT proved'} ({out / 'sby.log'})")
    return ok


def cmd_summary(opts):
    rows = read_rows()
    counts = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0}
    errors = []
    table = []
    # A survivor listed under "Failing tests" of doc/known-issues.rst as
    # <config>/mutants/<id> (a test still to be written) is an expected survivor: it is counted
    # and printed, but does not fail the target; a listed mutant that is killed is reported so
    # that its line can go.
    known = run_tests.read_known_issues(errors)
    expected = 0
    for row in rows:
        path = opts.dir / f"{row['id']}.json"
        if not path.is_file():
            errors.append(f"{row['id']}: no result (run.py one {row['id']})")
            row["outcome"] = "not run"
            table.append(row)
            print(f"{row['id']} {row['class']:8} {row['bench']:12} not run")
            continue
        res = json.loads(path.read_text())
        outcome = res["outcome"]
        listed = run_tests.known_reason(known, f"{CONFIG}/mutants/{row['id']}")
        if outcome == "killed":
            counts["killed"] += 1
            if listed is not None:
                print(f"listed in known issues but killed (remove its line): "
                      f"{CONFIG}/mutants/{row['id']}")
            detail = re.sub(r" \(build/[^)]*\)?$|\s+", " ", res["detail"]).strip()
            row["outcome"] = f"killed by {detail}"[:120]
        elif outcome == "survived":
            reso = row["resolution"]
            row["outcome"] = f"survived ({res['detail']})"
            if reso.startswith("equivalent:") and not opts.no_proofs and proved(row, opts):
                counts["equivalent"] += 1
            elif reso.startswith("waived:"):
                counts["waived"] += 1
            else:
                counts["survived"] += 1
                if listed is not None:
                    expected += 1
                    print(f"expected survivor: {CONFIG}/mutants/{row['id']} -- {listed}")
                else:
                    errors.append(f"{row['id']}: survived and is neither proved equivalent "
                                  f"nor waived: {row['file']}: {row['faulty'].strip()}")
        else:
            errors.append(f"{row['id']}: {outcome}: {res['detail']}")
            row["outcome"] = outcome
        table.append(row)
        print(f"{row['id']} {row['class']:8} {row['bench']:12} {row['outcome']}")
    with open(opts.dir / "mutants.tsv", "w") as fh:
        fh.write("\t".join(draw.COLUMNS) + "\n")
        for row in table:
            fh.write("\t".join(row[c] for c in draw.COLUMNS) + "\n")
    if counts["waived"] > MAX_WAIVED:
        errors.append(f"{counts['waived']} waived, at most {MAX_WAIVED}")
    for err in errors:
        print(f"ERROR {err}")
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived "
          f"({expected} listed in known issues), "
          f"{counts['equivalent']} equivalent, {counts['waived']} waived")
    if opts.record:
        text = draw.TABLE.read_text().splitlines(keepends=True)
        by_id = {r["id"]: r for r in table}
        with open(draw.TABLE, "w") as fh:
            for line in text:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == len(draw.COLUMNS) and fields[0] in by_id:
                    line = "\t".join(by_id[fields[0]][c] for c in draw.COLUMNS) + "\n"
                fh.write(line)
    if errors:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("command", choices=("check", "list", "build", "one", "summary"))
    parser.add_argument("name", nargs="?", help="mutant id (one)")
    parser.add_argument("--dir", default="build/mutants", help="output folder")
    parser.add_argument("--record", action="store_true",
                        help="summary: write the outcomes into dv/mutants/mutants.tsv")
    parser.add_argument("--no-proofs", action="store_true",
                        help="summary: run no equivalence proof (their survivors count as "
                        "survived)")
    opts = parser.parse_args()
    opts.dir = (ROOT / opts.dir).resolve()
    opts.dir.mkdir(parents=True, exist_ok=True)
    if opts.command == "one" and not opts.name:
        parser.error(f"{opts.command} needs a name")
    {"check": cmd_check, "list": cmd_list, "build": cmd_build, "one": cmd_one,
     "summary": cmd_summary}[opts.command](opts)
    return 0


if __name__ == "__main__":
    sys.exit(main())
