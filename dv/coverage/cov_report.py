#!/usr/bin/env python3
"""make coverage: line, branch and cover-point coverage of the test run (doc/test-plan.rst,
"Coverage").

The test runner (dv/run_tests.py) builds every bench with Verilator's --coverage-line and each
test writes <build>/<config>/<bench>/<test>.cov.dat. For each configuration this script:

- takes the data file of every test of every bench; a test whose file is missing or older
  than its bench's last build is run first (the runner, for those tests only); a test that
  still has none fails the target, unless it is a failing test listed in doc/known-issues.rst;
- merges the files with verilator_coverage (<build>/coverage/<config>.dat);
- counts, for every unit (folder rtl/<unit>) and in total, the source lines and branches of
  the RTL: a branch is one arm of an if, else-if, case or conditional operator (every point
  of --coverage-line other than a plain block; Verilator files some arms under "line"); a line
  is a source line that a block or an arm spans. A line or branch is covered when any
  instance in any test reached it. Files named by the coverage_off lines, regions named by
  the report-region lines and, with a `report-arm: return` line, the if/else/case arms whose
  statement is a return (Verilator never counts them) of dv/coverage/coverage.vlt (the
  target's one exclusion list, each with its reason) are left out and printed; a return arm
  that has a count fails the target (the reason no longer holds);
- checks each figure against its bar (90 %): check id <config>/coverage/<unit>, and
  <config>/coverage/total; a figure below its bar fails unless that id is listed under
  "Failing tests" in doc/known-issues.rst (then it is an expected failure);
- counts the bins of the covergroups (the test plan's cover points; get_coverage() returns 0
  in Verilator, so the figure comes from the data): check <config>/coverage/cover_points
  fails when a bin is neither hit nor listed, with its reason, under "Cover-point bins not
  hit" in doc/test-plan.rst (items ``<config|*>/<covergroup>.<coverpoint>.<bin>`` -- reason,
  where * in the bin matches any text and {a..b} any number from a to b).

Details per file and every missed line, branch and bin go to <build>/coverage/<config>/. The
last line is `coverage: <N> checks passed, <N> failed, <N> expected failures`; the exit status
is non-zero on a failed check or when the data cannot be read.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests as rt  # noqa: E402  (the runner's bench lists and known-issues parser)

ROOT = rt.ROOT
BAR = 90.0
VLT = ROOT / rt.COV_VLT
TEST_PLAN = ROOT / "doc" / "test-plan.rst"
BINS_SECTION = "Cover-point bins not hit"
BIN_ID_RE = re.compile(r"^(?P<cfg>edge_dsp|sensor_hub|\*)/[A-Za-z0-9_]+\.[A-Za-z0-9_]+\.\S+$")
BIN_ID_FORM = "<config|*>/<covergroup>.<coverpoint>.<bin>"
COVER_POINTS = "cover_points"
RETURN_ARM = "return"
TOTAL = "total"


def exclusions():
    """([(file glob, reason)], [(region start marker, reason)], [(arm kind, reason)]) of the
    exclusion file."""
    files, regions, arms, comment = [], [], [], []
    for line in VLT.read_text().splitlines():
        region = re.match(r"// report-region: (\S.*)$", line)
        arm = re.match(r"// report-arm: (\S+)\s*$", line)
        if region or arm:
            if arm and arm[1] != RETURN_ARM:
                sys.exit(f"coverage: unknown arm kind in {rt.rel(VLT)}: {line}")
            (regions if region else arms).append(((region or arm)[1].strip(), " ".join(comment)))
            comment = []
            continue
        if line.startswith("//"):
            comment.append(line[2:].strip())
            continue
        m = re.match(r'coverage_off\s+-file\s+"([^"]+)"\s*$', line)
        if m:
            files.append((m[1], " ".join(comment)))
        elif line.strip() and not line.startswith("`") and not line.startswith("lint_off"):
            sys.exit(f"coverage: cannot parse {rt.rel(VLT)}: {line}")
        comment = []
    return files, regions, arms


def region_lines(path, markers, cache={}):
    """Source lines of path inside a region that starts with one of markers (a preprocessor
    conditional) and ends at its `endif."""
    if path not in cache:
        inside, depth, lines = False, 0, set()
        try:
            text = (ROOT / path).read_text(errors="replace").splitlines()
        except OSError:
            text = []
        for num, line in enumerate(text, 1):
            word = line.strip()
            if not inside and any(word.startswith(m) for m in markers):
                inside, depth = True, 1
            elif inside and re.match(r"`(ifdef|ifndef)\b", word):
                depth += 1
            elif inside and word.startswith("`endif"):
                depth -= 1
                inside = depth > 0
            if inside:
                lines.add(num)
        cache[path] = lines
    return cache[path]


