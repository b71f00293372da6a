#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the test list under Verilator."""

import argparse
import functools
import heapq
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from job_slots import Slots, read_durations, run_measured  # noqa: E402
from run_tests import read_known, read_list, test_passed  # noqa: E402

TARGET = 90.0
TIMEOUT = 3600
log = functools.partial(print, flush=True)

VERILATE = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
            "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
            "--timescale", "1ns/1ps", "rtl/lint/waivers.vlt"]

# A model whose runs take longer than its build has its evaluation optimized at -O1, which
# ran the top-level tests five to eight times faster than -O0 for half as much build time
# again. Any file over LARGE bytes stays unoptimized, because the top-level testbench's
# test program becomes one function of some 350,000 lines, which the compiler takes most of
# an hour to optimize. Verilator's own library is shared by all models, so its level is fixed.
LARGE = 8 << 20


def levels(fast):
    return ["OPT_FAST=" + fast, "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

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


def run(command, log_path, timeout, mode="w"):
    """Run a command into its log; return its exit code and its CPU seconds."""
    with open(log_path, mode) as handle:
        handle.write("$ %s\n" % " ".join(map(shlex.quote, command)))
        handle.flush()
        return run_measured(command, handle, timeout)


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
    log("coverage: %d tests on %d models" % (sum(map(len, models.values())), len(models)))

    def run_test(folder, name, filelist, plusargs):
        data, test_log = (os.path.join(outdir, name + suffix) for suffix in (".dat", ".log"))
        if os.path.exists(data):
            os.remove(data)
        start = time.time()
        code, cpu = run([folder + "/Vtb"] + plusargs + ["+verilator+coverage+file+" + data],
                        test_log, TIMEOUT)
        with open(test_log, errors="replace") as handle:
            ok = test_passed(code, handle.read()) and os.path.exists(data)
        log("%s verilator_%s %.0f s %.0f cpu s" % ("PASS" if ok else "FAIL", name,
                                                   time.time() - start, cpu))
        cpu_seconds["verilator_" + name] = cpu
        return name, filelist, ok, data

    # Every model is built with the same options, so that a model reuses the objects of
    # Verilator's own library that an earlier model compiled. The copies are dated now, which
    # their make rule needs, because it also depends on the model's newer makefile.
    runtime = os.path.join(outdir, "runtime")
    shutil.rmtree(runtime, ignore_errors=True)
    os.makedirs(runtime)
    runtime_lock = threading.Lock()

    def share_runtime(source, target):
        with runtime_lock:
            for path in pathlib.Path(source).glob("verilated*.o"):
                copy = os.path.join(target, path.name)
                if not os.path.exists(copy):
                    shutil.copyfile(path, copy)

    def write_makefile(folder, makefile):
        rules = "include %s\n" % makefile
        for path in pathlib.Path(folder).glob("*.cpp"):
            if "__Slow" not in path.name and path.stat().st_size > LARGE:
                rules += "".join("%s.o: %s\n" % (path.stem, rule) for rule in (
                    "override OPT_FAST = $(OPT_SLOW)", "override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                    "$(VK_PCH_H).slow.gch"))
        with open(os.path.join(folder, "levels.mk"), "w") as handle:
            handle.write(rules)
        return "levels.mk"

    # Verilate on one slot, then compile the C++ on as many slots as are free
    def compile_model(key, folder, fast):
        start = time.time()
        code, cpu = run(VERILATE + ["--output-groups", str(opts.jobs), config, "-f", key[0],
                                    "--top-module", key[1], "-Mdir", folder, "-o", "Vtb"]
                        + list(key[2:]), folder + ".log", TIMEOUT)
        extra = []
        while code == 0 and len(extra) + 1 < opts.jobs:
            token = slots.try_take()
            if token is None:
                break
            extra.append(token)
        if code == 0:
            share_runtime(runtime, folder)
            makefile = write_makefile(folder, "V%s.mk" % key[1])
            code, compile_cpu = run(["make", "-C", folder, "-f", makefile, "-j",
                                     str(len(extra) + 1)] + levels(fast), folder + ".log",
                                    TIMEOUT, "a")
            cpu += compile_cpu
        for token in extra:
            slots.give(token)
        if code == 0:
            share_runtime(folder, runtime)
        cpu_seconds[model_name(key)] = cpu
        log("coverage: built %s at %s in %.0f s on %d jobs, %.0f cpu s%s" % (
            folder, fast, time.time() - start, len(extra) + 1, cpu,
            ", exit %s" % code if code else ""))
        return code == 0

    # One queue of builds and runs, the longest first by the durations table. A build ranks
    # by itself and its runs together, and its runs join the queue once it is done.
    def model_name(key):
        return "model:" + ":".join(key)

    def estimate(name, guess):
        return durations.get(name, guess)

    def guess(filelist):
        return 60.0 if filelist in tops_of_builds else 20.0

    def work(job, token):
        try:
            if job[0] == "build":
                key, folder, fast = job[1:]
                try:
                    built = compile_model(key, folder, fast)
                except Exception as error:
                    log("coverage: building %s stopped: %s" % (folder, error))
                    built = False
                with queue:
                    for test in models[key]:
                        if built:
                            name = test[0]
                            heapq.heappush(ready, (-estimate("verilator_" + name, guess(test[1])),
                                                   name, ("run", folder, test)))
                        else:
                            ran.append((test[0], test[1], False, None))
                            total[0] -= 1
            else:
                try:
                    result = run_test(job[1], *job[2])
                except Exception as error:
                    log("FAIL verilator_%s stopped: %s" % (job[2][0], error))
                    result = (job[2][0], job[2][1], False, None)
                with queue:
                    ran.append(result)
        finally:
            slots.give(token)
            with queue:
                queue.notify_all()

    durations = read_durations()
    tops_of_builds = [entry.split("=", 1)[1] for entry in opts.build]
    slots = Slots(opts.jobs)
    queue = threading.Condition()
    cpu_seconds = {}
    ran, ready, workers = list(refused), [], []
    for index, key in enumerate(sorted(models)):
        runs = sum(estimate("verilator_" + test[0], guess(key[0])) for test in models[key])
        build = estimate(model_name(key), 300.0 if key[0] in tops_of_builds else 100.0)
        fast = "-O1" if runs > build else "-O0"
        chain = runs + build
        folder = os.path.join(outdir, "model_%s_%d" % (key[1], index))
        heapq.heappush(ready, (-chain, model_name(key), ("build", key, folder, fast)))
    total = [len(models) + sum(map(len, models.values()))]
    launched = 0
    while True:
        with queue:
            while not ready and launched < total[0]:
                queue.wait()
            if launched >= total[0]:
                break
        token = slots.take()
        with queue:
            job = heapq.heappop(ready)[2]
        launched += 1
        workers.append(threading.Thread(target=work, args=(job, token)))
        workers[-1].start()
    for worker in workers:
        worker.join()
    builds_cpu = sum(v for k, v in cpu_seconds.items() if k.startswith("model:"))
    log("coverage: %.0f cpu s in %d model builds, %.0f cpu s in %d runs" % (
        builds_cpu, len(models), sum(cpu_seconds.values()) - builds_cpu,
        len(cpu_seconds) - len(models)))
    with open(os.path.join(outdir, "durations.tsv"), "w") as handle:
        handle.write("".join("%s %.0f\n" % item for item in sorted(cpu_seconds.items())))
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
