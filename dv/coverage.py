#!/usr/bin/env python3
"""Line, branch and cover-point coverage under Verilator."""

import argparse
import glob
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import read_known, read_list, test_passed  # noqa: E402

TARGET_PERCENT = 90.0

# Branch arms come with the line points, cover properties and covergroups with the user points
BUILD_OPTIONS = [
    "--binary",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]

# Files without a timescale directive hold no delays, so this unit only settles the mix with
# testbenches that have one; a file list's own --timescale comes later and wins
BUILD_OPTIONS += ["--timescale", "1ns/1ps"]

# Warnings turned off in testbench files only, each with its reason
TESTBENCH_WARNINGS = {
    "WIDTHEXPAND": "reference models widen bus fields into int and longint arithmetic",
    "WIDTHTRUNC": "reference models assign int and longint results back to bus fields",
    "ZERODLY": "clock half periods come from plusargs, so their delays are not constants",
}

# Warnings turned off in one RTL file, each with its reason
RTL_WARNINGS = {
    ("UNOPTFLAT", "rtl/chn_timing.v"): "the read and write spans sit in the timing parameter array "
    "they are computed from, so Verilator orders the whole array as one loop, which costs "
    "simulation speed only",
}

KEY_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"

PRINT_LOCK = threading.Lock()


def log(message):
    with PRINT_LOCK:
        sys.stdout.write(message + "\n")
        sys.stdout.flush()


# Coverage data files


def parse_key(key):
    fields = {}
    order = []
    for part in key.split(KEY_SEPARATOR):
        if not part:
            continue
        name, _, value = part.partition(VALUE_SEPARATOR)
        fields[name] = value
        order.append(name)
    return fields, order


