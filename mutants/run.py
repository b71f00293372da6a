#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the RTL and run the test that must catch it."""

import argparse
import difflib
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
from job_slots import Slots, read_durations, run_measured, run_queue  # noqa: E402
from run_tests import expand_args, read_list, test_passed  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test"]
COPIED = ["rtl", "dv", "sw"]


def read_rows(path, width):
    """Read tab-separated rows; each row gets the commit named by the comment above it."""
    rows = []
    commit = None
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if line.startswith("#"):
                match = re.search(r"commit ([0-9a-f]{7,40})", line)
                if match:
                    commit = match.group(1)
                continue
            if not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) < width:
                raise SystemExit("%s:%d: expected %d tab-separated fields, found %d"
                                 % (path, number, width, len(fields)))
            rows.append(fields + [commit])
    return rows


def first_reason(text):
    """Return the first line that explains a failure, for the record."""
    lines = [l.strip() for l in text.splitlines() if l.strip()]
    for line in lines:
        if line.startswith(("FAIL", "ERROR", "FATAL")) or " FAIL" in line:
            return line[:160]
    return lines[-1][:160] if lines else "no output"


def run(command, cwd, log_path, timeout, env=None):
    """Run one command; return its exit code or 'timeout', and its output."""
    with open(log_path, "w") as log:
        code, _ = run_measured(shlex.split(command), log, timeout, cwd=cwd, env=env)
    with open(log_path, errors="replace") as log:
        return code, log.read()


def locate(source, path, lines, number, old, commit):
    """Find the table's line in the working copy: at its number, or where edits since the
    row's commit moved it. Return None when the line is gone."""
    index = number - 1
    if commit:
        shown = subprocess.run(["git", "show", "%s:%s" % (commit, path)], cwd=source,
                               capture_output=True, text=True)
        if shown.returncode == 0:
            before = shown.stdout.split("\n")
            if index >= len(before) or before[index].strip() != old:
                return None
            matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
            for tag, i1, i2, j1, _ in matcher.get_opcodes():
                if tag == "equal" and i1 <= index < i2:
                    return j1 + index - i1
            return None
    if index < len(lines) and lines[index].strip() == old:
        return index
    return None


def git(source, *args):
    return subprocess.run(["git"] + list(args), cwd=source, capture_output=True,
                          text=True).stdout


def unit_hits(source, commit, folder, unit, old):
    """Return (file, index) of each line holding the old text in the unit's files, in the
    working copy or, given a commit, in that commit."""
    if commit:
        names = git(source, "ls-tree", "--name-only", "%s:%s" % (commit, folder)).split()
    else:
        names = os.listdir(os.path.join(source, folder))
    hits = []
    for name in sorted(names):
        stem, ext = os.path.splitext(name)
        if ext != ".v" or not (stem == unit or stem.startswith(unit + "_")):
            continue
        path = os.path.join(folder, name)
        if commit:
            text = git(source, "show", "%s:%s" % (commit, path))
        else:
            with open(os.path.join(source, path)) as handle:
                text = handle.read()
        hits += [(path, i) for i, line in enumerate(text.split("\n")) if line.strip() == old]
    return hits


def resolve(row, source):
    """Return the file and index of a row's line in the working copy, following it into
    another file of its unit when a split moved it there, or None and the reason."""
    fields = dict(zip(COLUMNS, row))
    path = os.path.join(source, fields["file"])
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    index = locate(source, fields["file"], lines, int(fields["line"]), fields["old"], row[-1])
    if index is not None:
        return fields["file"], index, ""

    # Take the old text where it is unique among the unit's files, at the commit and now
    folder = os.path.dirname(fields["file"])
    now = unit_hits(source, None, folder, fields["unit"], fields["old"])
    then = unit_hits(source, row[-1], folder, fields["unit"], fields["old"]) if row[-1] else now
    if len(now) == 1 and len(then) == 1:
        return now[0][0], now[0][1], ""
    return None, None, "%s:%s not followed; %s*.v hold its old text %d times, %d at the " \
        "row's commit" % (fields["file"], fields["line"], os.path.join(folder, fields["unit"]),
                          len(now), len(then))


