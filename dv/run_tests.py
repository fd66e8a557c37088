#!/usr/bin/env python3
"""Builds every test bench of dv/tests with Verilator for each configuration and runs its tests.

A bench is a folder dv/tests/<bench>/ with tb.f (its file list; the runner adds
-f rtl/<config>.f) and tests.list (`<test> <all|edge_dsp|sensor_hub> <plusargs...>`).
A test passes when the simulation exits 0, prints `TEST PASSED` and prints no `TEST FAILED`,
`%Error` or `%Fatal`. Failing tests listed in the "Failing tests" section of
doc/known-issues.rst are expected failures. The last line is `<N> passed, <N> failed`; the exit
status is non-zero on any unlisted failure or on a malformed bench, list or known-issues entry.

Scheduling (doc/test-plan.rst, "CI run time"): every build is split into its Verilator run and
its C++ compile; the Verilator runs, the compiles of both configurations and the test runs share
one pool of job slots, the GNU make jobserver of the calling make (make -jN) or one of -j slots of its own.
The longest work starts first (estimated from the size of the bench's sources), a bench's
tests start as soon as its simulator is linked, the compilers' jobs take free slots as they
come, two builds whose Verilator output is identical are compiled once, and objects compiled
from outside the Verilator output (the Verilator run-time library, the reference model) are
compiled once per distinct compiler command. Before its last line the runner prints `times:`
lines: wall and CPU seconds per build and in total.

Mutant runs (dv/mutants/run.py, doc/test-plan.rst "Mutants") add three options: --src-root runs
Verilator in a copy of the tree with planted faults, --shared-from reuses the shared objects of an
earlier run, --stop-on-failure ends at the first failing test.
"""

import argparse
import fnmatch
import hashlib
import os
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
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
# Verilator front end: C++ output for a --main executable; the runner runs its makefile itself.
# --x-initial/--x-assign unique with +verilator+rand+reset+2 at run time give the random initial
# state of every bench.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wall", "--x-initial", "unique",
    "--x-assign", "unique", "-O3", "-CFLAGS", f"-I{ROOT}", "--quiet-stats",
    "--output-groups", "8",
]
# --output-groups 8: Verilator concatenates its output files (a build of top_vpu writes about
# 230) into about 8 compile units per kind (per-cycle, construction) beside the files too large
# to join. Every compile unit first loads the build's precompiled header (125 MB for the
# Sensor-Hub LSU bench, about 1.6 s CPU even for an empty unit), so fewer units cost less CPU;
# 8 keeps one unit per core of an 8-core machine for the longest build (doc/test-plan.rst,
# "CI run time"). The simulator is the same code.
# C++ optimization of the Verilator output and of the benches' own C++ (make variables of
# verilated.mk): -O1 for the per-cycle code, -O0 for construction and initial values. The
# compile is most of a build's CPU time, the test runs a small part of the suite's
# (doc/test-plan.rst, "CI run time"). A bench's own -CFLAGS in its tb.f come later on the
# compiler's command line and take precedence, so no tb.f sets an optimization level.
MAKE_VARS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
EXE = "sim"
# Line and branch coverage (doc/test-plan.rst, "Coverage"): every build is instrumented with
# --coverage-line, restricted by dv/coverage/coverage.vlt (the target's one exclusion file),
# and every test writes its own data file <build>/<config>/<bench>/<test>.cov.dat, which
# make coverage merges (dv/coverage/cov_report.py).
COV_FLAGS = ["--coverage-line"]
COV_VLT = "dv/coverage/coverage.vlt"
COV_SUFFIX = ".cov.dat"
# Ids of the coverage target's checks, <config>/coverage/<unit>: they may be listed under
# "Failing tests" like test ids, but are not tests of this runner.
COV_BENCH = "coverage"
# Ids of surviving mutants, <config>/mutants/<id> (make mutants, dv/mutants/run.py).
MUT_BENCH = "mutants"
# Mutant runs (dv/mutants/run.py; set by the options of that group in main()): the folder where
# Verilator runs (a copy of the tree whose rtl/ holds one planted fault), the C++ level appended
# after the benches' own flags, and a folder of shared objects compiled by an earlier run.
MUTANT = {"src_root": ROOT, "shared_from": None}
# Estimates for the order of work (seconds): a build takes about its bench's source bytes / 500
# (both configurations alike), a test run RUN_GUESS.
RUN_GUESS = 5.0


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


