#!/usr/bin/env python3
"""Code and functional coverage report of `make coverage`.

Reads one Verilator coverage data file per test (COVERAGE=1 runs), merges them with
verilator_coverage (--write, --write-info), and reports from the merged lcov file the
source lines and branches of rtl/ hit, per unit (rtl/<unit>) and in total, against the
target; from the merged data file the covergroup bins never hit. Exclusions (file, line
text, reason) and known misses (unit, reason) are read from dv/cov. Fails when a test's
data is missing or has no RTL point, when a line of either file cannot be parsed, when an
exclusion matches nothing, or when a unit below the target is not a listed miss. A
test of the known-failures list that left no data is reported and not counted.

Usage: vg_cov_report.py --data DIR --out DIR --exclude FILE --misses FILE --target PCT
       --known-failures FILE [--regions N] TEST...
"""
import argparse
import fnmatch
import os
import subprocess
import sys

LCOV_KEYS = {"TN", "SF", "FN", "FNDA", "FNF", "FNH", "DA", "BRDA", "BRF", "BRH", "LF", "LH"}


def fail(msg):
    print("coverage: FAIL: " + msg)
    sys.exit(1)


def read_table(path, fields):
    """Rows of a '|'-separated file with '#' comments; each row needs `fields` fields. An
    indented line continues the last field (the reason) of the row above."""
    rows = []
    with open(path, encoding="utf-8") as fh:
        for num, raw in enumerate(fh, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            if raw[0] in " \t" and rows:
                rows[-1][-1] += " " + line
                continue
            parts = [p.strip() for p in line.split("|")]
            if len(parts) != fields or not all(parts):
                fail("%s:%d: expected %d fields separated by '|'" % (path, num, fields))
            rows.append(parts)
    return rows


def data_points(path):
    """(file, type, comment, count) of every point of a coverage data file (strict)."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as fh:
        header = fh.readline()
        if not header.startswith("# SystemC::Coverage-3"):
            fail("%s: not a Verilator coverage data file" % path)
        for num, line in enumerate(fh, 2):
            line = line.rstrip("\n")
            if not line.startswith("C '") or "' " not in line:
                fail("%s:%d: cannot parse" % (path, num))
            key, count = line[3:].rsplit("' ", 1)
            if not count.isdigit():
                fail("%s:%d: cannot parse the count" % (path, num))
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if "f" not in fields or "t" not in fields:
                fail("%s:%d: point without file or type" % (path, num))
            points.append((fields["f"], fields["t"], fields.get("page", ""),
                           fields.get("o", ""), fields.get("h", ""), int(count)))
    return points


def lcov_records(path):
    """{file: (lines {line: count}, branches {(line, block, branch): count})} of rtl/."""
    files = {}
    cur = None
    with open(path, encoding="utf-8") as fh:
        for num, raw in enumerate(fh, 1):
            line = raw.strip()
            if not line:
                continue
            if line == "end_of_record":
                cur = None
                continue
            key, sep, val = line.partition(":")
            if not sep or key not in LCOV_KEYS:
                fail("%s:%d: cannot parse" % (path, num))
            if key == "SF":
                cur = files.setdefault(os.path.relpath(val), ({}, {}))
                continue
            if cur is None:
                if key == "TN":
                    continue
                fail("%s:%d: record outside a source file" % (path, num))
            try:
                if key == "DA":
                    lno, cnt = val.split(",")[:2]
                    cur[0][int(lno)] = cur[0].get(int(lno), 0) + int(cnt)
                elif key == "BRDA":
                    lno, blk, br, cnt = val.split(",", 3)
                    bkey = (int(lno), blk, br)
                    cur[1][bkey] = cur[1].get(bkey, 0) + (0 if cnt == "-" else int(cnt))
            except ValueError:
                fail("%s:%d: cannot parse" % (path, num))
    return {f: r for f, r in files.items() if f.startswith("rtl/")}


def function_lines(src, name, lines):
    """Instrumented lines of function `name`, from its header through its endfunction."""
    first = None
    for num, text in enumerate(src, 1):
        words = text.replace(";", " ").replace("(", " ").split()
        if first is None and words[:1] == ["function"] and name in words:
            first = num
        elif first is not None and text.strip().startswith("endfunction"):
            return [n for n in lines if first <= n <= num]
    return []


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--exclude", required=True)
    ap.add_argument("--misses", required=True)
    ap.add_argument("--target", type=float, required=True)
    ap.add_argument("--known-failures", required=True)
    ap.add_argument("--regions", type=int, default=20)
    ap.add_argument("tests", nargs="+")
    args = ap.parse_args()

    # every test's data file, each with points of the RTL; a test of the known-failures
    # list ends in $fatal, which writes no data: it is reported, its coverage not counted
    known = set()
    with open(args.known_failures, encoding="utf-8") as fh:
        for raw in fh:
            name = raw.split("#", 1)[0].strip()
            if name:
                known.add(name)
    inputs = []
    no_data = []
    for test in args.tests:
        path = os.path.join(args.data, test + ".dat")
        if not os.path.isfile(path) and test in known:
            no_data.append(test)
            continue
        if not os.path.isfile(path):
            fail("no coverage data of test %s (%s): run make COVERAGE=1 test" % (test, path))
        if not any(p[0].startswith("rtl/") for p in data_points(path)):
            fail("test %s produced no coverage point of the RTL" % test)
        inputs.append(path)

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate",
                    os.path.join(args.out, "annotate"), merged], check=True,
                   stdout=subprocess.DEVNULL)
    records = lcov_records(info)

    # exclusions: file pattern | exact line text or * | reason
    excl = read_table(args.exclude, 3)
    used = [0] * len(excl)
    src_cache = {}
    sources = {os.path.join(d, f) for d, _s, fs in os.walk("rtl") for f in fs if f.endswith(".v")}
    for path in sorted(set(records) | sources):
        records.setdefault(path, ({}, {}))
        src_cache[path] = open(path, encoding="utf-8").read().split("\n")
    excluded_files = set()
    for path, (lines, branches) in records.items():
        src = src_cache[path]
        for idx, (pat, text, _reason) in enumerate(excl):
            if not fnmatch.fnmatch(path, pat):
                continue
            if text == "*":
                excluded_files.add(path)
                used[idx] += max(1, len(lines))
                continue
            if text.startswith("function "):
                hit = function_lines(src, text.split()[1], lines)
            else:
                hit = [n for n in lines if 0 < n <= len(src) and src[n - 1].strip() == text]
            for n in hit:
                del lines[n]
                for b in [b for b in branches if b[0] == n]:
                    del branches[b]
            used[idx] += len(hit)
    for idx, row in enumerate(excl):
        if used[idx] == 0:
            fail("exclusion matches no instrumented line: %s | %s" % (row[0], row[1]))

    # a file of rtl/ without any coverage point: Verilator puts line points in procedural
    # blocks only, so a file of continuous assignments has none and is listed; one with
    # an always block was not simulated by any test and fails unless excluded
    assigns_only = []
    for path, (lines, _b) in sorted(records.items()):
        if path in excluded_files or lines or not path.endswith(".v"):
            continue
        code = " ".join(line.split("//", 1)[0] for line in src_cache[path])
        if any(w.startswith("always") for w in code.split()):
            fail("%s has no coverage point (not simulated by any test, not excluded)" % path)
        assigns_only.append(path)

    # per unit and total
    units = {}
    for path, (lines, branches) in records.items():
        if path in excluded_files:
            continue
        u = units.setdefault(unit_of(path), [0, 0, 0, 0])
        u[0] += len(lines)
        u[1] += sum(1 for c in lines.values() if c > 0)
        u[2] += len(branches)
        u[3] += sum(1 for c in branches.values() if c > 0)
    misses = {u: r for u, r in read_table(args.misses, 2)}

    def pct(hit, found):
        return 100.0 * hit / found if found else 100.0

    rep = []
    rep.append("Code coverage of rtl/ from %d tests (target %.0f %% of lines and branches)"
               % (len(inputs), args.target))
    if no_data:
        rep.append("known failing tests without data (not counted): " + " ".join(no_data))
    rep.append("%-8s %8s %8s %8s %8s %8s %8s  %s" % ("unit", "lines", "hit", "line %",
                                                    "branches", "hit", "branch %", "status"))
    bad = []
    tot = [0, 0, 0, 0]
    for name in sorted(units):
        u = units[name]
        tot = [a + b for a, b in zip(tot, u)]
        below = pct(u[1], u[0]) < args.target or pct(u[3], u[2]) < args.target
        status = "ok"
        if below:
            status = "known miss" if name in misses else "MISS (not listed)"
            if name not in misses:
                bad.append(name)
        elif name in misses:
            status = "ok (listed as a miss)"
        rep.append("%-8s %8d %8d %8.1f %8d %8d %8.1f  %s" % (name, u[0], u[1], pct(u[1], u[0]),
                                                            u[2], u[3], pct(u[3], u[2]), status))
    rep.append("%-8s %8d %8d %8.1f %8d %8d %8.1f" % ("total", tot[0], tot[1], pct(tot[1], tot[0]),
                                                    tot[2], tot[3], pct(tot[3], tot[2])))
    rep.append("files of continuous assignments only (no line point): %d" % len(assigns_only))
    for path in assigns_only:
        rep.append("  " + path)
    rep.append("exclusions:")
    for idx, row in enumerate(excl):
        unit = "files" if row[1] == "*" else "lines"
        rep.append("  %4d %s  %s | %s" % (used[idx], unit, row[0], row[1]))

    # largest uncovered regions: runs of unhit lines with no hit line between them
    regions = []
    for path, (lines, _b) in records.items():
        if path in excluded_files:
            continue
        run = []
        for n in sorted(lines):
            if lines[n] == 0:
                run.append(n)
                continue
            if run:
                regions.append((len(run), path, run[0], run[-1]))
            run = []
        if run:
            regions.append((len(run), path, run[0], run[-1]))
    regions.sort(key=lambda r: (-r[0], r[1], r[2]))
    rep.append("largest uncovered regions (unhit lines, file:first-last, first line):")
    for size, path, first, last in regions[:args.regions]:
        rep.append("  %4d  %s:%d-%d  %s" % (size, path, first, last,
                                            src_cache[path][first - 1].strip()[:60]))

    # covergroup bins (name covergroup.coverpoint.bin) and the bound checkers' cover
    # properties (checker and cover name, over all instances) never hit
    bins = {}
    covers = {}
    for _f, typ, page, comment, hier, count in data_points(merged):
        if typ == "covergroup":
            bins[hier] = bins.get(hier, 0) + count
        elif typ == "user" and page.startswith("v_user/"):
            key = page.split("/", 1)[1] + "." + comment
            covers[key] = covers.get(key, 0) + count
    if not bins:
        fail("no covergroup bin in the merged data")
    for title, table in (("covergroup bins", bins), ("checker cover properties", covers)):
        missed = sorted(k for k, c in table.items() if c == 0)
        rep.append("%s: %d, hit %d, never hit %d:" % (title, len(table),
                                                     len(table) - len(missed), len(missed)))
        for name in missed:
            rep.append("  " + name)

    text = "\n".join(rep) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as fh:
        fh.write(text)
    sys.stdout.write(text)
    for name in bad:
        print("coverage: FAIL: unit %s below %.0f %% and not in %s" % (name, args.target,
                                                                     args.misses))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
