#!/usr/bin/env python3
"""Builds every test bench of dv/tests with Verilator for each configuration and runs its tests.

A bench is a folder dv/tests/<bench>/ with tb.f (its file list; the runner adds
-f rtl/<config>.f) and tests.list (`<test> <all|edge_dsp|sensor_hub> <plusargs...>`).
A test passes when the simulation exits 0, prints `TEST PASSED` and prints no `TEST FAILED`,
`%Error` or `%Fatal`. Failing tests listed in the "Failing tests" section of
doc/known-issues.rst are expected failures. The last line is `<N> passed, <N> failed`; the exit
status is non-zero on any unlisted failure or on a malformed bench, list or known-issues entry.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONFIGS = ("edge_dsp", "sensor_hub")
KNOWN_ISSUES = ROOT / "doc" / "known-issues.rst"
KNOWN_SECTION = "Failing tests"
NAME_RE = r"[A-Za-z0-9_]+"
ITEM_RE = re.compile(r"^[-*] ``(?P<id>[^`]+)`` -- (?P<reason>\S.*)$")
ID_RE = re.compile(rf"^(?P<cfg>edge_dsp|sensor_hub|\*)/{NAME_RE}/{NAME_RE}$")
BAD_OUTPUT_RE = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "--x-initial", "unique", "--x-assign",
    "unique", "-O3", "-MAKEFLAGS", "OPT_FAST=-O2", "-CFLAGS", f"-I{ROOT}", "--quiet-stats",
]


class Bench:
    def __init__(self, name, path):
        self.name = name
        self.path = path
        self.tests = []  # (test, configs, plusargs)


def rel(path):
    return os.path.relpath(path, ROOT)


def ncpu():
    return len(os.sched_getaffinity(0))


def read_benches(errors):
    benches = []
    for d in sorted((ROOT / "dv" / "tests").glob("*/")):
        has_f, has_list = (d / "tb.f").is_file(), (d / "tests.list").is_file()
        if not (has_f or has_list):
            continue
        if not (has_f and has_list):
            errors.append(f"{d.relative_to(ROOT)}: needs both tb.f and tests.list")
            continue
        bench = Bench(d.name, d)
        seen = set()
        lines = (d / "tests.list").read_text().splitlines()
        for num, line in enumerate(lines, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            where = f"{d.relative_to(ROOT)}/tests.list:{num}"
            if len(fields) < 2 or not re.fullmatch(NAME_RE, fields[0]) or \
                    fields[1] not in ("all",) + CONFIGS:
                errors.append(f"{where}: expected `<test> <all|edge_dsp|sensor_hub> <plusargs>`")
                continue
            if fields[0] in seen:
                errors.append(f"{where}: test {fields[0]} listed twice")
                continue
            seen.add(fields[0])
            cfgs = CONFIGS if fields[1] == "all" else (fields[1],)
            bench.tests.append((fields[0], cfgs, fields[2:]))
        benches.append(bench)
    return benches


def read_known_issues(errors):
    """Returns {test id pattern: reason} from the "Failing tests" section."""
    known = {}
    try:
        lines = KNOWN_ISSUES.read_text().splitlines()
    except OSError as exc:
        errors.append(f"cannot read {KNOWN_ISSUES.relative_to(ROOT)}: {exc}")
        return known

    def is_title(i):
        return (i + 1 < len(lines) and lines[i].strip() and not lines[i][0].isspace() and
                re.fullmatch(r"([=\-~^\"'`#*+])\1+", lines[i + 1]) is not None and
                len(lines[i + 1]) >= len(lines[i].rstrip()))

    starts = [i for i in range(len(lines)) if is_title(i) and lines[i].strip() == KNOWN_SECTION]
    if len(starts) != 1:
        errors.append(f"{KNOWN_ISSUES.relative_to(ROOT)}: needs one section '{KNOWN_SECTION}'")
        return known
    last = None
    i = starts[0] + 2
    while i < len(lines) and not is_title(i):
        line, where = lines[i], f"{KNOWN_ISSUES.relative_to(ROOT)}:{i + 1}"
        item = ITEM_RE.match(line)
        if item:
            tid = item["id"]
            if not ID_RE.match(tid):
                errors.append(f"{where}: `{tid}` is not <config|*>/<bench>/<test>")
            elif tid in known:
                errors.append(f"{where}: `{tid}` listed twice")
            else:
                known[tid] = item["reason"]
                last = tid
        elif line.strip() and line[0].isspace() and last is not None:
            known[last] += " " + line.strip()
        elif line.strip() and not line.startswith(".."):
            errors.append(f"{where}: cannot parse; expected - ``<cfg>/<bench>/<test>`` -- reason")
            last = None
        elif not line.strip():
            last = None
        i += 1
    return known


def known_reason(known, tid):
    cfg, rest = tid.split("/", 1)
    return known.get(tid, known.get(f"*/{rest}"))


def build(bench, cfg, jobs, build_dir):
    out = build_dir / cfg / bench.name
    out.mkdir(parents=True, exist_ok=True)
    tb_f = bench.path / "tb.f"
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "--Mdir", str(out / "obj"),
           "-o", "sim", "lint/verilator.vlt", "lint/verilator-test.vlt", "-f", f"rtl/{cfg}.f",
           "-f", str(tb_f.relative_to(ROOT))]
    if "--top-module" not in tb_f.read_text():
        cmd += ["--top-module", f"tb_{bench.name}"]
    log = out / "build.log"
    start = time.monotonic()
    with open(log, "w") as fh:
        fh.write(" ".join(cmd) + "\n")
        fh.flush()
        res = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    ok = res.returncode == 0 and (out / "obj" / "sim").is_file()
    return ok, time.monotonic() - start, log


def run_test(cfg, bench, test, plusargs, timeout, build_dir):
    out = build_dir / cfg / bench.name
    seed = next((a.split("=", 1)[1] for a in plusargs if a.startswith("+seed=")), "1")
    args = ["+verilator+rand+reset+2"]
    if not any(a.startswith("+verilator+seed+") for a in plusargs):
        args.append(f"+verilator+seed+{seed}")
    cmd = [str(out / "obj" / "sim"), *args, *plusargs]
    log = out / f"{test}.log"
    start = time.monotonic()
    with open(log, "w") as fh:
        fh.write(" ".join(cmd) + "\n")
        fh.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False, f"time-out after {timeout} s", time.monotonic() - start, log
    elapsed = time.monotonic() - start
    text = log.read_text(errors="replace").splitlines()[1:]
    bad = next((line.strip() for line in text if BAD_OUTPUT_RE.search(line)), None)
    if bad:
        return False, bad[:120], elapsed, log
    if rc != 0:
        return False, f"exit status {rc}", elapsed, log
    if not any(line.strip() == "TEST PASSED" for line in text):
        return False, "no TEST PASSED line", elapsed, log
    return True, "", elapsed, log


def report(known, results, tid, ok, why, elapsed, log):
    results[tid] = (ok, why)
    listed = known_reason(known, tid) is not None
    state = ("XPASS" if listed else "PASS") if ok else ("XFAIL" if listed else "FAIL")
    detail = f": {why} ({rel(log)})" if not ok else ""
    print(f"{state} {tid} {elapsed:.1f} s{detail}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--config", action="append", choices=CONFIGS,
                        help="configuration to test (repeatable; default: all)")
    parser.add_argument("--bench", action="append", help="bench name glob (repeatable)")
    parser.add_argument("--test", action="append", help="test id glob, e.g. '*/common_fifo/*'")
    parser.add_argument("--timeout", type=float, default=300, help="seconds per test")
    parser.add_argument("-j", "--jobs", type=int, default=ncpu(), help="parallel jobs")
    parser.add_argument("--build-dir", default="build", help="output folder (default: build)")
    parser.add_argument("--list", action="store_true", help="print the test ids and stop")
    opts = parser.parse_args()
    build_dir = (ROOT / opts.build_dir).resolve()
    configs = opts.config or list(CONFIGS)

    errors = []
    benches = read_benches(errors)
    known = read_known_issues(errors)
    universe = [(cfg, b, t, p) for b in benches for t, cfgs, p in b.tests for cfg in cfgs]
    selected = [(cfg, b, t, p) for cfg, b, t, p in universe if cfg in configs and
                (not opts.bench or any(fnmatch.fnmatchcase(b.name, g) for g in opts.bench)) and
                (not opts.test or any(fnmatch.fnmatchcase(f"{cfg}/{b.name}/{t}", g)
                                      for g in opts.test))]
    for err in errors:
        print(f"ERROR {err}")
    if opts.list:
        for cfg, b, t, _ in selected:
            print(f"{cfg}/{b.name}/{t}")
        return 1 if errors else 0
    if not selected:
        print("ERROR no test selected")

    # Build each (bench, config) once, then run the tests of the benches that built.
    builds = sorted({(b.name, cfg): b for cfg, b, _, _ in selected}.items())
    jobs = max(1, opts.jobs // max(1, len(builds)))
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, min(opts.jobs, len(builds)))) as pool:
        futures = {pool.submit(build, b, cfg, jobs, build_dir): (name, cfg)
                   for (name, cfg), b in builds}
        for fut in concurrent.futures.as_completed(futures):
            name, cfg = futures[fut]
            ok, elapsed, log = fut.result()
            built[(name, cfg)] = (ok, log)
            first = "" if ok else next((": " + line.strip()[:120] for line in
                                        log.read_text(errors="replace").splitlines()
                                        if line.startswith("%")), "")
            state = "built" if ok else "BUILD FAILED"
            print(f"{state} {cfg}/{name} {elapsed:.1f} s{first} ({rel(log)})",
                  flush=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, opts.jobs)) as pool:
        futures = {}
        for cfg, b, t, p in selected:
            tid = f"{cfg}/{b.name}/{t}"
            ok, log = built[(b.name, cfg)]
            if ok:
                futures[pool.submit(run_test, cfg, b, t, p, opts.timeout, build_dir)] = tid
            else:
                report(known, results, tid, False, "bench did not build", 0.0, log)
        for fut in concurrent.futures.as_completed(futures):
            report(known, results, futures[fut], *fut.result())

    passed = failed = 0
    for tid in sorted(results):
        ok, why = results[tid]
        reason = known_reason(known, tid)
        if ok:
            passed += 1
            if reason is not None:
                print(f"listed in known issues but passed (remove its line): {tid}")
        elif reason is not None:
            print(f"expected failure: {tid} -- {reason}")
        else:
            failed += 1
    all_ids = {f"{cfg}/{b.name}/{t}" for cfg, b, t, _ in universe}
    for pattern in sorted(known):
        if not any(fnmatch.fnmatchcase(tid, pattern) for tid in all_ids):
            print(f"listed in known issues but no such test: {pattern}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or errors or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
