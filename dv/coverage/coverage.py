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
            "--x-assign unique --x-initial unique --build-jobs {jobs} --inline-mult -1 -O1 -CFLAGS {opt} "
            "--top-module {top} -Mdir {mdir} -o sim -f {filelist} {extra} {c_files}")
RUN = "{binary} +verilator+seed+{seed} {random_init} +verilator+coverage+file+{data} {plusargs}"
RANDOM_INIT = "+verilator+rand+reset+2"
MERGE = "verilator_coverage --write {merged} {inputs}"
ANNOTATE = "verilator_coverage --annotate {folder} {merged}"

# cover points, each bound into every build that holds its unit
COVER_FILES = {"dv/coverage/mel_cover_cq.sv": "rtl/mel_csr_cq.sv",
               "dv/coverage/mel_cover_prof.sv": "rtl/mel_prof.sv"}
# Verilator settings for the builds that hold the array, see the files for the reason
BUILD_CONFIG = {"dv/tb/tb.f": ["dv/coverage/datapath.vlt", "dv/coverage/array.vlt",
                               "--output-split-cfuncs", "500"],
                "dv/unit/array/array.f": ["dv/coverage/datapath.vlt"]}
# The build that holds the whole engine gets every build job and an optimized model, because
# its tests run longest. The unit builds are compiled without optimization, because their
# testbench processes become single functions of up to 200,000 lines that the compiler
# needs far longer to optimize than the tests need to run.
WIDE_BUILD = "dv/tb/tb.f"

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


def listed_files(filelist):
    files = set()
    words = (ROOT / filelist).read_text().split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            files |= listed_files(words[index + 1])
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
            files.add(word)
    return files


def up_to_date(mdir, command):
    # a binary is reused only when it was built by the same command from unchanged sources
    binary = mdir / "sim"
    log = mdir / "build.log"
    if not binary.exists() or not log.exists():
        return False
    with open(log) as text:
        if text.readline().rstrip("\n") != "# " + shlex.join(command):
            return False
    built = binary.stat().st_mtime
    sources = sources_read(binary)
    if not sources:
        return False
    return all((ROOT / source).stat().st_mtime < built for source in sources if (ROOT / source).exists())


def build(key, jobs, timeout_s):
    filelist, top, c_files = key
    mdir = OUT / "build" / build_name(key)
    mdir.mkdir(parents=True, exist_ok=True)
    present = listed_files(filelist)
    extra = BUILD_CONFIG.get(filelist, []) + [cover for cover, unit in COVER_FILES.items()
                                              if unit in present]
    command = shlex.split(VERILATE.format(jobs=jobs, top=top, mdir=mdir, filelist=filelist,
                                          opt="-O1" if filelist == WIDE_BUILD else "-O0",
                                          extra=" ".join(extra), c_files=" ".join(c_files)))
    if up_to_date(mdir, command):
        return True, mdir / "sim", 0.0
    (mdir / "sim").unlink(missing_ok=True)
    code, seconds = run(command, ROOT, mdir / "build.log", timeout_s)
    return code == 0 and (mdir / "sim").exists(), mdir / "sim", seconds


def sources_read(binary):
    files = set()
    for listing in binary.parent.glob("*__verFiles.dat"):
        for match in re.finditer(r"[^\s\"']+\.(?:sv|svh|v|c|h)\b", listing.read_text(errors="replace")):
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
    covers = defaultdict(int)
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
        try:
            source = Path(fields["f"]).resolve().relative_to(ROOT).as_posix()
        except (KeyError, ValueError):
            continue
        if source.startswith("dv/coverage/") and fields.get("page", "").startswith("v_user"):
            covers[fields.get("o", "").strip()] += int(count)
            continue
        if kind not in ("line", "branch"):
            continue
        # instances and parameter sets of one module share a point
        key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += int(count)
    return points, covers