ARM_KINDS = ("if", "elsif", "else", "case")


def return_arm(path, span_lines):
    """True when the arm (an if, else or case item of an --coverage-line point, its source
    lines span_lines) has a return as its statement: after the case label or the if/else
    header and an optional begin, the first word is return."""
    text = " ".join(region_text(path, n) for n in span_lines)
    text = re.sub(r"//.*?$|/\*.*?\*/", " ", text).strip()
    if text.startswith("else"):
        text = text[4:].lstrip()
    if text.startswith("if") and text[2:].lstrip().startswith("("):
        depth, i = 0, text.index("(")
        for i in range(i, len(text)):
            depth += {"(": 1, ")": -1}.get(text[i], 0)
            if depth == 0:
                break
        text = text[i + 1:].lstrip()
    elif not re.match(r"(begin|return)\b", text):
        label = re.match(r"(?:[^:;(]|::|\([^;]*?\))*?(?<!:):(?!:)", text)  # case item label
        text = text[label.end():].lstrip() if label else text
    text = re.sub(r"^begin\b(\s*:\s*\w+)?", "", text).lstrip()
    return re.match(r"return\b", text) is not None


def region_text(path, num, cache={}):
    if path not in cache:
        try:
            cache[path] = (ROOT / path).read_text(errors="replace").splitlines()
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[num - 1] if 0 < num <= len(lines) else ""


def excluded(path, globs):
    return any(fnmatch.fnmatchcase(path, g) or fnmatch.fnmatchcase("/" + path, g) for g in globs)


def data_state(cfg, bench, test, build_dir):
    """The test's data file if it is newer than its bench's simulator and not empty, else
    None (an empty file holds no data: the test runs again). The simulator's time, not the build
    log's: a build found up to date rewrites its log but not the simulator, and must not make the
    data of the other tests stale."""
    out = build_dir / cfg / bench
    dat = out / f"{test}{rt.COV_SUFFIX}"
    sim = out / "obj" / rt.EXE
    if not sim.is_file():
        sim = out / "build.log"  # a build that runs its tests on another build's simulator
    if (dat.is_file() and sim.is_file() and dat.stat().st_size > 0 and
            dat.stat().st_mtime >= sim.stat().st_mtime):
        return dat
    return None


def parse_point(line):
    """{key: value} of one `C '<key>' <count>` line of a coverage data file, and the count."""
    end = line.rindex("'")
    fields = {}
    for part in line[3:end].split("\x01"):
        if part:
            k, _, v = part.partition("\x02")
            fields[k] = v
    return fields, int(line[end + 1:])


def span(text, first):
    """Source lines of a point's S field ("12-14,17"), or its first line."""
    if not text:
        return ()
    lines = []
    for part in text.split(","):
        lo, _, hi = part.partition("-")
        lines.extend(range(int(lo), int(hi or lo) + 1))
    return lines or [first]


def read_merged(path, globs, markers, ret_arms):
    """Line and branch points of rtl/ per file, and covergroup bins, from merged data. With
    ret_arms, arms whose statement is a return are left out and returned (file, line, kind,
    count)."""
    lines = defaultdict(dict)  # file -> {line: hit}
    branches = defaultdict(dict)  # file -> {(line, column, kind): hit}
    bins = {}  # "<covergroup>.<coverpoint>.<bin>" -> hit
    skipped = set()
    regions = defaultdict(int)  # file -> points left out as in an excluded region
    arms = []  # (file, line, kind, count) of the return arms left out
    with open(path, errors="replace") as fh:
        for raw in fh:
            if not raw.startswith("C '"):
                continue
            p, count = parse_point(raw.rstrip("\n"))
            kind = p.get("t")
            if kind == "covergroup":
                name = p.get("h", "").replace("__vlAnonCG_", "", 1)
                bins[name] = bins.get(name, False) or count > 0
                continue
            f = p.get("f", "")
            if kind not in ("line", "branch") or not f.startswith("rtl/"):
                continue
            if excluded(f, globs):
                skipped.add(f)
                continue
            first = int(p["l"])
            if first in region_lines(f, markers):
                regions[f] += 1
                continue
            if (ret_arms and p.get("o") in ARM_KINDS and
                    return_arm(f, span(p.get("S"), first))):
                arms.append((f, first, p["o"], count))
                continue
            for ln in span(p.get("S"), first):
                lines[f][ln] = lines[f].get(ln, False) or count > 0
            if p.get("o", "block") != "block":  # an arm, whatever Verilator's type for it
                key = (first, int(p.get("n", 0)), p.get("o", ""))
                branches[f][key] = branches[f].get(key, False) or count > 0
    return lines, branches, bins, skipped, regions, arms


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def bin_regex(pattern):
    """Regex of a listed bin: * matches any text, {a..b} any number from a to b."""
    out = ""
    for part in re.split(r"(\*|\{\d+\.\.\d+\})", pattern):
        if part == "*":
            out += ".*"
        elif re.fullmatch(r"\{\d+\.\.\d+\}", part):
            lo, hi = (int(x) for x in part[1:-1].split(".."))
            out += "(?:" + "|".join(str(n) for n in range(lo, hi + 1)) + ")"
        else:
            out += re.escape(part)
    return re.compile(out)


