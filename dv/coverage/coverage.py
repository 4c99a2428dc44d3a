#!/usr/bin/env python3
"""Line and branch coverage of the product RTL over the registered unit and top tests."""

import argparse
import concurrent.futures
import contextlib
import os
import re
import resource
import shlex
import shutil
import signal
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

OUT = ROOT / "build" / "coverage"
RUNTIME = OUT / "runtime"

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

# cover points, each bound into every build that holds its unit
COVER_FILES = {"dv/coverage/mel_cover_cq.sv": "rtl/mel_csr_cq.sv",
               "dv/coverage/mel_cover_prof.sv": "rtl/mel_prof.sv",
               "dv/coverage/mel_cover_sched.sv": "rtl/mel_sched.sv",
               "dv/coverage/mel_cover_ctx.sv": "rtl/mel_ctx.sv",
               "dv/coverage/mel_cover_norm.sv": "rtl/mel_norm_fp8.sv"}

# Every build that holds the array verilates its cells and adder trees once as hierarchical
# blocks. The liveness pass is left out, because on the inlined testbench tasks it took four
# fifths of a 300 s verilation, and loops of more than four passes stay loops, which halves
# the C++.
HIERARCHY = ["dv/coverage/hierarchy.vlt", "--hierarchical", "-fno-life", "-fno-life-post",
             "--unroll-count", "4"]
HIER_BLOCKS = ["mel_array_cell", "mel_array_tree"]
FP_TOP = "tb_fp"
ARRAY_TOP = "tb_array"

# The tests of these unit builds ran 1.8 to 17 times faster on a model compiled with -O1,
# which more than repays the longer compile. The other builds run short tests, or gain about
# what the compile costs (tb_fmap), or took eight times as long to compile (tb_ctx).
OPTIMIZED_TOPS = {"tb_array", "tb_fp", "tb_sbuf", "tb_sched"}

# only the product is counted, so the testbench sources carry no points
TESTBENCH_VLT = """`verilator_config
coverage_off -file "dv/*"
coverage_off -file "{root}/dv/*"
"""

# The record of the tests whose run here is the check that make test makes, which make test
# then takes instead of running them (run_tests.py --covered). A test that make test starts
# from a random state runs here from zero, so it is left out and make test runs it.
RECORD = "tests.tsv"

KEY_SPLIT = "\x01"
VALUE_SPLIT = "\x02"


def build_key(test):
    return (test.filelist, test.top, tuple(test.c_files))


def build_name(key):
    filelist, top, c_files = key
    stem = re.sub(r"[^A-Za-z0-9]+", "_", Path(filelist).with_suffix("").as_posix()).strip("_")
    return f"{stem}__{top}" + ("__dpi" if c_files else "")


def run(command, cwd, log_path, cpu_limit=None, wall_limit=None):
    # each step runs in its own session, which a limit or an abort of this script ends
    return run_tests.run_command(command, cwd, log_path, cpu_limit, wall_limit)


def abort(number, _frame):
    for session in list(run_tests.LIVE):
        run_tests.stop_session(session)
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


def build_commands(key, jobs):
    filelist, top, c_files = key
    mdir = OUT / "build" / build_name(key)
    present = listed_files(filelist)
    extra = ["dv/verilator.vlt", str(mdir / "testbench.vlt")]
    # the FP primitives are counted in the fp unit build, and the array cells and trees in the array unit build
    if top != FP_TOP:
        extra.append("dv/coverage/datapath.vlt")
    hierarchical = "rtl/mel_array_cell.sv" in present
    if hierarchical:
        extra += HIERARCHY + ([] if top == ARRAY_TOP else ["dv/coverage/array.vlt"])
    else:
        extra.append("-O1")
    extra += [cover for cover, unit in COVER_FILES.items() if unit in present]
    prefix = "V" + top
    verilate_command = shlex.split(VERILATE.format(top=top, prefix=prefix, mdir=mdir, filelist=filelist,
                                                   extra=" ".join(extra), c_files=" ".join(c_files)))
    # The array cells and trees run every cycle in 272 instances, so their small libraries
    # are optimized. The rest of the model compiles without optimization outside OPTIMIZED_TOPS.
    fast = "-O1" if top in OPTIMIZED_TOPS else "-O0"
    steps = []
    if hierarchical:
        libraries = " ".join(f"V{block}/lib{block}.a" for block in HIER_BLOCKS)
        steps.append(dict(makefile=f"{prefix}_hier.mk", fast="-O2", targets=libraries))
        steps.append(dict(makefile=f"{prefix}_hier.mk", fast=fast, targets="hier_build"))
    else:
        # one file on one core, which saves the two precompiled headers
        steps.append(dict(makefile=f"{prefix}.mk", fast=fast, targets="VM_PARALLEL_BUILDS=0"))
    compile_commands = [shlex.split(COMPILE.format(mdir=mdir, jobs=jobs if hierarchical else 1, **step))
                        for step in steps]
    # the record leaves out the job count, which does not change the binary
    record = "# " + " && ".join([shlex.join(verilate_command)] +
                                [COMPILE.format(mdir=mdir, jobs="N", **step) for step in steps])
    return mdir, verilate_command, compile_commands, record


