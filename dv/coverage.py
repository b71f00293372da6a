#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the test list under Verilator."""

import argparse
import functools
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import read_known, read_list, test_passed  # noqa: E402

TARGET = 90.0
TIMEOUT = 3600
log = functools.partial(print, flush=True)

# Compile unoptimized, because the top-level testbench becomes C++ functions that the
# compiler takes most of an hour to optimize
BUILD = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
         "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
         "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0", "rtl/lint/waivers.vlt"]

# Testbench files count for their cover points only, and the simulator's own package not at all
CONFIG = """`verilator_config
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
// Reference models widen bus fields into int and longint arithmetic and assign the results back
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"
// Clock half periods come from plusargs, so their delays are not constants
lint_off -rule ZERODLY -file "*dv/*"
// The read and write spans sit in the timing parameter array they are computed from, which
// costs simulation speed only
lint_off -rule UNOPTFLAT -file "*rtl/chn_timing.v"
"""


def run(command, log_path, timeout):
    with open(log_path, "w") as handle:
        handle.write("$ %s\n" % " ".join(map(shlex.quote, command)))
        handle.flush()
        try:
            return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"


def read_waivers(path):
    """Turn each 'file:first[-last] reason' line into a commented coverage_off line."""
    config, problems = "", []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = re.match(r"(\S+):(\d+(?:-\d+)?)\s+(\S+(?:\s+\S+){2,})$", line.strip())
            if match and os.path.isfile(match.group(1)):
                config += '// %s\ncoverage_off -file "*%s" -lines %s\n' % match.group(3, 1, 2)
            elif line.strip() and not line.startswith("#"):
                problems.append("%s:%d names no file and line, or no reason" % (path, number))
    pragmas = subprocess.run(["grep", "-rn", "coverage_off", "rtl"], capture_output=True,
                             text=True).stdout.splitlines()
    return config, problems + ["coverage pragma in the RTL, " + line for line in pragmas]