def baseline_copy(opts):
    """Copy the unchanged sources, on which each test runs once: a fault only counts against a
    test that passes without it."""
    work = os.path.join(opts.scratch, "baseline")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in COPIED:
        if os.path.isdir(os.path.join(opts.source, folder)):
            shutil.copytree(os.path.join(opts.source, folder), os.path.join(work, folder))
    return work


def baseline(opts, tests, work, test):
    filelist, top, seed, args = tests[test]
    args = expand_args(args, seed, opts.random_start, opts.random_module)
    command = opts.template.format(list=filelist, top=top, seed=seed, args=args, dut=top,
                                   cache=os.path.join(work, "sim_cache"))
    code, text = run(command, work, os.path.join(opts.outdir, "baseline.%s.log" % test),
                     opts.timeout)
    return code != "timeout" and test_passed(code, text)


def plant(row, source, scratch):
    """Copy the sources and change the one line; return the copy and the file and line
    planted, or None and the reason the line was not found."""
    fields = dict(zip(COLUMNS, row))
    work = os.path.join(scratch, "mutant_" + fields["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in COPIED:
        if os.path.isdir(os.path.join(source, folder)):
            shutil.copytree(os.path.join(source, folder), os.path.join(work, folder))
    file, index, reason = resolve(row, source)
    if file is None:
        return work, None, reason
    path = os.path.join(work, file)
    with open(path) as handle:
        lines = handle.read().split("\n")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + fields["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return work, (file, index + 1), ""


def judge(row, opts, tests):
    fields = dict(zip(COLUMNS, row))
    name = "mutant_" + fields["id"]
    start = time.time()
    if fields["test"] not in tests:
        return name, "no-test", "test %s is not in the test list" % fields["test"], 0.0
    filelist, _, seed, _ = tests[fields["test"]]
    work, planted, gone = plant(row, opts.source, opts.scratch)
    moved = ""
    if planted is not None and planted != (fields["file"], int(fields["line"])):
        moved = ", line moved to %s:%d" % planted
    try:
        if planted is None:
            return name, "line-gone", gone, time.time() - start

        # Build the faulted unit alone, so that a compile error is never taken for a kill
        module = os.path.splitext(os.path.basename(planted[0]))[0]
        # Each copy keeps its own simulator builds, because its sources differ from every other's
        cache = os.path.join(work, "sim_cache")
        build = opts.template.format(list=filelist, top=module, seed=seed, args="", dut=module,
                                     cache=cache)
        code, text = run(build, work, os.path.join(opts.outdir, name + ".build.log"),
                         opts.timeout)
        if code != 0:
            return name, "no-build", first_reason(text) + moved, time.time() - start

        # Run the table's test, then any test added since for this fault
        for test in [fields["test"]] + opts.added.get(fields["id"], []):
            if test not in tests:
                return name, "no-test", "test %s is not in the test list" % test, 0.0
            if not opts.baseline.get(test):
                return name, "no-baseline", "%s fails without the fault" % test, \
                    time.time() - start
            filelist, top, seed, args = tests[test]
            args = expand_args(args, seed, opts.random_start, opts.random_module)
            command = opts.template.format(list=filelist, top=top, seed=seed, args=args,
                                           dut=module, cache=cache)
            log_path = os.path.join(opts.outdir, "%s.%s.log" % (name, test))
            code, text = run(command, work, log_path, opts.timeout)
            if code == "timeout":
                return name, "time-out", "%s gave no result after %d s%s" % (
                    test, opts.timeout, moved), time.time() - start
            if not test_passed(code, text):
                return name, "killed", "by %s: %s%s" % (test, first_reason(text), moved), \
                    time.time() - start
        # A survivor listed as equivalent must be proved so on this copy, in runs that prove
        if fields["id"] in opts.equivalent and not opts.prove_equivalent:
            return name, "not-rerun", "equivalent by proof in %s, not rerun%s" % (
                opts.equivalent[fields["id"]], moved), time.time() - start
        if fields["id"] in opts.equivalent:
            config = os.path.join(opts.source, opts.equivalent[fields["id"]])
            log_path = os.path.join(opts.outdir, name + ".eqv.log")
            # The proof holds one job slot, so it runs one solver at a time
            code, text = run("bash %s %s %s %s %s" % (
                os.path.join(opts.source, "formal", "eqv", "prove.sh"), config, opts.source, work,
                os.path.join(work, "eqv")), opts.source, log_path, opts.eqv_timeout,
                dict(os.environ, EQV_JOBS="1"))
            if code == 0:
                return name, "equivalent", "proved by %s%s" % (opts.equivalent[fields["id"]], moved), \
                    time.time() - start
            return name, "survived", "equivalence not proved (%s)%s" % (first_reason(text), moved), \
                time.time() - start
        return name, "survived", "%s passed with the fault in%s" % (
            ", ".join([fields["test"]] + opts.added.get(fields["id"], [])), moved), \
            time.time() - start
    finally:
        if not opts.keep:
            shutil.rmtree(work, ignore_errors=True)


def show_lines(opts):
    """Print where each selected row's line is in the working copy; fail on any not found."""
    rows = read_rows(opts.table, len(COLUMNS))
    units = set(opts.units.split(",")) if opts.units else None
    ids = set(opts.only.split(",")) if opts.only else None
    rows = [r for r in rows if (not units or r[1] in units) and (not ids or r[0] in ids)]
    failed = 0
    for row in rows:
        file, index, reason = resolve(row, os.path.abspath("."))
        if file is None:
            failed += 1
            print("FAIL mutant_%-4s %s" % (row[0], reason))
        else:
            print("PASS mutant_%-4s %s:%s is at %s:%d" % (row[0], row[2], row[3], file, index + 1))
    print("%d rows, %d not found" % (len(rows), failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="mutants/table.tsv")
    parser.add_argument("--waivers", default="mutants/waivers.tsv")
    parser.add_argument("--added", default="mutants/added_tests.tsv",
                        help="tests written after a fault survived its table test")
    parser.add_argument("--equivalent", default="mutants/equivalent.tsv",
                        help="survivors with an equivalence proof, each with its eqy configuration")
    parser.add_argument("--eqv-timeout", type=int, default=3000)
    parser.add_argument("--prove-equivalent", action="store_true",
                        help="run the equivalence proof of each listed survivor")
    parser.add_argument("--equivalent-only", action="store_true",
                        help="run only the faults listed as equivalent")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--template", required="--lines" not in sys.argv)
    parser.add_argument("--random-start", default="")
    parser.add_argument("--random-module", default="")
    parser.add_argument("--outdir", required="--lines" not in sys.argv)
    parser.add_argument("--scratch", default="",
                        help="folder for the faulted copies, outside the repository")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--only", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--keep", action="store_true", help="keep the faulted copies")
    parser.add_argument("--lines", action="store_true",
                        help="print each row's file and line in the working copy, run nothing")
    opts = parser.parse_args()
    if opts.lines:
        return show_lines(opts)

    opts.source = os.path.abspath(".")
    opts.outdir = os.path.abspath(opts.outdir)
    os.makedirs(opts.outdir, exist_ok=True)
    own_scratch = not opts.scratch
    if own_scratch:
        opts.scratch = tempfile.mkdtemp(prefix="chn_mutants_")
    opts.scratch = os.path.abspath(opts.scratch)
    if os.path.commonpath([opts.scratch, opts.source]) == opts.source:
        print("mutants: the scratch folder %s is inside the repository" % opts.scratch)
        print("0 passed, 1 failed")
        return 1
    os.makedirs(opts.scratch, exist_ok=True)

    rows = read_rows(opts.table, len(COLUMNS))
    waivers = {}
    if os.path.exists(opts.waivers):
        for fields in read_rows(opts.waivers, 2):
            waivers["mutant_" + fields[0]] = fields[1]
    if len(waivers) > 2:
        print("mutants: %d waivers, at most two are allowed" % len(waivers))
        print("0 passed, 1 failed")
        return 1
    equivalent_path, opts.equivalent = opts.equivalent, {}
    if os.path.exists(equivalent_path):
        for fields in read_rows(equivalent_path, 3):
            opts.equivalent[fields[0]] = fields[1]
    added_path, opts.added = opts.added, {}
    if os.path.exists(added_path):
        for fields in read_rows(added_path, 3):
            opts.added.setdefault(fields[0], []).append(fields[1])
    if opts.equivalent_only:
        rows = [r for r in rows if r[0] in opts.equivalent]
    if opts.units:
        units = set(opts.units.split(","))
        rows = [r for r in rows if r[1] in units]
    if opts.only:
        ids = set(opts.only.split(","))
        rows = [r for r in rows if r[0] in ids]
    if not rows:
        print("mutants: no mutant selected")
        print("0 passed, 1 failed")
        return 1
    tests = {test[0]: test[1:] for test in read_list(opts.tests)}

    opts.slots = Slots(opts.jobs)
    print("mutants: %d faults on %s, copies in %s" % (
        len(rows), "the shared job pool" if opts.slots.shared else "%d jobs" % opts.jobs,
        opts.scratch), flush=True)
    opts.durations = read_durations()
    opts.baseline = {}
    work = baseline_copy(opts)
    passed = failed = waived = not_rerun = 0
    records = {}
    position = {row[0]: index for index, row in enumerate(rows)}

    # A fault runs once the baselines of its tests are done. Steps start longest first by the
    # durations table, a baseline ranking by itself and its longest fault, so that no
    # equivalence proof starts last.
    def estimate(row):
        return opts.durations.get("mutant_" + row[0], 10.0)

    waiting = {row[0]: {t for t in [row[7]] + opts.added.get(row[0], []) if t in tests}
               for row in rows}
    users, lock = {}, threading.Lock()
    for row in rows:
        for test in waiting[row[0]]:
            users.setdefault(test, []).append(row)

    def step(job):
        if job[0] == "mutant":
            return (job, judge(job[1], opts, tests)), []
        ok = baseline(opts, tests, work, job[1])
        ready = []
        with lock:
            opts.baseline[job[1]] = ok
            for row in users[job[1]]:
                waiting[row[0]].discard(job[1])
                if not waiting[row[0]]:
                    ready.append((estimate(row), ("mutant", row)))
        return (job, ok), ready

    jobs = [(opts.durations.get(t, 20.0) + max(map(estimate, users[t])), ("baseline", t))
            for t in sorted(users)]
    jobs += [(estimate(row), ("mutant", row)) for row in rows if not waiting[row[0]]]
    for (kind, row), result in run_queue(opts.slots, jobs, step):
        if kind == "baseline":
            print("mutants: baseline %-20s %s" % (row, "passes" if result else "FAILS"),
                  flush=True)
            continue
        name, status, reason, seconds = result
        where = "%s:%s %s" % (row[2], row[3], row[7])
        if status in ("killed", "equivalent"):
            passed += 1
            verdict = "PASS"
        elif status == "not-rerun":
            not_rerun += 1
            verdict = "NOT-RERUN"
        elif status == "survived" and name in waivers:
            waived += 1
            verdict = "WAIVED"
            reason = waivers[name]
        else:
            failed += 1
            verdict = "FAIL"
        print("%-9s %-10s %-10s %6.1f s  %s  (%s)" % (verdict, name, status, seconds, where,
                                                   reason), flush=True)
        records[position[row[0]]] = [row[0], status, "%.1f" % seconds, row[7], reason]

    with open(os.path.join(opts.outdir, "results.tsv"), "w") as handle:
        handle.write("id\tstatus\tseconds\ttest\treason\n")
        handle.write("".join("\t".join(records[key]) + "\n" for key in sorted(records)))
    with open(os.path.join(opts.outdir, "durations.tsv"), "w") as handle:
        handle.write("".join("mutant_%s %s\n" % (records[key][0], records[key][2])
                             for key in sorted(records)))
    if not opts.keep:
        shutil.rmtree(work, ignore_errors=True)
    if own_scratch and not opts.keep:
        shutil.rmtree(opts.scratch, ignore_errors=True)
    if waived:
        print("%d survivors waived in %s" % (waived, opts.waivers))
    if not_rerun:
        print("%d survivors equivalent by proof, not rerun (their proofs run with "
              "--prove-equivalent)" % not_rerun)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