def read_known_issues(errors, path=KNOWN_ISSUES, section=KNOWN_SECTION, id_re=ID_RE,
                      id_form="<config|*>/<bench>/<test>"):
    """Returns {test id pattern: reason} from the "Failing tests" section. The coverage target
    reads its list of cover-point bins not hit (doc/test-plan.rst) with it too: the same item
    format in another file, section and id form."""
    known = {}
    try:
        lines = path.read_text().splitlines()
    except OSError as exc:
        errors.append(f"cannot read {path.relative_to(ROOT)}: {exc}")
        return known

    def is_title(i):
        return (i + 1 < len(lines) and lines[i].strip() and not lines[i][0].isspace() and
                re.fullmatch(r"([=\-~^\"'`#*+])\1+", lines[i + 1]) is not None and
                len(lines[i + 1]) >= len(lines[i].rstrip()))

    starts = [i for i in range(len(lines)) if is_title(i) and lines[i].strip() == section]
    if len(starts) != 1:
        errors.append(f"{path.relative_to(ROOT)}: needs one section '{section}'")
        return known
    last = None
    i = starts[0] + 2
    while i < len(lines) and not is_title(i):
        line, where = lines[i], f"{path.relative_to(ROOT)}:{i + 1}"
        item = ITEM_RE.match(line)
        if item:
            tid = item["id"]
            if not id_re.match(tid):
                errors.append(f"{where}: `{tid}` is not {id_form}")
            elif tid in known:
                errors.append(f"{where}: `{tid}` listed twice")
            else:
                known[tid] = item["reason"]
                last = tid
        elif line.strip() and line[0].isspace() and last is not None:
            known[last] += " " + line.strip()
        elif line.strip() and not line.startswith(".."):
            errors.append(f"{where}: cannot parse; expected - ``{id_form}`` -- reason")
            last = None
        elif not line.strip():
            last = None
        i += 1
    return known


def known_reason(known, tid):
    cfg, rest = tid.split("/", 1)
    return known.get(tid, known.get(f"*/{rest}"))