def bin_listed(listed, cfg, name):
    for pattern, reason in listed.items():
        pcfg, _, pbin = pattern.partition("/")
        if pcfg in ("*", cfg) and bin_regex(pbin).fullmatch(name):
            return pattern, reason
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--config", action="append", choices=rt.CONFIGS)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--timeout", type=float, default=300)
    parser.add_argument("-j", "--jobs", type=int, default=rt.ncpu(),
                        help="job slots of the tests it runs when not run by make -jN")
    parser.add_argument("--no-run", action="store_true",
                        help="run no test: report on the data there is (missing data fails)")
    opts = parser.parse_args()
    configs = opts.config or list(rt.CONFIGS)
    build_dir = (ROOT / opts.build_dir).resolve()
    start = time.monotonic()

    errors = []
    benches = rt.read_benches(errors)
    known = rt.read_known_issues(errors)
    listed = rt.read_known_issues(errors, TEST_PLAN, BINS_SECTION, BIN_ID_RE, BIN_ID_FORM)
    file_excl, region_excl, arm_excl = exclusions()
    globs = [g for g, _ in file_excl]
    markers = [m for m, _ in region_excl]
    for err in errors:
        print(f"ERROR {err}")
    if errors:
        return 1
    tests = [(cfg, b.name, t) for b in benches for t, cfgs, _ in b.tests for cfg in cfgs
             if cfg in configs]

    # Data of the test run; tests without current data run first.
    missing = [x for x in tests if data_state(*x, build_dir) is None]
    if missing and not opts.no_run:
        print(f"coverage: {len(missing)} of {len(tests)} tests have no current data; running them")
        cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build-dir", str(build_dir),
               "--timeout", str(opts.timeout), "-j", str(opts.jobs)]
        for cfg, bench, test in missing:
            cmd += ["--test", f"{cfg}/{bench}/{test}"]
        cmd += [f"--config={c}" for c in sorted({m[0] for m in missing})]
        cmd += [f"--bench={b}" for b in sorted({m[1] for m in missing})]
        subprocess.run(cmd, cwd=ROOT, check=False)

    passed = failed = expected = 0

    def verdict(cid, ok, text):
        nonlocal passed, failed, expected
        reason = rt.known_reason(known, cid)
        if ok:
            passed += 1
            state = "PASS"
            if reason is not None:
                text += " (listed in known issues but passed: remove its line)"
        elif reason is not None:
            expected += 1
            state = "XFAIL"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state} {cid} {text}", flush=True)

    for cfg in configs:
        files = []
        for c, bench, test in tests:
            if c != cfg:
                continue
            dat = data_state(c, bench, test, build_dir)
            tid = f"{c}/{bench}/{test}"
            if dat is not None:
                files.append(str(dat))
            elif rt.known_reason(known, tid) is not None:
                print(f"coverage: no data from {tid} (a listed failing test)")
            else:
                print(f"ERROR coverage: no data from {tid}")
                failed += 1
        out = build_dir / "coverage" / cfg
        out.mkdir(parents=True, exist_ok=True)
        merged = build_dir / "coverage" / f"{cfg}.dat"
        merged.unlink(missing_ok=True)
        t0 = time.monotonic()
        res = subprocess.run(["verilator_coverage", "--write", str(merged), *files], cwd=ROOT,
                             capture_output=True, text=True)
        if res.returncode != 0 or not merged.is_file():
            print(f"ERROR coverage {cfg}: verilator_coverage failed: {res.stderr.strip()[:200]}")
            failed += 1
            continue
        lines, branches, bins, skipped, regions, arms = read_merged(merged, globs, markers,
                                                                    bool(arm_excl))
        print(f"coverage {cfg}: {len(files)} data files merged in {time.monotonic() - t0:.0f} s"
              f" ({rt.rel(merged)})")
        for glob, reason in file_excl:
            hits = sorted(f for f in skipped if excluded(f, [glob]))
            print(f"coverage {cfg}: excluded {glob} ({', '.join(hits) or 'no data'}): {reason}")
        for marker, reason in region_excl:
            print(f"coverage {cfg}: excluded {sum(regions.values())} points in {len(regions)} "
                  f"files in regions from {marker}: {reason}")
        for _, reason in arm_excl:
            print(f"coverage {cfg}: excluded {len(arms)} points of "
                  f"{len({(a[0], a[1], a[2]) for a in arms})} return arms in "
                  f"{len({a[0] for a in arms})} files ({rt.rel(out / 'return_arms.txt')}): "
                  f"{reason}")
            with open(out / "return_arms.txt", "w") as fa:
                for f, ln, kind, count in sorted(arms):
                    fa.write(f"{f}:{ln}: {kind} arm, count {count}\n")
            # The reason holds only while the simulator never counts such an arm.
            counted = sorted({f"{a[0]}:{a[1]}" for a in arms if a[3] > 0})
            if counted:
                print(f"ERROR coverage {cfg}: return arms counted ({', '.join(counted[:5])}): "
                      f"the exclusion's reason no longer holds; remove it")
                failed += 1

        # Per unit and total
        units = defaultdict(lambda: [0, 0, 0, 0])
        with open(out / "files.txt", "w") as ff, open(out / "missed.txt", "w") as fm:
            ff.write("file lines_hit lines branches_hit branches\n")
            for f in sorted(set(lines) | set(branches)):
                lh = sum(lines[f].values())
                bh = sum(branches[f].values())
                ff.write(f"{f} {lh} {len(lines[f])} {bh} {len(branches[f])}\n")
                for key in (f.split("/")[1], TOTAL):
                    u = units[key]
                    u[0] += lh
                    u[1] += len(lines[f])
                    u[2] += bh
                    u[3] += len(branches[f])
                for ln in sorted(k for k, v in lines[f].items() if not v):
                    fm.write(f"{f}:{ln}: line not reached\n")
                for (ln, col, kind) in sorted(k for k, v in branches[f].items() if not v):
                    fm.write(f"{f}:{ln}:{col}: branch '{kind}' not taken\n")
        for unit in sorted(units, key=lambda u: (u == TOTAL, u)):
            lh, lt, bh, bt = units[unit]
            lp, bp = pct(lh, lt), pct(bh, bt)
            verdict(f"{cfg}/{rt.COV_BENCH}/{unit}", lp >= BAR and bp >= BAR,
                    f"lines {lp:.1f}% ({lh}/{lt}), branches {bp:.1f}% ({bh}/{bt}), bar {BAR:.0f}%")

        # Cover points
        hit = sum(bins.values())
        unlisted, used = [], set()
        with open(out / "bins_missed.txt", "w") as fb:
            for name in sorted(b for b, v in bins.items() if not v):
                pattern, reason = bin_listed(listed, cfg, name)
                fb.write(f"{name} -- {reason or 'NOT LISTED'}\n")
                if pattern is None:
                    unlisted.append(name)
                else:
                    used.add(pattern)
        for pattern in sorted(listed):
            if pattern.split("/")[0] in ("*", cfg) and pattern not in used:
                print(f"coverage {cfg}: {pattern} listed in {rt.rel(TEST_PLAN)} but no such bin "
                      f"is missed (remove its line)")
        for name in unlisted[:20]:
            print(f"coverage {cfg}: bin {name} not hit and not listed")
        verdict(f"{cfg}/{rt.COV_BENCH}/{COVER_POINTS}", bool(bins) and not unlisted,
                f"{hit} of {len(bins)} bins hit ({pct(hit, len(bins)):.1f}%), "
                f"{len(bins) - hit - len(unlisted)} listed, {len(unlisted)} neither "
                f"({rt.rel(out / 'bins_missed.txt')})")

    print(f"coverage: {time.monotonic() - start:.0f} s wall")
    print(f"coverage: {passed} checks passed, {failed} failed, {expected} expected failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
