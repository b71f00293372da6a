#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import glob
import os
import random
import re
import subprocess
import sys

# Wrappers and wiring files carry no logic of their own
EXCLUDED = ["chn_ram_1r1w.v", "chn_sync.v", "chn_reset_sync.v", "chn_clock_gate.v", "chn_dmc.v",
            "chn_channel.v"]

# Fixed fault list: binary operators are matched with the spaces the formatter puts around them
OPERATORS = [(" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
             (" & ", " | "), (" | ", " & "), (" + ", " - "), (" - ", " + "), (" < ", " <= "),
             (" > ", " >= "), (" >= ", " > "), ("1'b0", "1'b1"), ("1'b1", "1'b0"), ("~", ""), ("!", "")]

CONTROL = re.compile(r"(state|cnt|count|ptr|timer|tick|_en\b|enable|valid|ready|_v\b|_v_q|req|"
                     r"ack|grant|busy|done|full|empty|pend|stall|hold|armed|debt|phase|gate)", re.I)
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test"]


def faults(code):
    """Every (start, old, new) of the list outside bit selects, and the inverted condition."""
    masked = code
    for _ in range(2):
        masked = re.sub(r"\[[^\[\]]*\]", lambda m: "#" * len(m.group()), masked)
    found = [(m.start(), old, new) for old, new in OPERATORS
             for m in re.finditer(re.escape(old), masked)
             if not (old == "!" and masked[m.end():m.end() + 1] == "=")
             and not (old == "~" and masked[m.end():m.end() + 1] in "&|^")]
    condition = re.match(r"\s*(?:end )?(?:else )?if (\(.*\)) begin$", code)
    if condition:
        found.append((condition.start(1), condition.group(1), "(!" + condition.group(1) + ")"))
    return found


def candidates(rtl):
    """Statements and conditions holding a fault site, each marked control or data."""
    rows = []
    for path in sorted(glob.glob(os.path.join(rtl, "chn_*.v"))):
        if os.path.basename(path) in EXCLUDED:
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        single_bits = set(re.findall(r"^\s*(?:output\s+)?(?:wire|reg)\s+(\w+)\s*[;=,]",
                                     "\n".join(lines), re.M))
        target, previous = "", ";"
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            if code and previous[-1] not in "?:(,&|+-={^~":
                target = re.match(r"\s*(?:assign\s+|wire\s+(?:\[.*?\]\s*)?)?(\w*)", code).group(1)
            previous = code or previous
            statement = code.endswith(";") or re.match(r"\s*(end )?(else )?if \(", code)
            if not statement or re.match(r"\s*(input|output|localparam|parameter|for\b|`)", code) \
                    or re.match(r"\s*if \(!\w*rst_n\w*\)", code) or not faults(code):
                continue
            control = re.match(r"\s*(end )?(else )?if\b", code) or CONTROL.search(target) \
                or target in single_bits
            rows.append((path, number, text, code, "control" if control else "data"))
    return rows


def owners(tests_list):
    """Map each RTL file to the first test whose own file list names it, else the first
    top-level test."""
    owner, first_top = {}, None
    with open(tests_list) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) < 4 or not os.path.exists(words[1]):
                continue
            with open(words[1]) as listed:
                entries = listed.read().split()
            if "rtl/chn_dmc.f" in entries:
                first_top = first_top or words[0]
            for entry in entries:
                owner.setdefault(os.path.basename(entry), words[0])
    return owner, first_top


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True, help="a seed no earlier draw used")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--table", default="mutants/table.tsv")
    opts = parser.parse_args()

    if subprocess.run(["git", "status", "--porcelain", "--", opts.rtl], capture_output=True,
                      text=True).stdout.strip():
        sys.exit("draw: commit the RTL first, so that the line numbers name a commit")
    commit = subprocess.run(["git", "rev-parse", "--short=12", "HEAD"], capture_output=True,
                            text=True, check=True).stdout.strip()
    text = open(opts.table).read() if os.path.exists(opts.table) else ""
    if '"yes %s"' % opts.seed in text or 'seed "%s"' % opts.seed in text:
        sys.exit("draw: seed %s was used before" % opts.seed)
    rows = [line.split("\t") for line in text.split("\n") if line and line[0].isdigit()]
    taken = {(row[2], row[3]) for row in rows}
    next_id = max([int(row[0]) for row in rows] + [0]) + 1
    owner, first_top = owners(opts.tests)
    pool = {"%s:%d" % (path, number): row for row in candidates(opts.rtl)
            for path, number in [row[:2]] if (path, str(number)) not in taken}
    picker = random.Random(opts.seed)

    # Draw each class with shuf on a fixed random source, then pick each line's fault
    new_rows = []
    for kind, count in (("control", opts.control), ("data", opts.data)):
        keys = sorted(key for key, row in pool.items() if row[4] == kind)
        drawn = subprocess.run(["bash", "-c", "shuf -n %d --random-source=<(yes %s)" % (
            count, opts.seed)], input="\n".join(keys) + "\n", capture_output=True, text=True,
            check=True).stdout.split()
        print("draw: %d of %d %s lines" % (len(drawn), len(keys), kind))
        for key in drawn:
            path, number, line, code, _ = pool[key]
            start, old, new = picker.choice(faults(code))
            indent = len(line) - len(line.lstrip())
            faulty = line[:start] + new + line[start + len(old):]
            name = os.path.basename(path)
            new_rows.append([str(next_id), name[:-2], path, str(number), line.strip(),
                             faulty[indent:].rstrip(), kind, owner.get(name, first_top)])
            print("draw: mutant_%d %s:%d %r -> %r" % (next_id, name, number, old, new))
            next_id += 1

    with open(opts.table, "a") as handle:
        if not text:
            handle.write("# Mutant table, generated by mutants/draw.py; rows are only appended\n"
                         + "\t".join(COLUMNS) + "\n")
        handle.write("# Appended with seed \"%s\"; line numbers of the rows below are those of "
                     "commit %s\n" % (opts.seed, commit))
        handle.write("".join("\t".join(row) + "\n" for row in new_rows))
    print("draw: appended %d rows to %s" % (len(new_rows), opts.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
