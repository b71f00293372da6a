#!/usr/bin/env python3
"""Run the test list and print one result line per test and a closing count."""

import argparse
import re
import os
import shlex
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from job_slots import Slots, read_durations, run_measured, run_queue  # noqa: E402

# Seconds assumed for a test that the durations table does not list
TOP_ESTIMATE = 60.0
UNIT_ESTIMATE = 20.0


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            name, filelist, top, seed = words[:4]
            tests.append((name, filelist, top, seed, " ".join(words[4:])))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def test_passed(code, text):
    """A test passes with exit code 0, a PASS line and no FAIL line."""
    return (code == 0 and re.search(r"^(\[\w+\] )?PASS\b", text, re.M) is not None
            and re.search(r"^(\[\w+\] )?FAIL\b", text, re.M) is None)


def expand_args(args, seed, start_template, module_template):
    """Replace a random_start=MODULE,... word by the simulator's own options."""
    words = []
    for word in shlex.split(args):
        if word.startswith("random_start="):
            words.append(start_template.format(seed=seed))
            for module in word.partition("=")[2].split(","):
                words.append(module_template.format(module=module))
        else:
            words.append(word)
    return " ".join(words)


def run_one(test, template, outdir, cache, timeout, start_template, module_template):
    name, filelist, top, seed, args = test
    args = expand_args(args, seed, start_template, module_template)
    command = template.format(list=filelist, top=top, seed=seed, args=args, dut="chn_dmc",
                              cache=cache)
    log_path = os.path.join(outdir, name + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        code, cpu = run_measured(shlex.split(command), log, timeout)
    with open(log_path, errors="replace") as log:
        text = log.read()
    return name, test_passed(code, text), code, time.time() - start, cpu, log_path


def estimate(test, durations):
    """Last known seconds of a test, else of its coverage run, which orders tests alike, else a
    guess by its testbench."""
    guess = TOP_ESTIMATE if test[2] == "tb_top" else UNIT_ESTIMATE
    return durations.get(test[0], durations.get("verilator_" + test[0], guess))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--template", required=True)
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--cache", default="",
                        help="simulator build folder shared by the tests, by default in outdir")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--random-start", default="")
    parser.add_argument("--random-module", default="")
    opts = parser.parse_args()

    os.makedirs(opts.outdir, exist_ok=True)
    cache = os.path.abspath(opts.cache or os.path.join(opts.outdir, "sim_cache"))
    tests = read_list(opts.list)
    if opts.only:
        tests = [t for t in tests if opts.only in t[0]]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    known = read_known(opts.known)

    # Longest first by the durations table, so that no long test starts last
    durations = read_durations()
    slots = Slots(opts.jobs)
    print("running %d tests on %s, longest first" % (
        len(tests), "the shared job pool" if slots.shared else "%d jobs" % opts.jobs), flush=True)
    failed = passed = known_failed = 0
    started = time.time()
    cpu_total = 0.0
    measured = []
    for name, ok, code, seconds, cpu, log in run_queue(
            slots, [(estimate(t, durations), t) for t in tests],
            lambda t: (run_one(t, opts.template, opts.outdir, cache, opts.timeout,
                               opts.random_start, opts.random_module), [])):
        cpu_total += cpu
        measured.append("%s %.0f\n" % (name, cpu))
        times = "%6.1f s %6.1f cpu s" % (seconds, cpu)
        if ok:
            passed += 1
            print("PASS        %-28s %s" % (name, times), flush=True)
        elif name in known:
            known_failed += 1
            print("KNOWN-FAIL  %-28s %s  exit %s  (%s) log %s"
                  % (name, times, code, known[name], log), flush=True)
        else:
            failed += 1
            print("FAIL        %-28s %s  exit %s  log %s" % (name, times, code, log), flush=True)
    with open(os.path.join(opts.outdir, "durations.tsv"), "w") as handle:
        handle.write("".join(sorted(measured)))
    print("test: %.0f cpu s in %d tests, %.0f s wall" % (cpu_total, len(tests),
                                                      time.time() - started))
    if known_failed:
        print("%d known failures, listed as known issues in the README" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
