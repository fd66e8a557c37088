#!/usr/bin/env python3
"""Reads the output of the CI targets (.ci/run) and ends it with one `N passed, N failed` line.

Counted: the test runner's tests (its summary file), the coverage checks, one per proof of
make formal, one per mutant of make mutants (killed, proved equivalent or waived: passed; a
survivor listed in doc/known-issues.rst is expected, like a listed failing test, and counted in
neither), and lint and elab as one check each. A target that failed under make without a failure
of its own in these counts is one failed check; so is a missing summary line.
Usage: summary.py <log of make> <summary file of the test runner> <exit status of make>
"""

import re
import sys

TARGETS = ("lint", "test", "elab", "coverage", "formal", "mutants")


def category(target):
    """CI target of a make target name (make's `*** [...: name] Error` lines)."""
    for name in TARGETS:
        if target.startswith(name.rstrip("s")):
            return name
    return "test" if target == "traces" else "other"


def main():
    log_path, test_summary, make_status = sys.argv[1], sys.argv[2], int(sys.argv[3])
    lines = open(log_path, errors="replace").read().splitlines()
    passed = dict.fromkeys(TARGETS, 0)
    failed = dict.fromkeys(TARGETS + ("other",), 0)
    notes = []
    make_errors = dict.fromkeys(TARGETS + ("other",), 0)
    cov = mut = None
    for line in lines:
        m = re.search(r"\*\*\* \[(?:[^\]]*: )?([^\]:]+)\] Error \d+", line)
        if m:
            make_errors[category(m.group(1).strip())] += 1
        if re.match(r"formal \S+: PASS", line):
            passed["formal"] += 1
        elif re.match(r"formal .*: proof failed or undecided", line):
            failed["formal"] += 1
        m = re.match(r"coverage: (\d+) checks passed, (\d+) failed, (\d+) expected", line)
        if m:
            cov = m
        m = re.match(r"mutants: (\d+) killed, (\d+) survived \((\d+) listed in known issues\), "
                     r"(\d+) equivalent, (\d+) waived", line)
        if m:
            mut = [int(g) for g in m.groups()]
    try:
        m = re.fullmatch(r"(\d+) passed, (\d+) failed\n?", open(test_summary).read())
    except OSError:
        m = None
    if m:
        passed["test"], failed["test"] = int(m.group(1)), int(m.group(2))
    else:
        notes.append(f"test: no summary from the test runner ({test_summary})")
        failed["test"] += 1
    if cov:
        passed["coverage"], failed["coverage"] = int(cov.group(1)), int(cov.group(2))
    else:
        notes.append("coverage: no summary line")
        failed["coverage"] += 1
    if mut:
        killed, survived, listed, equivalent, waived = mut
        passed["mutants"] = killed + equivalent + waived
        failed["mutants"] = survived - listed
    else:
        notes.append("mutants: no summary line")
        failed["mutants"] += 1
    for name in ("lint", "elab"):
        passed[name] = 0 if make_errors[name] else 1
    if passed["formal"] == 0 and failed["formal"] == 0:
        notes.append("formal: no proof reported")
        failed["formal"] += 1
    for name in make_errors:
        if make_errors[name] and not failed[name]:
            notes.append(f"{name}: {make_errors[name]} make target(s) failed")
            failed[name] += make_errors[name]
    if make_status and not any(failed.values()):
        notes.append(f"make exited with status {make_status}")
        failed["other"] += 1
    for note in notes:
        print(f"ci: {note}")
    print("ci: " + ", ".join(f"{t} {passed[t]}/{passed[t] + failed[t]}" for t in TARGETS))
    total_passed, total_failed = sum(passed.values()), sum(failed.values())
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed or make_status else 0


if __name__ == "__main__":
    sys.exit(main())
