#!/usr/bin/env python3
"""Line and branch coverage of the product RTL over the registered unit and top tests."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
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
VERILATE = ("verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal "
            "--x-assign unique --x-initial unique --top-module {top} --prefix {prefix} -Mdir {mdir} "
            "-o sim -f {filelist} {extra} {c_files}")
COMPILE = "make -C {mdir} -f {makefile} -j {jobs} OPT_FAST={fast} OPT_SLOW=-O0 OPT_GLOBAL=-O2 {targets}"
RUN = "{binary} +verilator+seed+{seed} {random_init} +verilator+coverage+file+{data} {plusargs}"
# Verilator has no X, so a reset net that starts low sees no falling edge when the testbench
# pulls it low, and the engine's flops keep a random start state until the first rising edge,
# where assertions without a reset qualifier fire. Coverage runs start from zero, and make test
# keeps the random start state.
RANDOM_INIT = "+verilator+rand+reset+0"
MERGE = "verilator_coverage --write {merged} {inputs}"
ANNOTATE = "verilator_coverage --annotate {folder} {merged}"

# Plusargs that replace a test's own of the same name in this build only. top_migrate_starve
# runs its prefill load at 128 tokens a job instead of 512, because at full length it ran past
# an hour here. make test still runs it whole.
SHORTER = {"top_migrate_starve": ["+tokens=128"]}

# cover points, each bound into every build that holds its unit
COVER_FILES = {"dv/coverage/mel_cover_cq.sv": "rtl/mel_csr_cq.sv",
               "dv/coverage/mel_cover_prof.sv": "rtl/mel_prof.sv"}

# Every build that holds the engine verilates the array cell and adder tree once as
# hierarchical blocks. The liveness pass is left out, because on the inlined testbench
# tasks it took four fifths of a 300 s verilation, and loops of more than four passes
# stay loops, which halves the C++.
ENGINE_TOP = "tb_top"
HIER_BLOCKS = ["mel_array_cell", "mel_array_tree"]
ENGINE_CONFIG = ["dv/coverage/datapath.vlt", "dv/coverage/array.vlt", "dv/coverage/hierarchy.vlt",
                 "--hierarchical", "-fno-life", "-fno-life-post", "--unroll-count", "4"]
BUILD_CONFIG = {"dv/unit/array/array.f": ["dv/coverage/datapath.vlt", "-O1"]}
DEFAULT_CONFIG = ["-O1"]

# only the product is counted, so the testbench sources carry no points
TESTBENCH_VLT = """`verilator_config
coverage_off -file "dv/*"
coverage_off -file "{root}/dv/*"
"""

KEY_SPLIT = "\x01"
VALUE_SPLIT = "\x02"


def build_key(test):
    return (test.filelist, test.top, tuple(test.c_files))


def build_name(key):
    filelist, top, c_files = key
    stem = re.sub(r"[^A-Za-z0-9]+", "_", Path(filelist).with_suffix("").as_posix()).strip("_")
    return f"{stem}__{top}" + ("__dpi" if c_files else "")


LIVE = set()


def run(command, cwd, log_path, timeout_s):
    # each step runs in its own process group, which a time-out or an abort of this script ends
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        LIVE.add(process.pid)
        try:
            code = process.wait(timeout=timeout_s)
        except subprocess.TimeoutExpired:
            code = None
        finally:
            stop(process.pid)
            process.wait()
            LIVE.discard(process.pid)
    return code, time.monotonic() - start


def stop(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def abort(number, _frame):
    for group in list(LIVE):
        stop(group)
    os._exit(128 + number)


def listed_files(filelist):
    files = set()
    words = re.sub(r"//[^\n]*", "", (ROOT / filelist).read_text()).split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            files |= listed_files(words[index + 1])
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
            files.add(word)
    return files


def up_to_date(mdir, record):
    # a binary is reused only when it was built by the same commands from unchanged sources
    binary = mdir / "sim"
    log = mdir / "build.log"
    if not binary.exists() or not log.exists():
        return False
    with open(log) as text:
        if text.readline().rstrip("\n") != record:
            return False
    built = binary.stat().st_mtime
    sources = sources_read(binary)
    if not sources:
        return False
    return all((ROOT / source).stat().st_mtime < built for source in sources if (ROOT / source).exists())


def build_commands(key, engine_jobs):
    filelist, top, c_files = key
    mdir = OUT / "build" / build_name(key)
    present = listed_files(filelist)
    engine = top == ENGINE_TOP
    jobs = engine_jobs if engine else 1
    extra = ENGINE_CONFIG if engine else BUILD_CONFIG.get(filelist, DEFAULT_CONFIG)
    extra = extra + [str(mdir / "testbench.vlt")]
    extra += [cover for cover, unit in COVER_FILES.items() if unit in present]
    prefix = "V" + top
    verilate_command = shlex.split(VERILATE.format(top=top, prefix=prefix, mdir=mdir, filelist=filelist,
                                                   extra=" ".join(extra), c_files=" ".join(c_files)))
    # The array cells and trees run every cycle in 272 instances, so their small libraries
    # are optimized. The rest of the model compiles without optimization.
    steps = []
    if "--hierarchical" in extra:
        libraries = " ".join(f"V{block}/lib{block}.a" for block in HIER_BLOCKS)
        steps.append(dict(makefile=f"{prefix}_hier.mk", fast="-O2", targets=libraries))
        steps.append(dict(makefile=f"{prefix}_hier.mk", fast="-O0", targets="hier_build"))
    else:
        steps.append(dict(makefile=f"{prefix}.mk", fast="-O0", targets=""))
    compile_commands = [shlex.split(COMPILE.format(mdir=mdir, jobs=jobs, **step)) for step in steps]
    # the record leaves out the job count, which does not change the binary
    record = "# " + " && ".join([shlex.join(verilate_command)] +
                                [COMPILE.format(mdir=mdir, jobs="N", **step) for step in steps])
    return mdir, verilate_command, compile_commands, record


def verilate(key, engine_jobs, timeout_s):
    mdir, verilate_command, _, record = build_commands(key, engine_jobs)
    mdir.mkdir(parents=True, exist_ok=True)
    (mdir / "testbench.vlt").write_text(TESTBENCH_VLT.format(root=ROOT))
    if up_to_date(mdir, record):
        return "current", 0.0
    (mdir / "sim").unlink(missing_ok=True)
    code, seconds = run(verilate_command, ROOT, mdir / "verilate.log", timeout_s)
    return ("verilated" if code == 0 else "failed"), seconds


def compile_model(key, engine_jobs, timeout_s):
    mdir, _, compile_commands, record = build_commands(key, engine_jobs)
    seconds = 0.0
    for number, command in enumerate(compile_commands):
        code, step_seconds = run(command, ROOT, mdir / f"compile{number}.log", timeout_s)
        seconds += step_seconds
        if code != 0:
            return False, seconds
    good = (mdir / "sim").exists()
    if good:
        # the first line names every step, so that a later run can reuse the binary
        (mdir / "build.log").write_text(record + "\n")
    return good, seconds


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


def plusargs_of(test):
    replaced = SHORTER.get(test.name, [])
    names = {word.partition("=")[0] for word in replaced}
    return [word for word in test.plusargs if word.partition("=")[0] not in names] + replaced


def run_one(test, binary, scale):
    workdir = OUT / "run" / test.name
    run_tests.prepare_workdir(workdir, ROOT)
    data = workdir / "coverage.dat"
    if data.exists():
        data.unlink()
    # every run starts from zero, see RANDOM_INIT
    command = shlex.split(RUN.format(binary=binary, seed=test.seed, data=data,
                                     random_init=RANDOM_INIT if test.random_init else "",
                                     plusargs=" ".join(plusargs_of(test))))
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


def queue_runs(tests, key):
    rank = 2 if key[1] == ENGINE_TOP else 3
    return [((rank, -test.timeout_s, 0), "run", (test, key)) for test in tests]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    global OUT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--min", type=float, default=90.0, help="required line and branch figure")
    parser.add_argument("--timeout-scale", type=float, default=3.0,
                        help="factor on each test's time limit, for the slower coverage build")
    parser.add_argument("--build-timeout", type=float, default=3600.0)
    parser.add_argument("--compile-jobs", type=int, default=4,
                        help="cores for the compile of each engine build")
    parser.add_argument("--out", default="build/coverage", help="output folder")
    parser.add_argument("--kinds", default="unit,top", help="test kinds to include")
    parser.add_argument("--top-tests", default="",
                        help="regular expression on the names of the top-level tests, for a shorter run")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, abort)
    signal.signal(signal.SIGINT, abort)
    OUT = (ROOT / args.out).resolve()
    wall_start = time.monotonic()

    kinds = set(args.kinds.split(","))
    tests = [t for t in run_tests.collect() if t.kind in kinds and t.kind in ("unit", "top")]
    if args.tests:
        pattern = re.compile(args.tests)
        tests = [t for t in tests if pattern.search(t.name)]
    if args.top_tests:
        pattern = re.compile(args.top_tests)
        tests = [t for t in tests if t.kind != "top" or pattern.search(t.name)]
    if not tests:
        sys.exit("no tests selected")
    known = run_tests.read_known(ROOT / "dv" / "coverage" / "known_failures.txt")
    rules, cover_waived = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    OUT.mkdir(parents=True, exist_ok=True)

    groups = defaultdict(list)
    for test in tests:
        groups[build_key(test)].append(test)

    # Each step holds a number of cores from the budget. The engine builds go first because
    # their compile and their tests are the longest chain. A ready step of lower rank starts
    # first, and the tests of each build run longest first.
    budget = max(1, args.jobs)
    engine_jobs = min(budget, args.compile_jobs)
    ready = []
    order = 0
    for key in groups:
        engine = key[1] == ENGINE_TOP
        ready.append(((0 if engine else 3, -len(groups[key]), order), "verilate", key))
        order += 1
    binaries = {}
    problems = []
    data_files = []
    compiled = set()
    step_seconds = defaultdict(float)
    with concurrent.futures.ThreadPoolExecutor(max_workers=budget) as pool:
        running = {}
        used = 0
        while ready or running:
            ready.sort(key=lambda step: step[0])
            index = 0
            while index < len(ready):
                rank, what, item = ready[index]
                key = item[1] if what == "run" else item
                cores = engine_jobs if what == "compile" and key[1] == ENGINE_TOP else 1
                # a step that does not fit waits for cores, and no step of lower rank passes it
                if running and used + cores > budget:
                    break
                ready.pop(index)
                if what == "verilate":
                    future = pool.submit(verilate, key, engine_jobs, args.build_timeout)
                elif what == "compile":
                    future = pool.submit(compile_model, key, engine_jobs, args.build_timeout)
                else:
                    future = pool.submit(run_one, item[0], binaries[key], args.timeout_scale)
                running[future] = (what, item, cores)
                used += cores
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                what, item, cores = running.pop(future)
                used -= cores
                if what == "verilate":
                    key = item
                    state, seconds = future.result()
                    step_seconds[(key, "verilate")] = seconds
                    if state == "failed":
                        print(f"NOBUILD {build_name(key)}  verilation failed after {seconds:.0f} s", flush=True)
                        problems += [(test.name, "build failed") for test in groups[key]]
                    elif state == "current":
                        binaries[key] = OUT / "build" / build_name(key) / "sim"
                        print(f"BUILT   {build_name(key)}  up to date", flush=True)
                        ready += queue_runs(groups[key], key)
                    else:
                        ready.append(((1 if key[1] == ENGINE_TOP else 3, -len(groups[key]), 0), "compile", key))
                    continue
                if what == "compile":
                    key = item
                    good, seconds = future.result()
                    step_seconds[(key, "compile")] = seconds
                    print(f"{'BUILT  ' if good else 'NOBUILD'} {build_name(key)}  verilate "
                          f"{step_seconds[(key, 'verilate')]:.0f} s, compile {seconds:.0f} s", flush=True)
                    if not good:
                        problems += [(test.name, "build failed") for test in groups[key]]
                        continue
                    binaries[key] = OUT / "build" / build_name(key) / "sim"
                    ready += queue_runs(groups[key], key)
                    continue
                test, status, data, seconds = future.result()
                note = ""
                if test.name in known:
                    note = (f"  (known: {known[test.name]})" if status != "pass"
                            else "  (listed as a known failure, can be removed)")
                if test.name in SHORTER:
                    note += "  (shortened: " + " ".join(SHORTER[test.name]) + ")"
                print(f"{status.upper():7} {test.name}  {seconds:.1f} s{note}", flush=True)
                # only passing tests count, so a test that fails half way adds nothing
                if status == "pass" and data:
                    data_files.append(data)
                    compiled |= sources_read(binaries[item[1]])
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
        sys.exit(f"coverage: merge failed, see {OUT / 'merge.log'}")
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
    unreached = sorted(product - compiled)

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
        if hits == 0 and not waived:
            unhit.append(name)
    lines.append(f"tests merged: {len(data_files)}, exclusions: {len(rules) + len(cover_waived)}, "
                 f"wall time {time.monotonic() - wall_start:.0f} s")
    for test in tests:
        if test.name in SHORTER:
            lines.append(f"run shorter than in make test: {test.name} " + " ".join(SHORTER[test.name]))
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