# ---------------------------------------------------------------------------------------------
# Job slots
# ---------------------------------------------------------------------------------------------
class Slots:
    """Job slots shared with every make the runner starts (GNU make jobserver protocol).

    The runner holds one implicit slot, as any job of a make does; every further slot is one
    byte read from the jobserver and written back when its job ends. Under make -jN the
    jobserver is the calling make's, else the runner's own with -j slots.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.implicit_free = True
        self.pass_fds = ()
        flags = os.environ.get("MAKEFLAGS", "")
        auth = re.search(r"--jobserver-auth=(\S+)", flags)
        fds = auth and re.fullmatch(r"(\d+),(\d+)", auth[1])
        self.rfd = self.wfd = None
        if auth and auth[1].startswith("fifo:"):
            fd = os.open(auth[1][5:], os.O_RDWR)
            self.rfd = self.wfd = fd
            self.auth = auth[1]
        elif fds and all(self._fd_ok(int(x)) for x in fds.groups()):
            self.rfd, self.wfd = int(fds[1]), int(fds[2])
            self.auth = auth[1]
            self.pass_fds = (self.rfd, self.wfd)
        if self.rfd is not None:
            jmatch = re.search(r"(?:^|\s)-j(\d+)", flags)
            self.total = int(jmatch[1]) if jmatch else jobs
            self.source = "make jobserver"
        else:
            self.rfd, self.wfd = os.pipe()
            os.write(self.wfd, b"+" * (jobs - 1))
            self.auth = f"{self.rfd},{self.wfd}"
            self.pass_fds = (self.rfd, self.wfd)
            self.total = jobs
            self.source = "-j"

    @staticmethod
    def _fd_ok(fd):
        try:
            os.fstat(fd)
            return True
        except OSError:
            return False

    def acquire(self):
        # The implicit slot can come free while the jobserver is empty (always so with one
        # slot), so the wait polls both instead of blocking on the jobserver alone.
        while True:
            with self.lock:
                if self.implicit_free:
                    self.implicit_free = False
                    return None
            if not select.select([self.rfd], [], [], 0.2)[0]:
                continue
            try:
                token = os.read(self.rfd, 1)
            except (BlockingIOError, InterruptedError):
                # A make that uses the same jobserver may have made it non-blocking, and
                # another reader may have taken the byte.
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.implicit_free = True
        else:
            os.write(self.wfd, token)

    def make_env(self):
        env = dict(os.environ)
        # Only the jobserver is passed on: variables given to the calling make stay there.
        env["MAKEFLAGS"] = f" -j{self.total} --jobserver-auth={self.auth}"
        env.pop("MFLAGS", None)
        env.pop("MAKELEVEL", None)
        return env


def run_proc(cmd, log, cwd, env=None, timeout=None, pass_fds=(), append=False):
    """Runs cmd with its output in log. Returns (exit status or None on time-out, wall s, CPU s);
    CPU is user + system time of the process and of every process it waited for."""
    start = time.monotonic()
    with open(log, "a" if append else "w") as fh:
        fh.write(" ".join(shlex.quote(str(c)) for c in cmd) + "\n")
        fh.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=fh, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True, pass_fds=pass_fds)
        timer = None
        expired = threading.Event()
        if timeout:
            def kill():
                expired.set()
                try:
                    os.killpg(proc.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            timer = threading.Timer(timeout, kill)
            timer.start()
        while True:
            try:
                _, status, usage = os.wait4(proc.pid, 0)
                break
            except InterruptedError:
                continue
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return None, time.monotonic() - start, cpu
    return proc.returncode, time.monotonic() - start, cpu


# ---------------------------------------------------------------------------------------------
# Builds
# ---------------------------------------------------------------------------------------------
class Build:
    """One (bench, configuration): a Verilator run, then a C++ compile by make."""

    def __init__(self, bench, cfg, build_dir):
        self.bench = bench
        self.cfg = cfg
        self.name = f"{cfg}/{bench.name}"
        self.out = build_dir / cfg / bench.name
        self.obj = self.out / "obj"
        self.log = self.out / "build.log"
        self.ok = None
        self.why = ""
        self.prefix = None
        self.digest = None
        self.same_as = None  # a build with identical Verilator output, compiled once
        self.shared = []  # (Shared, object name)
        self.vtime = self.vcpu = self.ctime = self.ccpu = 0.0

    def sim(self):
        src = self.same_as if self.same_as else self
        return src.obj / EXE

    def verilate(self):
        self.out.mkdir(parents=True, exist_ok=True)
        tb_f = self.bench.path / "tb.f"
        # A mutant run (a copy of the tree) is not instrumented: its coverage is not measured.
        cov = [] if MUTANT["src_root"] != ROOT else [*COV_FLAGS]
        cov_vlt = [] if MUTANT["src_root"] != ROOT else [COV_VLT]
        words = tb_f.read_text().split()
        cmd = ["verilator", *VERILATOR_FLAGS, *cov, "--Mdir", str(self.obj), "-o", EXE,
               "lint/verilator.vlt", "lint/verilator-test.vlt", *cov_vlt,
               "-f", f"rtl/{self.cfg}.f",
               "-f", str(tb_f.relative_to(ROOT))]
        if "--top-module" in words:
            top = words[words.index("--top-module") + 1]
        else:
            top = f"tb_{self.bench.name}"
            cmd += ["--top-module", top]
        rc, self.vtime, self.vcpu = run_proc(cmd, self.log, MUTANT["src_root"])
        self.prefix = f"V{top}"
        if rc != 0 or not (self.obj / f"{self.prefix}_classes.mk").is_file():
            self.ok, self.why = False, "Verilator failed"
            return
        # Identity of the Verilator output: every generated source and makefile.
        digest = hashlib.sha256()
        for path in sorted(self.obj.iterdir()):
            if path.suffix in (".cpp", ".h", ".mk"):
                digest.update(path.name.encode() + b"\0" + path.read_bytes() + b"\0")
        self.digest = digest.hexdigest()

    def make_cmd(self):
        return ["make", "-C", str(self.obj), "-f", f"{self.prefix}.mk", *MAKE_VARS, EXE]

    def dry_run(self):
        """The compiler commands make would run, by object file."""
        res = subprocess.run([*self.make_cmd(), "-n"], cwd=ROOT, capture_output=True, text=True,
                             env={k: v for k, v in os.environ.items()
                                  if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")})
        cmds = {}
        for line in res.stdout.splitlines():
            words = line.split()
            if " -c " not in f" {line} " or "-o" not in words:
                continue
            obj = words[words.index("-o") + 1]
            if obj.endswith(".o") and "/" not in obj:
                cmds[obj] = line
        return cmds

    def compile(self, slots):
        for shared, objname in self.shared:
            if shared.path is not None:
                dest = self.obj / objname
                shutil.copyfile(shared.path, dest)
                os.utime(dest)  # newer than the makefile it depends on
        rc, self.ctime, self.ccpu = run_proc(self.make_cmd(), self.log, ROOT,
                                             env=slots.make_env(), pass_fds=slots.pass_fds,
                                             append=True)
        self.ok = rc == 0 and (self.obj / EXE).is_file()
        if not self.ok:
            self.why = "compile failed"


class Shared:
    """One object compiled outside the Verilator output, shared by every build whose make would
    run the same compiler command for it (in its own Verilator output folder)."""

    def __init__(self, key, cmd, build, objname, cache):
        self.key = key
        self.cmd = cmd
        self.build = build  # the build in whose folder it is compiled
        self.objname = objname
        self.cache = cache
        self.path = None  # the shared copy, None until it compiled and proved shareable
        self.time = self.cpu = 0.0

    def compile(self):
        earlier = MUTANT["shared_from"] and MUTANT["shared_from"] / f"{self.key[:16]}.o"
        if earlier and earlier.is_file():
            self.path = self.cache / earlier.name
            shutil.copyfile(earlier, self.path)
            return
        log = self.cache / f"{self.key[:16]}.log"
        rc, self.time, self.cpu = run_proc(["sh", "-c", self.cmd], log, self.build.obj)
        if rc != 0:
            return
        # Shareable only if it read nothing from the Verilator output folder.
        dep = self.build.obj / (self.objname[:-2] + ".d")
        try:
            words = dep.read_text().replace("\\\n", " ").split()[1:]
        except OSError:
            return
        obj_dir = os.path.realpath(self.build.obj)
        for word in words:
            real = os.path.realpath(os.path.join(self.build.obj, word))
            if real == obj_dir or real.startswith(obj_dir + os.sep):
                return
        dest = self.cache / f"{self.key[:16]}.o"
        shutil.copyfile(self.build.obj / self.objname, dest)
        self.path = dest


# ---------------------------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------------------------
def run_test(build, test, plusargs, timeout):
    seed = next((a.split("=", 1)[1] for a in plusargs if a.startswith("+seed=")), "1")
    args = ["+verilator+rand+reset+2"]
    if not any(a.startswith("+verilator+seed+") for a in plusargs):
        args.append(f"+verilator+seed+{seed}")
    cov = build.out / f"{test}{COV_SUFFIX}"
    cov.unlink(missing_ok=True)  # a test that writes no data leaves none from an older run
    args.append(f"+verilator+coverage+file+{cov}")
    cmd = [str(build.sim()), *args, *plusargs]
    log = build.out / f"{test}.log"
    rc, elapsed, _ = run_proc(cmd, log, ROOT, timeout=timeout)
    if rc is None:
        return False, f"time-out after {timeout} s", elapsed, log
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


# ---------------------------------------------------------------------------------------------
# Scheduler
# ---------------------------------------------------------------------------------------------
class Task:
    def __init__(self, kind, name, cost, fn):
        self.kind = kind
        self.name = name
        self.cost = cost  # estimated seconds of this task
        self.fn = fn
        self.deps = set()
        self.users = set()
        self.done = False
        self.started = False
        self.priority = cost  # cost plus the longest chain of tasks waiting for it


class Scheduler:
    """Starts ready tasks, highest priority (longest remaining chain) first, one job slot each."""

    def __init__(self, slots):
        self.slots = slots
        self.cond = threading.Condition()
        self.tasks = []
        self.running = 0
        self.error = None

    def add(self, task, deps=()):
        with self.cond:
            for dep in deps:
                if not dep.done:
                    task.deps.add(dep)
                    dep.users.add(task)
            self.tasks.append(task)
            self._raise(task)
            self.cond.notify_all()
        return task

    def _raise(self, task):
        # Priority of a task: its cost plus the largest priority of the tasks that wait for it.
        stack = [task]
        while stack:
            t = stack.pop()
            for dep in t.deps:
                if dep.priority < dep.cost + t.priority:
                    dep.priority = dep.cost + t.priority
                    stack.append(dep)

    def _ready(self):
        return [t for t in self.tasks if not t.started and not t.deps]

    def run(self):
        while True:
            with self.cond:
                while not self._ready() and (self.running or not self._all_done()):
                    if self.error:
                        break
                    self.cond.wait()
                if self.error:
                    raise self.error
                if not self._ready():
                    return
            token = self.slots.acquire()
            with self.cond:
                ready = self._ready()
                if not ready:
                    self.slots.release(token)
                    continue
                task = max(ready, key=lambda t: t.priority)
                task.started = True
                self.running += 1
            threading.Thread(target=self._work, args=(task, token), daemon=True).start()

    def _all_done(self):
        return all(t.done for t in self.tasks)

    def _work(self, task, token):
        try:
            task.fn()
        except BaseException as exc:  # a runner bug: stop with its trace
            with self.cond:
                self.error = exc
        finally:
            self.slots.release(token)
            with self.cond:
                task.done = True
                self.running -= 1
                for user in task.users:
                    user.deps.discard(task)
                self.cond.notify_all()


def source_bytes(bench):
    """Size of the bench's own sources: the estimate of its build time without a previous run."""
    total = 0
    for word in (bench.path / "tb.f").read_text().split():
        path = ROOT / word
        if word.endswith((".sv", ".svh", ".v", ".cpp", ".c")) and path.is_file():
            total += path.stat().st_size
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--config", action="append", choices=CONFIGS,
                        help="configuration to test (repeatable; default: all)")
    parser.add_argument("--bench", action="append", help="bench name glob (repeatable)")
    parser.add_argument("--test", action="append", help="test id glob, e.g. '*/common_fifo/*'")
    parser.add_argument("--timeout", type=float, default=300, help="seconds per test")
    parser.add_argument("-j", "--jobs", type=int, default=ncpu(),
                        help="job slots when not run by make -jN (default: all CPUs)")
    parser.add_argument("--build-dir", default="build", help="output folder (default: build)")
    parser.add_argument("--list", action="store_true", help="print the test ids and stop")
    parser.add_argument("--summary", help="also write the last line to this file (.ci/run reads it)")
    mut = parser.add_argument_group("mutant runs (dv/mutants/run.py)")
    mut.add_argument("--src-root", help="run Verilator in this copy of the tree (its rtl/ holds "
                     "a planted fault; dv/ and lint/ link to the repository)")
    mut.add_argument("--shared-from", help="copy shared objects from this folder of an earlier "
                     "run (its <build-dir>/shared) instead of compiling them")
    mut.add_argument("--stop-on-failure", action="store_true",
                     help="after a test fails (not by time-out), start no further test")
    opts = parser.parse_args()
    if opts.src_root:
        MUTANT["src_root"] = Path(opts.src_root).resolve()
    if opts.shared_from:
        MUTANT["shared_from"] = Path(opts.shared_from).resolve()
    stop = threading.Event()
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

    build_dir.mkdir(parents=True, exist_ok=True)
    cache = build_dir / "shared"
    shutil.rmtree(cache, ignore_errors=True)
    cache.mkdir()

    slots = Slots(max(1, opts.jobs))
    sched = Scheduler(slots)
    lock = threading.Lock()
    builds = {}
    for cfg, b, _, _ in selected:
        builds.setdefault((b.name, cfg), Build(b, cfg, build_dir))
    by_digest = {}
    shared = {}
    results = {}
    test_times = {}
    start = time.monotonic()

    def finish_build(build):
        if build.ok:
            state, detail = "built", ""
        else:
            state = "BUILD FAILED"
            first = next((line.strip()[:120] for line in
                          build.log.read_text(errors="replace").splitlines()
                          if line.startswith("%") or ": error" in line), build.why)
            detail = f": {first}"
        how = f"same Verilator output as {build.same_as.name}" if build.same_as else \
            f"verilate {build.vtime:.1f} s, compile {build.ctime:.1f} s"
        print(f"{state} {build.name} ({how}){detail} ({rel(build.log)})", flush=True)

    def test_fn(build, tid, test, plusargs):
        def fn():
            if opts.stop_on_failure and stop.is_set():
                print(f"SKIP {tid}: an earlier test failed", flush=True)
                return
            if not build.ok:
                res = (False, "bench did not build", 0.0, build.log)
            else:
                res = run_test(build, test, plusargs, opts.timeout)
            if not res[0] and not res[1].startswith("time-out"):
                stop.set()
            with lock:
                test_times[tid] = res[2]
                report(known, results, tid, *res)
        return fn

    tests_of = {}
    for cfg, b, t, p in selected:
        tests_of.setdefault((b.name, cfg), []).append((f"{cfg}/{b.name}/{t}", t, p))

    def add_tests(build, deps):
        for tid, test, plusargs in tests_of[(build.bench.name, build.cfg)]:
            sched.add(Task("run", tid, RUN_GUESS,
                           test_fn(build, tid, test, plusargs)), deps)

    def compile_fn(build):
        def fn():
            build.compile(slots)
            with lock:
                finish_build(build)
        return fn

    def verilate_fn(build, cost):
        def fn():
            build.verilate()
            cmds = build.dry_run() if build.ok is not False else {}
            with lock:
                if build.ok is False:
                    finish_build(build)
                    add_tests(build, ())
                    return
                twin = by_digest.get(build.digest)
                if twin is not None:
                    # Compiled once: its twin's simulator runs this build's tests.
                    build.same_as = twin

                    def copy_state(build=build, twin=twin):
                        build.ok, build.why = twin.ok, twin.why
                        with lock:
                            finish_build(build)
                    wait = sched.add(Task("link", build.name, 0.0, copy_state),
                                     [twin.compile_task])
                    add_tests(build, [wait])
                    return
                by_digest[build.digest] = build
                deps = []
                for objname, cmd in cmds.items():
                    words = cmd.split()
                    src = words[-1]
                    if os.path.realpath(os.path.join(build.obj, src)).startswith(
                            os.path.realpath(build.obj) + os.sep):
                        continue
                    norm = cmd.replace(src, os.path.realpath(os.path.join(build.obj, src)))
                    key = hashlib.sha256(norm.encode()).hexdigest()
                    if key not in shared:
                        item = Shared(key, cmd, build, objname, cache)
                        item.task = sched.add(Task("shared", objname, 10.0, item.compile))
                        shared[key] = item
                    build.shared.append((shared[key], objname))
                    deps.append(shared[key].task)
                build.compile_task = sched.add(Task("compile", build.name, cost * 0.7,
                                                    compile_fn(build)), deps)
                add_tests(build, [build.compile_task])
        return fn

    for (name, cfg), build in sorted(builds.items()):
        guess = source_bytes(build.bench) / 500.0 + (1.0 if cfg == "edge_dsp" else 0.0)
        task = Task("verilate", build.name, guess * 0.3, verilate_fn(build, guess))
        # Until its compile and run tasks exist, the chain behind a Verilator run is estimated.
        task.priority = guess + RUN_GUESS
        sched.tasks.append(task)
    with sched.cond:
        sched.cond.notify_all()
    sched.run()

    # Figures of this run: per build and in total.
    wall = time.monotonic() - start
    print(f"times: {wall:.0f} s wall on {slots.total} job slots ({slots.source}); per build: "
          f"verilate / compile wall s (CPU s), tests: count, sum of run s")
    total_cpu = 0.0
    for (name, cfg), build in sorted(builds.items(), key=lambda kv: -(kv[1].vcpu + kv[1].ccpu)):
        runs = [test_times.get(tid, 0.0) for tid, _, _ in tests_of[(name, cfg)]]
        total_cpu += build.vcpu + build.ccpu
        shared_note = f" (same Verilator output as {build.same_as.name})" if build.same_as else ""
        print(f"times: {build.name} {build.vtime:.1f} ({build.vcpu:.1f}) / {build.ctime:.1f} "
              f"({build.ccpu:.1f}), tests {len(runs)}, {sum(runs):.1f}{shared_note}")
    shared_cpu = sum(item.cpu for item in shared.values())
    reused = sum(1 for b in builds.values() for item, _ in b.shared
                 if item.path is not None and item.build is not b)
    print(f"times: shared objects: {len(shared)} compiled ({shared_cpu:.1f} s CPU), "
          f"{reused} copies used instead of compiles")
    print(f"times: builds {total_cpu + shared_cpu:.0f} s CPU, "
          f"tests {sum(test_times.values()):.0f} s")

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
        if pattern.split("/")[1] in (COV_BENCH, MUT_BENCH):
            continue  # a coverage check or a mutant (make coverage, make mutants report them)
        if not any(fnmatch.fnmatchcase(tid, pattern) for tid in all_ids):
            print(f"listed in known issues but no such test: {pattern}")
    print(f"{passed} passed, {failed} failed")
    if opts.summary:
        Path(opts.summary).write_text(f"{passed} passed, {failed} failed\n")
    return 1 if failed or errors or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