def steps_times(usage):
    return f"{usage.cpu:.0f} s CPU in {usage.wall:.0f} s"


def steps_cpu():
    used = resource.getrusage(resource.RUSAGE_CHILDREN)
    return used.ru_utime + used.ru_stime


def build(key, jobs, timeout_s):
    mdir, verilate_command, compile_commands, record = build_commands(key, jobs)
    mdir.mkdir(parents=True, exist_ok=True)
    (mdir / "testbench.vlt").write_text(TESTBENCH_VLT.format(root=ROOT))
    if up_to_date(mdir, record):
        return True, "up to date"
    (mdir / "sim").unlink(missing_ok=True)
    usage = run(verilate_command, ROOT, mdir / "verilate.log", timeout_s)
    if usage.code != 0 or usage.limit:
        return False, f"verilation failed, {usage.describe()}, {steps_times(usage)}"
    note = f"verilate {steps_times(usage)}, compile"

    # Every build of a run gives the run-time library the same flags, so its objects are
    # compiled once and linked into the later builds, touched to look newer than the makefile.
    for shared in RUNTIME.glob("*.o"):
        (mdir / shared.name).unlink(missing_ok=True)
        os.link(shared, mdir / shared.name)
        os.utime(mdir / shared.name)
    for number, command in enumerate(compile_commands):
        usage = run(command, ROOT, mdir / f"compile{number}.log", timeout_s)
        note += f" {steps_times(usage)}"
        if usage.code != 0 or usage.limit:
            return False, f"{note} failed, {usage.describe()}"

    for made in mdir.glob("verilated*.o"):
        with contextlib.suppress(FileExistsError):
            os.link(made, RUNTIME / made.name)

    # Only the binary, the logs and the list of sources read are kept. The C++, objects and
    # precompiled headers take up to a gigabyte a build.
    for path in mdir.iterdir():
        if path.is_dir():
            shutil.rmtree(path)
        elif path.name != "sim" and not path.name.endswith((".log", "__verFiles.dat")):
            path.unlink()
    if not (mdir / "sim").exists():
        return False, note + " without a binary"
    # the first line names every step, so that a later run can reuse the binary
    (mdir / "build.log").write_text(record + "\n")
    return True, note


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


def passed_before(command, log_path, data, binary):
    # the log of the last run starts with its command, and its data must be newer than the binary
    if not log_path.exists() or not data.exists() or data.stat().st_mtime < binary.stat().st_mtime:
        return False
    text = log_path.read_text(errors="replace")
    return (text.partition("\n")[0] == "# " + shlex.join(command)
            and run_tests.PASS_MARK in text and run_tests.FAIL_MARK not in text)