def read_exclusions(path):
    rules = []
    names = set()
    if not path.exists():
        sys.exit(f"coverage: {path.relative_to(ROOT)} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path.relative_to(ROOT)}:{number}: an exclusion needs a reason")
        if where.startswith("cover:"):
            names.add(where.removeprefix("cover:"))
            continue
        match = re.fullmatch(r"(rtl/[^:]+\.sv):(\d+)(?:-(\d+))?", where)
        if not match:
            sys.exit(f"{path.relative_to(ROOT)}:{number}: expected rtl/FILE.sv:LINE[-LINE] or "
                     "cover:NAME, then a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rules.append((match.group(1), first, last))
    return rules, names


def declared_covers():
    names = []
    for source in COVER_FILES:
        names += re.findall(r"^\s*(c_\w+)\s*:", (ROOT / source).read_text(), re.M)
    return sorted(set(names))


def excluded(key, rules):
    source, line = key[0], key[1]
    return any(source == rule[0] and rule[1] <= line <= rule[2] for rule in rules)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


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
    wall_start = time.monotonic()

    kinds = set(args.kinds.split(","))
    tests = [t for t in run_tests.collect() if t.kind in kinds and t.kind in ("unit", "top")]
    if args.tests:
        pattern = re.compile(args.tests)
        tests = [t for t in tests if pattern.search(t.name)]
    if not tests:
        sys.exit("no tests selected")
    known = run_tests.read_known(ROOT / "dv" / "coverage" / "known_failures.txt")
    rules, cover_waived = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    OUT.mkdir(parents=True, exist_ok=True)

    groups = defaultdict(list)
    for test in tests:
        groups[build_key(test)].append(test)

    # The wide build starts first. Tests of a finished build go ahead of the builds still
    # waiting, so that the cores stay busy while the wide build compiles.
    workers = max(1, args.jobs)
    waiting = [("build", key) for key in sorted(groups, key=lambda key: key[0] != WIDE_BUILD)]
    binaries = {}
    problems = []
    data_files = []
    compiled = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        running = {}
        while waiting or running:
            while waiting and len(running) < workers:
                what, item = waiting.pop(0)
                if what == "build":
                    jobs = workers if item[0] == WIDE_BUILD else 1
                    running[pool.submit(build, item, jobs, args.build_timeout)] = (what, item)
                else:
                    test, key = item
                    running[pool.submit(run_one, test, binaries[key], args.timeout_scale)] = (what, key)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                what, key = running.pop(future)
                if what == "build":
                    good, binary, seconds = future.result()
                    print(f"{'BUILT ' if good else 'NOBUILD'} {build_name(key)}  {seconds:.0f} s", flush=True)
                    if not good:
                        problems += [(test.name, "build failed") for test in groups[key]]
                        continue
                    binaries[key] = binary
                    waiting = [("run", (test, key)) for test in groups[key]] + waiting
                    continue
                test, status, data, seconds = future.result()
                note = f"  (known: {known[test.name]})" if status != "pass" and test.name in known else ""
                print(f"{status.upper():7} {test.name}  {seconds:.1f} s{note}", flush=True)
                # only passing tests count, so a test that fails half way adds nothing
                if status == "pass" and data:
                    data_files.append(data)
                    compiled |= sources_read(binaries[key])
                elif status == "pass":
                    problems.append((test.name, "wrote no coverage data"))
                elif test.name not in known:
                    problems.append((test.name, status))

    if not data_files:
        sys.exit("coverage: no passing test produced coverage data")

    merged = OUT / "merged.dat"
    if merged.exists():
        merged.unlink()
    code, _ = run(shlex.split(MERGE.format(merged=merged, inputs=" ".join(str(p) for p in sorted(data_files)))),
                  ROOT, OUT / "merge.log", 600)
    if code != 0 or not merged.exists():
        sys.exit("coverage: merge failed, see build/coverage/merge.log")
    run(shlex.split(ANNOTATE.format(folder=OUT / "annotate", merged=merged)), ROOT,
        OUT / "annotate.log", 600)

    points, covers = read_points(merged)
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
    unreached = sorted(product - compiled) if not args.tests else []

    lines = [f"{'file':32} {'lines':>15} {'branches':>15}"]
    for source, line_pair, branch_pair in rows:
        lines.append(f"{source:32} {line_pair[0]:5}/{line_pair[1]:<5} {percent(*line_pair):5.1f}%"
                     f" {branch_pair[0]:5}/{branch_pair[1]:<5} {percent(*branch_pair):5.1f}%")
    lines.append(f"{'total':32} {total['line'][0]:5}/{total['line'][1]:<5} {percent(*total['line']):5.1f}%"
                 f" {total['branch'][0]:5}/{total['branch'][1]:<5} {percent(*total['branch']):5.1f}%")
    if unreached:
        lines.append("not built by any passing test: " + " ".join(unreached))

    unhit = []
    lines.append("cover points:")
    for name in declared_covers():
        hits = covers.get(name, 0)
        waived = name in cover_waived
        lines.append(f"  {name:36} {hits:8}" + ("  (excluded)" if waived else ""))
        if hits == 0 and not waived and not args.tests:
            unhit.append(name)
    lines.append(f"tests merged: {len(data_files)}, exclusions: {len(rules) + len(cover_waived)}, "
                 f"wall time {time.monotonic() - wall_start:.0f} s")
    report = "\n".join(lines)
    (OUT / "summary.txt").write_text(report + "\n")
    (OUT / "missed.txt").write_text("\n".join(missed) + "\n")
    print(report)

    status = 0
    for name, problem in sorted(problems):
        print(f"coverage: test {name} {problem}")
        status = 1
    if not total["line"][1] or not total["branch"][1]:
        print("coverage: the merged data holds no line or branch point of the RTL")
        status = 1
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    if unreached or line_figure < args.min or branch_figure < args.min:
        print(f"coverage: below {args.min:g}% (lines {line_figure:.1f}%, branches {branch_figure:.1f}%)"
              + (", with unreached files" if unreached else ""))
        status = 1
    if unhit:
        print("coverage: cover points not hit: " + " ".join(unhit))
        status = 1
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"{'passed' if status == 0 else 'failed'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