def build_key(fields, order):
    return "".join(KEY_SEPARATOR + name + VALUE_SEPARATOR + fields[name] for name in order)


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C "):
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                raise ValueError("unparsed line in %s: %r" % (path, line[:120]))
            points.append((match.group(1), int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in points:
            handle.write("C '%s' %d\n" % (key, count))


def normalize(points, zero):
    """Drop the instance path so that every instance of a source line shares one point."""
    result = []
    for key, count in points:
        fields, order = parse_key(key)
        kind = fields.get("t", "")
        if kind in ("line", "branch", "user"):
            fields["h"] = fields.get("f", "") + ":" + fields.get("l", "")
            if "page" in fields:
                fields["page"] = "v_%s/%s" % (kind, os.path.basename(fields.get("f", "")))
        result.append((build_key(fields, order), 0 if zero else count))
    return result


# Test list translation


def translate(extra, seed, root):
    """Map the simulator's extra arguments to Verilator build and run arguments."""
    build_args = []
    run_args = ["+verilator+seed+%s" % seed]
    notes = []
    words = shlex.split(extra)
    index = 0
    while index < len(words):
        word = words[index]
        if word.endswith((".c", ".cc", ".cpp")):
            build_args.append(os.path.join(root, word))
        elif word.startswith("-G"):
            build_args.append(word)
        elif word.startswith("+"):
            run_args.append(word)
        elif word.startswith("random_start="):
            run_args.append("+verilator+rand+reset+2")
            notes.append("start state set in the whole model, not only %s" % word.partition("=")[2])
        else:
            return None, None, notes, "extra argument not translated: %s" % word
        index += 1
    return build_args, run_args, notes, None


# Build and run


def tail(path, lines=12):
    try:
        with open(path, errors="replace") as handle:
            text = handle.read().splitlines()
    except OSError:
        return ""
    errors = [line for line in text if line.startswith("%Error") or line.startswith("%Warning")]
    chosen = errors[:lines] if errors else text[-lines:]
    return "\n".join("    " + line for line in chosen)


def run_command(command, log_path, cwd, timeout):
    with open(log_path, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            proc = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout)
            return proc.returncode
        except subprocess.TimeoutExpired:
            return "timeout"
        except OSError as error:
            handle.write("%s\n" % error)
            return "not started"


def verilate(build, opts, config_files):
    """Build one Verilator model; tests that differ only in seed and plusargs share it."""
    os.makedirs(build["dir"], exist_ok=True)
    start = time.time()
    obj_dir = os.path.join(build["dir"], "obj")
    command = [opts.verilator] + BUILD_OPTIONS + ["-j", str(build["threads"])] + config_files
    for variable in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL"):
        command += ["-MAKEFLAGS", "%s=%s" % (variable, opts.cxx_opt)]
    for filelist in build["lists"]:
        command += ["-f", filelist]
    command += build["build_args"]
    command += ["--top-module", build["top"], "-Mdir", obj_dir, "-o", "Vtb"]
    build_log = os.path.join(build["dir"], "build.log")
    log("build %s" % build["name"])
    code = run_command(command, build_log, opts.root, opts.build_timeout)
    build["seconds"] = time.time() - start
    build["error"] = None
    build["sources"] = set()
    if code != 0:
        build["error"] = "build failed (exit %s), log %s\n%s" % (code, build_log, tail(build_log))
        return build
    for path in glob.glob(os.path.join(obj_dir, "*__verFiles.dat")):
        with open(path) as handle:
            for line in handle:
                if line.startswith("S "):
                    build["sources"].add(line.rsplit('"', 2)[-2])
    return build


def run_task(task, build, opts):
    os.makedirs(task["dir"], exist_ok=True)
    start = time.time()
    data_path = os.path.join(task["dir"], "coverage.dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    log("run %s" % task["name"])
    run_log = os.path.join(task["dir"], "run.log")
    command = [os.path.join(build["dir"], "obj", "Vtb")] + task["run_args"]
    command.append("+verilator+coverage+file+" + data_path)
    code = run_command(command, run_log, opts.root, opts.run_timeout)
    with open(run_log, errors="replace") as handle:
        text = handle.read()
    if task["census"]:
        passed = code == 0
    else:
        passed = test_passed(code, text)
    if passed and not os.path.exists(data_path):
        passed = False
        task["error"] = "no coverage data written, log %s" % run_log
    elif not passed:
        task["error"] = "run failed (exit %s), log %s\n%s" % (code, run_log, tail(run_log))
        task["run_failed"] = True
    task["status"] = "PASS" if passed else "FAIL"
    task["data"] = data_path if passed else None
    task["sources"] = build["sources"]
    task["seconds"] = time.time() - start
    return task


def finish(task):
    mark = task["status"]
    if mark == "FAIL" and task["known"] and task.get("run_failed"):
        mark = "KNOWN-FAIL"
    task["mark"] = mark
    log("%-10s %-28s build %6.1f s  run %6.1f s" % (mark, task["name"], task["build_seconds"],
                                                   task["seconds"]))
    if task.get("error"):
        log("\n".join(task["error"].splitlines()[:14]))


def build_and_run(tasks, opts, config_files):
    """Build each distinct model once, then run its tests as their builds finish."""
    builds = {}
    for task in tasks:
        if task["error"]:
            continue
        signature = (tuple(task["lists"]), task["top"], tuple(task["build_args"]))
        if signature not in builds:
            builds[signature] = {"name": task["name"], "dir": task["dir"], "lists": task["lists"],
                                 "top": task["top"], "build_args": task["build_args"],
                                 "tasks": []}
        builds[signature]["tasks"].append(task)
    for task in tasks:
        task["build_seconds"] = 0.0
        task["seconds"] = 0.0
        if task["error"]:
            task["status"] = "FAIL"
            finish(task)

    workers = max(1, opts.jobs)
    threads = max(1, opts.jobs // max(1, min(opts.jobs, len(builds))))
    for build in builds.values():
        build["threads"] = threads
    log("coverage: %d tests and censuses, %d distinct builds, %d workers, %d compile jobs a build"
        % (len(tasks), len(builds), workers, threads))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        pending = {}
        # Start the builds that gate the most runs first
        for build in sorted(builds.values(), key=lambda item: -len(item["tasks"])):
            pending[pool.submit(verilate, build, opts, config_files)] = ("build", build)
        while pending:
            done, _ = wait(list(pending), return_when=FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "build":
                    build = future.result()
                    for task in build["tasks"]:
                        task["build_seconds"] = build["seconds"]
                        if build["error"]:
                            task["status"] = "FAIL"
                            task["error"] = build["error"]
                            if task["dir"] != build["dir"]:
                                task["error"] = "shared build of %s: %s" % (build["name"],
                                                                            build["error"])
                            finish(task)
                        else:
                            pending[pool.submit(run_task, task, build, opts)] = ("run", task)
                else:
                    finish(future.result())


# Waivers


def read_waivers(path, root):
    waivers = []
    problems = []
    if not os.path.exists(path):
        problems.append("waiver file %s is missing" % path)
        return waivers, problems
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+?):(\d+)(?:-(\d+))?\s+(.*)$", text)
            if not match:
                problems.append("%s:%d: waiver without a range or reason: %s"
                                % (path, number, text))
                continue
            source, first, last, reason = match.groups()
            first = int(first)
            last = int(last) if last else first
            source_path = os.path.join(root, source)
            if len(reason.split()) < 3:
                problems.append("%s:%d: reason too short: %s" % (path, number, text))
                continue
            if not os.path.exists(source_path):
                problems.append("%s:%d: no such file %s" % (path, number, source))
                continue
            with open(source_path, errors="replace") as source_handle:
                length = len(source_handle.read().splitlines())
            if first < 1 or last < first or last > length:
                problems.append("%s:%d: range %d-%d outside %s"
                                % (path, number, first, last, source))
                continue
            waivers.append({"file": source, "first": first, "last": last, "reason": reason,
                            "where": "%s:%d" % (path, number), "points": 0, "hit": 0})
    return waivers, problems


def find_waiver(waivers, source, line):
    for waiver in waivers:
        if waiver["file"] == source and waiver["first"] <= line <= waiver["last"]:
            return waiver
    return None


# Line and branch figures


def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(line[3:], {"lines": {}, "branches": []})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                number = int(number)
                current["lines"][number] = max(current["lines"].get(number, 0), int(count))
            elif line.startswith("BRDA:") and current is not None:
                number, block, arm, count = line[5:].split(",")
                taken = 0 if count == "-" else int(count)
                current["branches"].append((int(number), arm, taken))
    return files


def figures(info, sources, waivers):
    table = {}
    uncovered = []
    for source in sources:
        data = info.get(source, {"lines": {}, "branches": []})
        row = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "waived": 0}
        for number, count in sorted(data["lines"].items()):
            waiver = find_waiver(waivers, source, number)
            if waiver:
                waiver["points"] += 1
                waiver["hit"] += 1 if count else 0
                row["waived"] += 1
                continue
            row["lines"] += 1
            if count:
                row["lines_hit"] += 1
            else:
                uncovered.append((source, number, "line"))
        for number, arm, count in data["branches"]:
            waiver = find_waiver(waivers, source, number)
            if waiver:
                waiver["points"] += 1
                waiver["hit"] += 1 if count else 0
                row["waived"] += 1
                continue
            row["branches"] += 1
            if count:
                row["branches_hit"] += 1
            else:
                uncovered.append((source, number, "branch " + arm))
        table[source] = row
    return table, uncovered


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Cover points


def strip_comments(text):
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    text = re.sub(r"/\*.*?\*/", blank, text, flags=re.S)
    return re.sub(r"//[^\n]*", blank, text)


def declared_cover_points(root):
    properties = []
    groups = []
    for pattern in ("dv/**/*.sv", "dv/**/*.svh", "dv/**/*.v"):
        for path in sorted(glob.glob(os.path.join(root, pattern), recursive=True)):
            relative = os.path.relpath(path, root)
            with open(path, errors="replace") as handle:
                text = strip_comments(handle.read())
            for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\bcover\s+(?:property|sequence)\b", text):
                line = text.count("\n", 0, match.start(0) + match.group(0).index("cover")) + 1
                properties.append((relative, line, match.group(1) or "cover"))
            for match in re.finditer(r"\bcovergroup\s+(\w+)", text):
                groups.append((relative, match.group(1)))
    return sorted(set(properties)), sorted(set(groups))


def cover_results(merged_points, root):
    properties, groups = declared_cover_points(root)
    hits = {}
    labels = {}
    bins = {}
    for key, count in merged_points:
        fields, _ = parse_key(key)
        kind = fields.get("t")
        if kind == "user":
            place = (fields.get("f", ""), int(fields.get("l", "0")))
            hits[place] = hits.get(place, 0) + count
            labels[place] = fields.get("o", "cover")
        elif kind == "covergroup" and not fields.get("bin_type"):
            group = fields.get("page", "").partition("/")[2]
            name = (fields.get("f", ""), group, fields.get("h", fields.get("bin", "")))
            bins[name] = bins.get(name, 0) + count
    results = []
    declared = {(source, line): label for source, line, label in properties}
    for place in sorted(set(declared) | set(hits)):
        source, line = place
        label = labels.get(place, declared.get(place, "cover"))
        if place not in hits:
            label += " (built by no passing test)"
        results.append(("%s:%d %s" % (source, line, label), hits.get(place, 0)))
    for source, group in groups:
        found = [name for name in bins if name[0] == source and name[1] == group]
        if not found:
            results.append(("%s covergroup %s (built by no passing test)" % (source, group), 0))
    for name in sorted(bins):
        results.append(("%s covergroup %s bin %s" % name, bins[name]))
    return results


# Report


def write_report(opts, tasks, table, uncovered, covers, waivers, problems, unmeasured):
    lines = []
    lines.append("Verilator coverage of rtl/*.v")
    lines.append("")
    lines.append("Tests")
    for task in tasks:
        kind = "census" if task["census"] else "test"
        lines.append("  %-6s %-28s %-10s build %6.1f s  run %6.1f s" % (
            kind, task["name"], task["mark"], task["build_seconds"], task["seconds"]))
        for note in task["notes"]:
            lines.append("         note: %s" % note)
        if task.get("error"):
            lines.append("         " + task["error"].replace("\n", "\n         "))
    lines.append("")
    lines.append("%-30s %18s %18s %7s" % ("file", "lines", "branches", "waived"))
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "waived": 0}
    for source in sorted(table):
        row = table[source]
        for key in total:
            total[key] += row[key]
        lines.append("%-30s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%% %7d" % (
            os.path.basename(source), row["lines_hit"], row["lines"],
            percent(row["lines_hit"], row["lines"]), row["branches_hit"], row["branches"],
            percent(row["branches_hit"], row["branches"]), row["waived"]))
    for source in unmeasured:
        lines.append("%-30s not measured: built by no passing test or census" %
                     os.path.basename(source))
    line_percent = percent(total["lines_hit"], total["lines"])
    branch_percent = percent(total["branches_hit"], total["branches"])
    lines.append("%-30s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%% %7d" % (
        "total", total["lines_hit"], total["lines"], line_percent, total["branches_hit"],
        total["branches"], branch_percent, total["waived"]))
    lines.append("")
    lines.append("Cover points")
    missed = 0
    for name, count in covers:
        lines.append("  %-6s %8d  %s" % ("hit" if count else "MISSED", count, name))
        if not count:
            missed += 1
    if not covers:
        lines.append("  none declared in dv/")
    lines.append("")
    lines.append("Waivers")
    for waiver in waivers:
        state = "%d points" % waiver["points"]
        if waiver["hit"]:
            state += ", %d of them hit" % waiver["hit"]
        lines.append("  %s:%d-%d (%s) %s" % (waiver["file"], waiver["first"], waiver["last"],
                                            state, waiver["reason"]))
        if not waiver["points"]:
            problems.append("%s: waiver matches no coverage point" % waiver["where"])
    if not waivers:
        lines.append("  none")
    if problems:
        lines.append("")
        lines.append("Problems")
        for problem in problems:
            lines.append("  " + problem)

    with open(os.path.join(opts.outdir, "uncovered.txt"), "w") as handle:
        cache = {}
        for source, number, what in uncovered:
            if source not in cache:
                with open(os.path.join(opts.root, source), errors="replace") as source_handle:
                    cache[source] = source_handle.read().splitlines()
            text = cache[source][number - 1].strip() if number <= len(cache[source]) else ""
            handle.write("%s:%d: %s: %s\n" % (source, number, what, text))

    failed_tests = [t["name"] for t in tasks if t["mark"] == "FAIL"]
    known_tests = [t["name"] for t in tasks if t["mark"] == "KNOWN-FAIL"]
    reasons = []
    if line_percent < TARGET_PERCENT:
        reasons.append("lines %.1f%% below %.0f%%" % (line_percent, TARGET_PERCENT))
    if branch_percent < TARGET_PERCENT:
        reasons.append("branches %.1f%% below %.0f%%" % (branch_percent, TARGET_PERCENT))
    if missed:
        reasons.append("%d of %d cover points missed" % (missed, len(covers)))
    if failed_tests:
        reasons.append("failed under Verilator: " + " ".join(failed_tests))
    if unmeasured:
        reasons.append("%d RTL files not measured" % len(unmeasured))
    if problems:
        reasons.append("%d problems" % len(problems))
    if not total["lines"]:
        reasons.append("no RTL coverage data")
    lines.append("")
    if known_tests:
        lines.append("Known issues failing under Verilator (data not merged): " +
                     " ".join(known_tests))
    figures_text = "lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), cover points %d/%d hit" % (
        line_percent, total["lines_hit"], total["lines"], branch_percent,
        total["branches_hit"], total["branches"], len(covers) - missed, len(covers))
    if reasons:
        verdict = "FAIL coverage: %s; %s" % (figures_text, "; ".join(reasons))
    else:
        verdict = "PASS coverage: %s" % figures_text
    lines.append(verdict)
    report = "\n".join(lines) + "\n"
    with open(os.path.join(opts.outdir, "report.txt"), "w") as handle:
        handle.write(report)
    if opts.result:
        with open(opts.result, "w") as handle:
            handle.write(verdict + "\n")
    return report, not reasons


def source_digest(root):
    digest = hashlib.sha1()
    for pattern in ("rtl/**/*", "dv/**/*"):
        for path in sorted(glob.glob(os.path.join(root, pattern), recursive=True)):
            if os.path.isfile(path) and not path.endswith(".pyc"):
                digest.update(path.encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("--census", action="append", default=[],
                        help="NAME=FILELIST of a shipped build whose points all count")
    parser.add_argument("--census-top", default="chn_dmc")
    parser.add_argument("--macros", default="dv/models/macros.f")
    parser.add_argument("--lint-config", default="rtl/lint/waivers.vlt")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=900)
    parser.add_argument("--result", default="")
    # Compile the models unoptimized, because the top-level testbench becomes one function of
    # over 200,000 lines that the compiler takes most of an hour to optimize
    parser.add_argument("--cxx-opt", default="-O0")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--verilator-coverage",
                        default=os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))
    opts = parser.parse_args()
    opts.root = os.getcwd()
    opts.outdir = os.path.abspath(opts.outdir)
    os.makedirs(opts.outdir, exist_ok=True)
    started = time.time()
    digest = source_digest(opts.root)

    # Warning waivers
    config_files = []
    if os.path.exists(opts.lint_config):
        config_files.append(os.path.abspath(opts.lint_config))
    warning_config = os.path.join(opts.outdir, "warnings.vlt")
    with open(warning_config, "w") as handle:
        handle.write("`verilator_config\n")
        for rule, reason in sorted(TESTBENCH_WARNINGS.items()):
            handle.write("// %s\nlint_off -rule %s -file \"*dv/*\"\n" % (reason, rule))
        for (rule, source), reason in sorted(RTL_WARNINGS.items()):
            handle.write("// %s\nlint_off -rule %s -file \"*%s\"\n" % (reason, rule, source))
    config_files.append(warning_config)

    # Collect the census builds and tests
    known = read_known(opts.known)
    tasks = []
    for entry in opts.census:
        name, _, filelist = entry.partition("=")
        tasks.append({"name": "census_" + name, "lists": [filelist, opts.macros],
                      "top": opts.census_top, "build_args": [], "run_args": [],
                      "notes": [],
                      "error": None, "census": True, "known": False})
    tests = read_list(opts.list)
    if opts.only:
        tests = [test for test in tests if opts.only in test[0]]
    for name, filelist, top, seed, extra in tests:
        build_args, run_args, notes, error = translate(extra, seed, opts.root)
        tasks.append({"name": name, "lists": [filelist], "top": top, "build_args": build_args,
                      "run_args": run_args, "notes": notes, "error": error, "census": False,
                      "known": name in known})
    for task in tasks:
        task["dir"] = os.path.join(opts.outdir, task["name"])
    if not any(not task["census"] for task in tasks):
        log("no test selected")
        log("FAIL coverage: no test selected")
        return 1

    build_and_run(tasks, opts, config_files)

    # Merge the data of passing tests and zeroed census points
    log("merge coverage data")
    problems = []
    normalized = []
    for task in tasks:
        if task["status"] != "PASS":
            continue
        try:
            points = normalize(read_points(task["data"]), zero=task["census"])
        except ValueError as error:
            problems.append(str(error))
            continue
        path = os.path.join(task["dir"], "normalized.dat")
        write_points(path, points)
        normalized.append(path)
    merged = os.path.join(opts.outdir, "merged.dat")
    info = os.path.join(opts.outdir, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    info_data = {}
    merged_points = []
    if normalized:
        code = run_command([opts.verilator_coverage, "--write", merged] + normalized,
                           os.path.join(opts.outdir, "merge.log"), opts.root, opts.run_timeout)
        code_info = run_command([opts.verilator_coverage, "--write-info", info, merged],
                                os.path.join(opts.outdir, "info.log"), opts.root, opts.run_timeout)
        run_command([opts.verilator_coverage, "--annotate", os.path.join(opts.outdir, "annotated"),
                     "--annotate-min", "1", merged],
                    os.path.join(opts.outdir, "annotate.log"), opts.root, opts.run_timeout)
        if code != 0 or code_info != 0 or not os.path.exists(info):
            problems.append("verilator_coverage failed, logs in %s" % opts.outdir)
        else:
            info_data = read_info(info)
            merged_points = read_points(merged)

    # Figures per RTL file
    rtl_files = sorted(os.path.relpath(path, opts.root)
                       for path in glob.glob(os.path.join(opts.root, "rtl", "*.v")))
    compiled = set()
    for task in tasks:
        if task["status"] == "PASS":
            compiled |= task.get("sources", set())
    measured = [source for source in rtl_files if source in compiled]
    unmeasured = [source for source in rtl_files if source not in compiled]
    waivers, waiver_problems = read_waivers(opts.waivers, opts.root)
    problems += waiver_problems

    # Builds of one run must see one version of the sources
    if source_digest(opts.root) != digest:
        problems.append("rtl/ or dv/ changed during the run, so the data mix source versions")

    # Exclusions belong in the waiver file, never in the source
    for source in rtl_files:
        with open(os.path.join(opts.root, source), errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                if re.search(r"\bcoverage_(block_)?off\b", line):
                    problems.append("%s:%d: coverage pragma in the source" % (source, number))
    table, uncovered = figures(info_data, measured, waivers)
    covers = cover_results(merged_points, opts.root)

    report, passed = write_report(opts, tasks, table, uncovered, covers, waivers, problems,
                                  unmeasured)
    log("")
    log(report.rstrip())
    log("report %s, uncovered lines %s, annotated sources %s" % (
        os.path.join(opts.outdir, "report.txt"), os.path.join(opts.outdir, "uncovered.txt"),
        os.path.join(opts.outdir, "annotated")))
    log("coverage run took %.0f s" % (time.time() - started))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