def run_one(test, binary, scale, resume):
    workdir = OUT / "run" / test.name
    run_tests.prepare_workdir(workdir, ROOT)
    data = workdir / "coverage.dat"
    # every run starts from zero, see RANDOM_INIT
    command = shlex.split(RUN.format(binary=binary, seed=test.seed, data=data,
                                     random_init=RANDOM_INIT if test.random_init else "",
                                     plusargs=" ".join(test.plusargs)))
    log_path = workdir / "sim.log"
    if resume and passed_before(command, log_path, data, binary):
        return test, "pass", data, None, True
    if data.exists():
        data.unlink()
    usage = run(command, workdir, log_path, test.timeout_s * scale)
    text = log_path.read_text(errors="replace")
    if usage.limit:
        status = "timeout"
    elif usage.code != 0 or run_tests.FAIL_MARK in text or run_tests.PASS_MARK not in text:
        status = "fail"
    else:
        status = "pass"
    return test, status, data if data.exists() else None, usage, False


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
        match = re.fullmatch(r"(rtl/[^:]+\.sv):(?:(\d+)(?:-(\d+))?|(\w+))", where)
        if not match:
            sys.exit(f"{path.relative_to(ROOT)}:{number}: expected rtl/FILE.sv:LINE[-LINE], "
                     "rtl/FILE.sv:FUNCTION or cover:NAME, then a reason")
        source, first, last, function = match.groups()
        if function:
            # a function is excluded from its header to its endfunction, wherever it has moved
            text = (ROOT / source).read_text().splitlines()
            heads = [n for n, line in enumerate(text, 1) if re.search(rf"\bfunction\b.*\b{function}\s*\(", line)]
            if len(heads) != 1:
                sys.exit(f"{path.relative_to(ROOT)}:{number}: {source} declares {function} {len(heads)} times")
            first = heads[0]
            last = next(n for n in range(first, len(text) + 1) if re.search(r"\bendfunction\b", text[n - 1]))
        rules.append((source, int(first), int(last or first)))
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
    global OUT, RUNTIME
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--min", type=float, default=90.0, help="required line and branch figure")
    parser.add_argument("--timeout-scale", type=float, default=3.0,
                        help="factor on each test's CPU time limit, for the slower coverage build")
    parser.add_argument("--build-timeout", type=float, default=3600.0,
                        help="CPU time limit of each verilation and compile step")
    parser.add_argument("--compile-jobs", type=int, default=4,
                        help="compile jobs of each build that holds the array")
    parser.add_argument("--out", default="build/coverage", help="output folder")
    parser.add_argument("--kinds", default="unit,top", help="test kinds to include")
    parser.add_argument("--top-tests", default="",
                        help="regular expression on the names of the top-level tests, for a shorter run")
    parser.add_argument("--wiring", nargs="*", default=[],
                        help="product files of instances and wiring only, which no build of the run need hold")
    parser.add_argument("--resume", action="store_true",
                        help="keep the data of tests that passed in an earlier run with the same binary and command")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, abort)
    signal.signal(signal.SIGINT, abort)
    OUT = (ROOT / args.out).resolve()
    RUNTIME = OUT / "runtime"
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
    shutil.rmtree(RUNTIME, ignore_errors=True)
    RUNTIME.mkdir(parents=True)
    record = OUT / RECORD
    record.unlink(missing_ok=True)
    outcomes = {}

    # a build whose file list holds no product source adds nothing to the figures
    groups = defaultdict(list)
    for test in tests:
        if any(source.startswith("rtl/") for source in listed_files(test.filelist)):
            groups[build_key(test)].append(test)

    # Longest first, so that the last steps end together. The tests of a finished build go
    # ahead of the builds still waiting, and the builds are taken by the time limits of their
    # tests, the array builds first.
    def build_rank(key):
        return (0, -("rtl/mel_array_cell.sv" in listed_files(key[0])), -sum(t.timeout_s for t in groups[key]))

    ready = [(build_rank(key), "build", key) for key in groups]
    compile_jobs = min(max(1, args.jobs), args.compile_jobs)
    binaries = {}
    problems = []
    data_files = []
    compiled = set()
    reused_count = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        running = {}
        while ready or running:
            ready.sort(key=lambda step: step[0])
            while ready and len(running) < max(1, args.jobs):
                _, what, item = ready.pop(0)
                if what == "build":
                    future = pool.submit(build, item, compile_jobs, args.build_timeout)
                else:
                    future = pool.submit(run_one, item[0], binaries[item[1]], args.timeout_scale, args.resume)
                running[future] = (what, item)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                what, item = running.pop(future)
                if what == "build":
                    good, note = future.result()
                    print(f"{'BUILT  ' if good else 'NOBUILD'} {build_name(item)}  {note}", flush=True)
                    if not good:
                        problems += [(test.name, "build failed") for test in groups[item]]
                        outcomes.update((test.name, (test, "nobuild", None)) for test in groups[item])
                        continue
                    binaries[item] = OUT / "build" / build_name(item) / "sim"
                    ready += [((-1, -test.timeout_s), "run", (test, item)) for test in groups[item]]
                    continue
                test, status, data, usage, reused = future.result()
                outcomes[test.name] = (test, status, usage)
                note = "  (passed in an earlier run)" if reused else ""
                if usage and usage.limit:
                    note += f"  ({usage.describe()})"
                if test.name in known:
                    note += (f"  (known: {known[test.name]})" if status != "pass"
                            else "  (listed as a known failure, can be removed)")
                times = f"  {usage.times()}" if usage else ""
                print(f"{status.upper():7} {test.name}{times}{note}", flush=True)
                # only passing tests count, so a test that fails half way adds nothing
                if status == "pass" and data:
                    data_files.append(data)
                    reused_count += reused
                    compiled |= sources_read(binaries[item[1]])
                elif status == "pass":
                    problems.append((test.name, "wrote no coverage data"))
                elif test.name not in known:
                    problems.append((test.name, status))

    run_tests.write_covered(record, [outcomes[test.name] for test in tests
                                     if test.name in outcomes and not test.random_init])

    if not data_files:
        sys.exit("coverage: no passing test produced coverage data")

    merged = OUT / "merged.dat"
    if merged.exists():
        merged.unlink()
    usage = run(shlex.split(MERGE.format(merged=merged, inputs=" ".join(str(p) for p in sorted(data_files)))),
                ROOT, OUT / "merge.log", wall_limit=600)
    if usage.code != 0 or not merged.exists():
        sys.exit(f"coverage: merge failed, see {OUT / 'merge.log'}")
    run(shlex.split(ANNOTATE.format(folder=OUT / "annotate", merged=merged)), ROOT,
        OUT / "annotate.log", wall_limit=600)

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

    # A file of instances and wiring has no line or branch point, so it may stay out of every
    # build. One that gains a process, a loop or a conditional must be built again.
    wiring = set()
    not_wiring = []
    for source in args.wiring:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", (ROOT / source).read_text(), flags=re.S)
        found = re.search(r"\b(always\w*|initial|final|if|case\w*|for|while|function|task)\b|\?", text)
        if found:
            not_wiring.append(f"coverage: {source} holds '{found.group(0)}', so a build must hold it")
        else:
            wiring.add(source)
    unreached = sorted(product - compiled - wiring)

    lines = [f"{'file':32} {'lines':>15} {'branches':>15}"]
    for source, line_pair, branch_pair in rows:
        lines.append(f"{source:32} {line_pair[0]:5}/{line_pair[1]:<5} {percent(*line_pair):5.1f}%"
                     f" {branch_pair[0]:5}/{branch_pair[1]:<5} {percent(*branch_pair):5.1f}%")
    lines.append(f"{'total':32} {total['line'][0]:5}/{total['line'][1]:<5} {percent(*total['line']):5.1f}%"
                 f" {total['branch'][0]:5}/{total['branch'][1]:<5} {percent(*total['branch']):5.1f}%")
    if unreached:
        lines.append("not built by any passing test: " + " ".join(unreached))
    if wiring - compiled:
        lines.append("wiring only, not built: " + " ".join(sorted(wiring - compiled)))

    unhit = []
    lines.append("cover points:")
    for name in declared_covers():
        hits = covers.get(name, 0)
        waived = name in cover_waived
        lines.append(f"  {name:36} {hits:8}" + ("  (excluded)" if waived else ""))
        if hits == 0 and not waived:
            unhit.append(name)
    lines.append(f"tests merged: {len(data_files)}, exclusions: {len(rules) + len(cover_waived)}, "
                 f"wall time {time.monotonic() - wall_start:.0f} s, CPU time of the steps {steps_cpu():.0f} s")
    if reused_count:
        lines.append(f"tests that passed in an earlier run and were not run again: {reused_count}")
    report = "\n".join(lines)
    (OUT / "summary.txt").write_text(report + "\n")
    (OUT / "missed.txt").write_text("\n".join(missed) + "\n")
    print(report)

    status = 0
    for name, problem in sorted(problems):
        print(f"coverage: test {name} {problem}")
        status = 1
    for problem in not_wiring:
        print(problem)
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
