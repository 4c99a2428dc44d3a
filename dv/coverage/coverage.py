#!/usr/bin/env python3
"""Line and branch coverage of the product RTL over the registered unit and top tests."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

OUT = ROOT / "build" / "coverage"

# one build per file list, top and C sources, shared by the tests that differ only in seed and plusargs
VERILATE = ("verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal "
            "--x-assign unique --x-initial unique --build-jobs {jobs} -O1 -CFLAGS -O1 "
            "--top-module {top} -Mdir {mdir} -o sim -f {filelist} {c_files}")
RUN = "{binary} +verilator+seed+{seed} {random_init} +verilator+coverage+file+{data} {plusargs}"
RANDOM_INIT = "+verilator+rand+reset+2"
MERGE = "verilator_coverage --write {merged} {inputs}"
ANNOTATE = "verilator_coverage --annotate {folder} {merged}"

KEY_SPLIT = "\x01"
VALUE_SPLIT = "\x02"


def build_key(test):
    return (test.filelist, test.top, tuple(test.c_files))


def build_name(key):
    filelist, top, c_files = key
    stem = re.sub(r"[^A-Za-z0-9]+", "_", Path(filelist).with_suffix("").as_posix()).strip("_")
    return f"{stem}__{top}" + ("__dpi" if c_files else "")


def run(command, cwd, log_path, timeout_s):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout_s).returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.monotonic() - start


def build(key, jobs, timeout_s):
    filelist, top, c_files = key
    mdir = OUT / "build" / build_name(key)
    mdir.mkdir(parents=True, exist_ok=True)
    command = shlex.split(VERILATE.format(jobs=jobs, top=top, mdir=mdir, filelist=filelist,
                                          c_files=" ".join(c_files)))
    code, seconds = run(command, ROOT, mdir / "build.log", timeout_s)
    return code == 0, mdir / "sim", seconds


def sources_read(binary):
    files = set()
    for listing in binary.parent.glob("*__verFiles.dat"):
        for match in re.finditer(r"[^\s\"']+\.sv\b", listing.read_text(errors="replace")):
            path = Path(match.group(0))
            path = path if path.is_absolute() else ROOT / path
            try:
                files.add(path.resolve().relative_to(ROOT).as_posix())
            except ValueError:
                pass
    return files


def run_one(test, binary, scale):
    workdir = OUT / "run" / test.name
    run_tests.prepare_workdir(workdir, ROOT)
    data = workdir / "coverage.dat"
    if data.exists():
        data.unlink()
    # only tests that ask for a random start state get one, the testbench variables stay zero
    command = shlex.split(RUN.format(binary=binary, seed=test.seed, data=data,
                                     random_init=RANDOM_INIT if test.random_init else "",
                                     plusargs=" ".join(test.plusargs)))
    log_path = workdir / "sim.log"
    code, seconds = run(command, workdir, log_path, test.timeout_s * scale)
    text = log_path.read_text(errors="replace")
    if code is None:
        status = "timeout"
    elif code != 0 or run_tests.FAIL_MARK in text or run_tests.PASS_MARK not in text:
        status = "fail"
    else:
        status = "pass"
    return test, status, data if data.exists() else None, seconds


def read_points(path):
    points = defaultdict(int)
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in body.split(KEY_SPLIT):
            if VALUE_SPLIT in item:
                name, _, value = item.partition(VALUE_SPLIT)
                fields[name] = value
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            continue
        try:
            source = Path(fields["f"]).resolve().relative_to(ROOT).as_posix()
        except (KeyError, ValueError):
            continue
        # instances and parameter sets of one module share a point
        key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += int(count)
    return points


def read_exclusions(path):
    rules = []
    if not path.exists():
        return rules
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        match = re.fullmatch(r"(rtl/[^:]+\.sv):(\d+)(?:-(\d+))?", where)
        if not match or not reason.strip():
            sys.exit(f"{path.relative_to(ROOT)}:{number}: expected rtl/FILE.sv:LINE[-LINE] and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rules.append((match.group(1), first, last))
    return rules


def excluded(key, rules):
    source, line = key[0], key[1]
    return any(source == rule[0] and rule[1] <= line <= rule[2] for rule in rules)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--min", type=float, default=90.0, help="required line and branch figure")
    parser.add_argument("--timeout-scale", type=float, default=3.0,
                        help="factor on each test's time limit, for the slower coverage build")
    parser.add_argument("--build-timeout", type=float, default=3600.0)
    parser.add_argument("--kinds", default="unit,top", help="test kinds to include")
    args = parser.parse_args()

    kinds = set(args.kinds.split(","))
    tests = [t for t in run_tests.collect() if t.kind in kinds and t.kind in ("unit", "top")]
    if args.tests:
        pattern = re.compile(args.tests)
        tests = [t for t in tests if pattern.search(t.name)]
    if not tests:
        sys.exit("no tests selected")
    known = run_tests.read_known(ROOT / "dv" / "tests" / "known_failures.list")
    OUT.mkdir(parents=True, exist_ok=True)

    groups = defaultdict(list)
    for test in tests:
        groups[build_key(test)].append(test)

    # builds first, then every test of each good build
    binaries = {}
    problems = []
    workers = max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(build, key, 1, args.build_timeout): key for key in groups}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            good, binary, seconds = future.result()
            name = build_name(key)
            print(f"{'BUILT ' if good else 'NOBUILD'} {name}  {seconds:.0f} s", flush=True)
            if good:
                binaries[key] = binary
            else:
                for test in groups[key]:
                    problems.append((test.name, "build failed"))

    data_files = []
    results = []
    compiled = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_one, test, binaries[key], args.timeout_scale)
                   for key, members in groups.items() if key in binaries for test in members]
        for future in concurrent.futures.as_completed(futures):
            test, status, data, seconds = future.result()
            results.append((test.name, status))
            print(f"{status.upper():7} {test.name}  {seconds:.1f} s", flush=True)
            # only passing tests count, so a test that fails half way adds nothing
            if status == "pass" and data:
                data_files.append(data)
                compiled |= sources_read(binaries[build_key(test)])
            elif test.name not in known:
                problems.append((test.name, status))

    if not data_files:
        sys.exit("coverage: no passing test produced coverage data")

    merged = OUT / "merged.dat"
    run(shlex.split(MERGE.format(merged=merged, inputs=" ".join(str(p) for p in sorted(data_files)))),
        ROOT, OUT / "merge.log", 600)
    run(shlex.split(ANNOTATE.format(folder=OUT / "annotate", merged=merged)), ROOT,
        OUT / "annotate.log", 600)
    if not merged.exists():
        sys.exit("coverage: merge failed, see build/coverage/merge.log")

    points = read_points(merged)
    rules = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    product = {p.relative_to(ROOT).as_posix() for p in (ROOT / "rtl").glob("*.sv")}

    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in sorted(points.items()):
        source, line, _, kind, _ = key
        if source not in product or excluded(key, rules):
            continue
        table[source][kind][1] += 1
        if count:
            table[source][kind][0] += 1
        else:
            missed.append(f"{source}:{line} {kind} {key[4]}")

    # a file that no passing test built has no points to count, so it is listed and fails the check
    rows = []
    total = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(table):
        entry = table[source]
        for kind in total:
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
        rows.append((source, entry["line"], entry["branch"]))
    for source in sorted(compiled & product):
        if source not in table:
            rows.append((source, [0, 0], [0, 0]))
    rows.sort()
    unreached = sorted(product - compiled)

    lines = [f"{'file':32} {'lines':>15} {'branches':>15}"]
    for source, line_pair, branch_pair in rows:
        lines.append(f"{source:32} {line_pair[0]:5}/{line_pair[1]:<5} {percent(*line_pair):5.1f}%"
                     f" {branch_pair[0]:5}/{branch_pair[1]:<5} {percent(*branch_pair):5.1f}%")
    lines.append(f"{'total':32} {total['line'][0]:5}/{total['line'][1]:<5} {percent(*total['line']):5.1f}%"
                 f" {total['branch'][0]:5}/{total['branch'][1]:<5} {percent(*total['branch']):5.1f}%")
    if unreached:
        lines.append("not built by any passing test: " + " ".join(unreached))
    lines.append(f"tests merged: {len(data_files)}, exclusions: {len(rules)}")
    report = "\n".join(lines)
    (OUT / "summary.txt").write_text(report + "\n")
    (OUT / "missed.txt").write_text("\n".join(missed) + "\n")
    print(report)

    status = 0
    for name, problem in sorted(problems):
        print(f"coverage: test {name} {problem}")
        status = 1
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    if unreached or line_figure < args.min or branch_figure < args.min:
        print(f"coverage: below {args.min:g}% (lines {line_figure:.1f}%, branches {branch_figure:.1f}%)"
              + (", with unreached files" if unreached else ""))
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
