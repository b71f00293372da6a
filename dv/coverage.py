#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the test list under Verilator."""

import argparse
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
from job_slots import Slots, read_durations, run_measured, run_queue  # noqa: E402
from run_tests import read_known, read_list, test_passed  # noqa: E402

TARGET = 90.0
TIMEOUT = 3600

VERILATE = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
            "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
            "--timescale", "1ns/1ps", "rtl/lint/waivers.vlt"]

# The top-level models, and any model whose runs take more than a quarter of its build, are
# compiled at -O1, which costs half as much build time again and runs the tests five to eight
# times faster than -O0. A file over LARGE bytes stays at -O0, because the top-level test
# program becomes one function of some 400,000 lines, which the compiler takes most of an hour
# to optimize.
LARGE = 8 << 20
RUNTIME_LOCK = threading.Lock()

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
// The sequencer's request valid waits on the timing engine's check of the request's command,
// which shares a vector and an always block with the valid bit, so the loop through the
// channel's timing-ready signal exists at vector level only (the synthesis lint finds no
// combinational loop) and costs simulation speed only
lint_off -rule UNOPTFLAT -file "*rtl/chn_dmc.v"
lint_off -rule UNOPTFLAT -file "*rtl/chn_channel.v"
lint_off -rule UNOPTFLAT -file "*rtl/chn_switch_chan.v"
"""


def log(text):
    print(text, flush=True)


def run(command, log_path, mode="w"):
    """Run a command into its log; return its exit code and its CPU seconds."""
    with open(log_path, mode) as handle:
        handle.write("$ %s\n" % " ".join(map(shlex.quote, command)))
        handle.flush()
        return run_measured(command, handle, TIMEOUT)


def read_waivers(path):
    """Turn each 'file:first[-last] reason' line into a commented coverage_off line."""
    config, problems = "", []
    for number, line in enumerate(open(path), 1):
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
    section = re.search(r"^Test plan\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{3,}\n|\Z)",
                        pathlib.Path(path).read_text(), re.M | re.S)
    table = section and re.search(r"\* - Cover point\n(.*?)(?=\.\. list-table|\Z)",
                                  section.group(1), re.S)
    return table and re.findall(r"^\s*\* - ``(\w+)``", table.group(1), re.M)


def build(key, folder, fast, config, slots, jobs, runtime):
    """Verilate on one slot, then compile the C++ on as many slots as are free. Verilator's own
    library is built alike for every model, so each model takes the objects of an earlier one."""
    code, cpu = run(VERILATE + ["--output-groups", str(jobs), config, "-f", key[0],
                                "--top-module", key[1], "-Mdir", folder, "-o", "Vtb"]
                    + list(key[2:]), folder + ".log")
    extra = []
    while code == 0 and len(extra) + 1 < jobs:
        token = slots.try_take()
        if token is None:
            break
        extra.append(token)
    if code == 0:
        with RUNTIME_LOCK:
            for path in pathlib.Path(runtime).glob("verilated*.o"):
                shutil.copyfile(path, os.path.join(folder, path.name))
        # The copies are dated now, and their rule depends on the newer makefile too
        rules = "include V%s.mk\n" % key[1]
        for path in pathlib.Path(folder).glob("*.cpp"):
            if "__Slow" not in path.name and path.stat().st_size > LARGE:
                rules += "%s.o: override OPT_FAST = $(OPT_SLOW)\n" % path.stem
                rules += "%s.o: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n" % path.stem
                rules += "%s.o: $(VK_PCH_H).slow.gch\n" % path.stem
        pathlib.Path(folder, "levels.mk").write_text(rules)
        code, make_cpu = run(["make", "-C", folder, "-f", "levels.mk", "-j", str(len(extra) + 1),
                              "OPT_FAST=" + fast, "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
                             folder + ".log", "a")
        cpu += make_cpu
    for token in extra:
        slots.give(token)
    with RUNTIME_LOCK:
        for path in pathlib.Path(folder).glob("verilated*.o") if code == 0 else []:
            if not os.path.exists(os.path.join(runtime, path.name)):
                shutil.copyfile(path, os.path.join(runtime, path.name))
    return code, cpu, len(extra) + 1


def merge(build_name, inputs, outdir):
    """Merge a build's data files, with instance paths and parameter suffixes dropped so that
    the points of one RTL line merge across testbenches; return the summary and user counts."""
    merged = os.path.join(outdir, "merged_%s.dat" % build_name)
    for data in inputs:
        text = pathlib.Path(data).read_text(encoding="latin-1")
        text = re.sub("\x01h\x02[^\x01']*", "", text)
        text = re.sub("(\x01page\x02[^\x01']*?)__[^\x01']*", r"\1", text)
        pathlib.Path(data + ".merge").write_text(text, encoding="latin-1")
    if os.path.exists(merged):
        os.remove(merged)
    run(["verilator_coverage", "--write", merged] + [data + ".merge" for data in inputs],
        merged + ".log")
    summary = subprocess.run(["verilator_coverage", "--report", "summary", merged],
                             capture_output=True, text=True).stdout
    counts = {}
    text = pathlib.Path(merged).read_text(encoding="latin-1") if os.path.exists(merged) else ""
    for name, count in re.findall(r"\x01t\x02user\x01.*\x01o\x02(\w+).*' (\d+)", text):
        counts[name] = max(counts.get(name, 0), int(count))
    return summary, counts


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
    runtime = os.path.join(outdir, "runtime")
    shutil.rmtree(runtime, ignore_errors=True)
    os.makedirs(runtime)
    started = time.time()

    # Exclusions come from the waiver file alone
    waivers, problems = read_waivers(opts.waivers)
    for problem in problems:
        log("coverage: " + problem)
    results = [("FAIL" if problems else "PASS", "coverage_waivers")]
    config = os.path.join(outdir, "coverage.vlt")
    pathlib.Path(config).write_text(CONFIG + waivers)

    # One model per file list, top, parameters and C files; each of its tests runs it with
    # plusargs, and Verilator randomizes the start state of the whole model, not of one module
    models, ran = {}, []
    for name, filelist, top, seed, extra in read_list(opts.list):
        words = shlex.split(extra)
        key = (filelist, top) + tuple(w for w in words if w[:2] == "-G" or w[-2:] == ".c")
        plusargs = [w for w in words if w[0] == "+"] + ["+verilator+seed+" + seed]
        plusargs += ["+verilator+rand+reset+2" for w in words if w.startswith("random_start=")]
        if opts.only not in name:
            continue
        if len(key) + len(plusargs) - 3 < len(words):
            log("coverage: %s has arguments that Verilator is not given" % name)
            ran.append((name, filelist, False, None))
        else:
            models.setdefault(key, []).append((name, filelist, plusargs))
    log("coverage: %d tests on %d models" % (sum(map(len, models.values())), len(models)))

    # One queue of builds and runs, the longest first by the durations table. A build ranks by
    # itself and its runs together, and its runs join the queue once it is built.
    durations, cpu_seconds, slots = read_durations(), {}, Slots(opts.jobs)
    tops = [entry.split("=", 1)[1] for entry in opts.build]

    def estimate(test):
        return durations.get("verilator_" + test[0], 60.0 if test[1] in tops else 20.0)

    def work(job):
        if job[0] == "build":
            key, folder, fast = job[1:]
            start = time.time()
            code, cpu, jobs = build(key, folder, fast, config, slots, opts.jobs, runtime)
            cpu_seconds["model:" + ":".join(key)] = cpu
            log("coverage: built %s at %s in %.0f s on %d jobs, %.0f cpu s%s" % (
                folder, fast, time.time() - start, jobs, cpu, ", exit %s" % code if code else ""))
            if code:
                return [(test[0], test[1], False, None) for test in models[key]], []
            return [], [(estimate(test), ("run", folder, test)) for test in models[key]]
        folder, (name, filelist, plusargs) = job[1:]
        data, test_log = (os.path.join(outdir, name + s) for s in (".dat", ".log"))
        if os.path.exists(data):
            os.remove(data)
        start = time.time()
        code, cpu = run([folder + "/Vtb"] + plusargs + ["+verilator+coverage+file+" + data],
                        test_log)
        ok = test_passed(code, pathlib.Path(test_log).read_text(errors="replace"))
        ok = ok and os.path.exists(data)
        log("%s verilator_%s %.0f s %.0f cpu s" % ("PASS" if ok else "FAIL", name,
                                                   time.time() - start, cpu))
        cpu_seconds["verilator_" + name] = cpu
        return [(name, filelist, ok, data)], []

    jobs = []
    for index, key in enumerate(sorted(models)):
        runs = sum(map(estimate, models[key]))
        seconds = durations.get("model:" + ":".join(key), 300.0 if key[0] in tops else 100.0)
        folder = os.path.join(outdir, "model_%s_%d" % (key[1], index))
        jobs.append((runs + seconds, ("build", key, folder, "-O1" if key[0] in tops or runs > seconds / 4 else "-O0")))
    for results_of_job in run_queue(slots, jobs, work):
        ran.extend(results_of_job)
    builds_cpu = sum(v for k, v in cpu_seconds.items() if k.startswith("model:"))
    log("coverage: %.0f cpu s in %d model builds, %.0f cpu s in %d runs" % (
        builds_cpu, len(models), sum(cpu_seconds.values()) - builds_cpu,
        len(cpu_seconds) - len(models)))
    pathlib.Path(outdir, "durations.tsv").write_text(
        "".join("%s %.0f\n" % item for item in sorted(cpu_seconds.items())))
    known = read_known(opts.known)
    for name, _, ok, _ in ran:
        results.append(("PASS" if ok else "FAIL", "verilator_" + name))
        if not ok:
            log("coverage: verilator_%s failed (%s), log %s/%s.log" % (
                name, known.get("verilator_" + name, "not a known issue"), outdir, name))

    # Per build: its own top-level tests and every unit test
    builds = dict(entry.split("=", 1) for entry in opts.build)
    top_of = {name: build_name for build_name, path in builds.items()
              for name, filelist, _, _ in ran
              if filelist == path or "-f " + path in pathlib.Path(filelist).read_text()}
    counts = {}
    for build_name in builds:
        inputs = [data for name, _, ok, data in ran if ok and top_of.get(name, build_name) ==
                  build_name]
        summary = ""
        if build_name in [top_of.get(name) for name, _, ok, _ in ran if ok]:
            summary, found = merge(build_name, inputs, outdir)
            for name, count in found.items():
                counts[name] = max(counts.get(name, 0), count)
        log("coverage: %s build, %d data files\n%s" % (build_name, len(inputs), summary))
        for kind in ("line", "branch"):
            figure = re.search(r"^\s*%s\s*:\s*([\d.]+)%%\s*\(\s*\d+/\s*[1-9]" % kind, summary, re.M)
            ok = figure and float(figure.group(1)) >= TARGET
            results.append(("PASS" if ok else "FAIL", "coverage_%s_%s" % (build_name, kind)))

    # Cover points of the test plan, each hit by a passing test
    points = plan_points(opts.plan)
    if not points:
        log("coverage: no cover points in a test plan section of %s" % opts.plan)
        results.append(("FAIL", "coverage_test_plan"))
    for point in points or []:
        log("coverage: cover point %s hit %d times" % (point, counts.get(point, 0)))
        results.append(("PASS" if counts.get(point) else "FAIL", "cover_" + point))

    pathlib.Path(opts.result).write_text("".join("%s %s\n" % result for result in results))
    failed = [name for verdict, name in results if verdict == "FAIL"]
    log("coverage: took %.0f s, failed: %s" % (time.time() - started, " ".join(failed)))
    log("%d passed, %d failed" % (len(results) - len(failed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