def plan_points(path):
    """Cover point names: the first cell of each row of the test plan's cover point table."""
    with open(path) as handle:
        section = re.search(r"^Test plan\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{3,}\n|\Z)", handle.read(),
                            re.M | re.S)
    table = section and re.search(r"\* - Cover point\n(.*?)(?=\.\. list-table|\Z)",
                                  section.group(1), re.S)
    return table and re.findall(r"^\s*\* - ``(\w+)``", table.group(1), re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--plan", default="doc/interface.rst")
    parser.add_argument("--build", action="append", default=[],
                        help="NAME=FILELIST: a shipped build and its top-level testbench list")
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--result", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()
    outdir = os.path.abspath(opts.outdir)
    os.makedirs(outdir, exist_ok=True)
    started = time.time()

    # Exclusions come from the waiver file alone
    waivers, problems = read_waivers(opts.waivers)
    log("".join("coverage: %s\n" % problem for problem in problems), end="")
    results = [("FAIL" if problems else "PASS", "coverage_waivers")]
    config = os.path.join(outdir, "coverage.vlt")
    with open(config, "w") as handle:
        handle.write(CONFIG + waivers)

    # One model per file list, top and parameters; each of its tests runs it with plusargs
    models, refused = {}, []
    for name, filelist, top, seed, extra in read_list(opts.list):
        if opts.only not in name:
            continue
        words = shlex.split(extra)
        build = tuple(w for w in words if w[:2] == "-G" or w[-2:] == ".c")
        plusargs = [w for w in words if w[0] == "+"] + ["+verilator+seed+" + seed]
        # Verilator randomizes the start state of the whole model, not only the named modules
        plusargs += ["+verilator+rand+reset+2" for w in words if w.startswith("random_start=")]
        if len(build) + len(plusargs) - 1 < len(words):
            log("coverage: %s has arguments that Verilator is not given" % name)
            refused.append((name, filelist, False, None))
            continue
        models.setdefault((filelist, top) + build, []).append((name, filelist, plusargs))
    log("coverage: %d tests on %d models, %d jobs" % (sum(map(len, models.values())),
                                                      len(models), opts.jobs))

    def run_test(folder, name, filelist, plusargs):
        data, test_log = (os.path.join(outdir, name + suffix) for suffix in (".dat", ".log"))
        if os.path.exists(data):
            os.remove(data)
        start = time.time()
        code = run([folder + "/Vtb"] + plusargs + ["+verilator+coverage+file+" + data],
                   test_log, TIMEOUT)
        with open(test_log, errors="replace") as handle:
            ok = test_passed(code, handle.read()) and os.path.exists(data)
        log("%s verilator_%s %.0f s" % ("PASS" if ok else "FAIL", name, time.time() - start))
        return name, filelist, ok, data

    def compile_model(key):
        folder = os.path.join(outdir, "model_%s_%d" % (key[1], sorted(models).index(key)))
        start = time.time()
        code = run(BUILD + ["-j", str(opts.jobs), config, "-f", key[0], "--top-module", key[1],
                            "-Mdir", folder, "-o", "Vtb"] + list(key[2:]), folder + ".log",
                   TIMEOUT)
        log("coverage: built %s in %.0f s%s" % (folder, time.time() - start,
                                                 ", exit %s" % code if code else ""))
        if code != 0:
            return [(name, filelist, False, None) for name, filelist, _ in models[key]]
        return [runs.submit(run_test, folder, *test) for test in models[key]]

    # Build the models with the most tests first, and run each test once its model is built
    with ThreadPoolExecutor(max(1, opts.jobs // 2)) as compiles, \
            ThreadPoolExecutor(opts.jobs) as runs:
        pending = [compiles.submit(compile_model, key)
                   for key in sorted(models, key=lambda key: -len(models[key]))]
        ran = refused + [test if isinstance(test, tuple) else test.result()
                         for future in pending for test in future.result()]
    known = read_known(opts.known)
    for name, _, ok, _ in ran:
        results.append(("PASS" if ok else "FAIL", "verilator_" + name))
        if not ok:
            log("coverage: verilator_%s failed (%s), log %s/%s.log" % (
                name, known.get("verilator_" + name, "not a known issue"), outdir, name))

    # Per build: its own top-level tests and every unit test, with instance paths and parameter
    # suffixes dropped so that the points of one RTL line merge across testbenches
    builds = dict(entry.split("=", 1) for entry in opts.build)
    tops = {name: build for build, path in builds.items() for name, filelist, _, _ in ran
            if filelist == path or "-f " + path in pathlib.Path(filelist).read_text()}
    counts = {}
    for build in builds:
        merged = os.path.join(outdir, "merged_%s.dat" % build)
        inputs = [data for name, _, ok, data in ran if ok and tops.get(name, build) == build]
        for data in inputs:
            with open(data, encoding="latin-1") as source:
                text = re.sub("\x01h\x02[^\x01']*", "", source.read())
                text = re.sub("(\x01page\x02[^\x01']*?)__[^\x01']*", r"\1", text)
            with open(data + ".merge", "w", encoding="latin-1") as target:
                target.write(text)
        summary = ""
        if os.path.exists(merged):
            os.remove(merged)
        if build in [tops.get(name) for name, _, ok, _ in ran if ok]:
            run(["verilator_coverage", "--write", merged] + [data + ".merge" for data in inputs],
                merged + ".log", TIMEOUT)
            summary = subprocess.run(["verilator_coverage", "--report", "summary", merged],
                                     capture_output=True, text=True).stdout
            subprocess.run(["verilator_coverage", "--annotate", merged[:-4] + "_annotated",
                            "--annotate-min", "1", merged], capture_output=True)
            with open(merged, encoding="latin-1") as handle:
                for name, count in re.findall(r"\x01t\x02user\x01.*\x01o\x02(\w+).*' (\d+)",
                                              handle.read()):
                    counts[name] = max(counts.get(name, 0), int(count))
        log("coverage: %s build, %d data files\n%s" % (build, len(inputs), summary))
        for kind in ("line", "branch"):
            figure = re.search(r"^\s*%s\s*:\s*([\d.]+)%%\s*\(\s*\d+/\s*[1-9]" % kind, summary, re.M)
            ok = figure and float(figure.group(1)) >= TARGET
            results.append(("PASS" if ok else "FAIL", "coverage_%s_%s" % (build, kind)))

    # Cover points of the test plan, each hit by a passing test
    points = plan_points(opts.plan)
    if not points:
        log("coverage: no cover points in a test plan section of %s" % opts.plan)
        results.append(("FAIL", "coverage_test_plan"))
    for point in points or []:
        log("coverage: cover point %s hit %d times" % (point, counts.get(point, 0)))
        results.append(("PASS" if counts.get(point) else "FAIL", "cover_" + point))

    with open(opts.result, "w") as handle:
        handle.write("".join("%s %s\n" % result for result in results))
    failed = [name for verdict, name in results if verdict == "FAIL"]
    log("coverage: took %.0f s, failed: %s" % (time.time() - started, " ".join(failed)))
    log("%d passed, %d failed" % (len(results) - len(failed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
