#!/usr/bin/env python3
"""Run the tests registered in dv/**/tests.list on the simulator, in parallel."""

import argparse
import concurrent.futures
import contextlib
import hashlib
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path
from select import POLLIN, poll

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))
import sim_output  # noqa: E402
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"

# A test's limit counts the CPU time of its whole process tree, so that a loaded machine does
# not time it out, and the testbench's cycle watchdog is what catches a hang. The wall-clock
# limit behind it only ends a run that sleeps or blocks.
WALL_FACTOR = 10
POLL_S = 1.0
TICKS = os.sysconf("SC_CLK_TCK")

# sessions of the runs in flight, which an abort of the calling script ends
LIVE = set()

# Beside its simulating thread the simulator keeps a second thread busy whenever it has a core
# to spare. Each simulator run holds one core of the runner's CPU set for its time, taken from
# this pool, so that the runs of one runner share the cores evenly.
CORES = queue.SimpleQueue()
# a batch takes several cores at once, one taker at a time, so that two takers never wait on
# each other's halves
TAKING = threading.Lock()


def share_cores(jobs, from_end=False):
    """Fill the core pool for JOBS runs at once; FROM_END takes the cores in reverse order, so
    that a second runner beside the first starts on the other end of the set."""
    cores = sorted(os.sched_getaffinity(0), reverse=from_end)
    for slot in range(max(1, jobs)):
        CORES.put(cores[slot % len(cores)])


@dataclass
class Test:
    name: str
    kind: str
    filelist: str
    top: str
    seed: int
    timeout_s: float
    c_files: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    random_init: str = ""
    source: str = ""


@dataclass
class Result:
    test: Test
    status: str
    detail: str
    seconds: float
    cpu: float
    where: str = ""
    # a row of a batch, whose CPU time is the largest sample the runner took, once a second
    row: bool = False

    def times(self):
        if self.cpu is None:
            return self.where
        sampled = "row of a batch, sampled " if self.row else ""
        return (self.where + ", " if self.where else "") + f"{sampled}{self.cpu:.1f} s CPU, {self.seconds:.1f} s wall"


@dataclass
class Usage:
    code: int
    cpu: float
    wall: float
    limit: str = ""
    limit_s: float = 0.0

    def times(self):
        return f"{self.cpu:.1f} s CPU, {self.wall:.1f} s wall"

    def describe(self):
        if self.limit:
            return f"{self.limit} limit of {self.limit_s:g} s reached"
        return f"exit status {self.code}"


def parse_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        where = f"{path.relative_to(ROOT)}:{number}"
        if len(words) < 6:
            sys.exit(f"{where}: expected name kind filelist top seed timeout_s")
        name, kind, filelist, top, seed, timeout_s = words[:6]
        if kind not in ("unit", "top", "py"):
            sys.exit(f"{where}: kind must be unit, top or py, not {kind}")
        test = Test(name, kind, filelist, top, int(seed), float(timeout_s), source=str(path.relative_to(ROOT)))
        for word in words[6:]:
            if word.startswith("+"):
                test.plusargs.append(word)
            elif word.startswith("@random_init="):
                test.random_init = word.split("=", 1)[1]
            elif word.endswith(".c"):
                test.c_files.append(word)
            else:
                sys.exit(f"{where}: cannot place field {word}")
        tests.append(test)
    return tests


def collect(root=ROOT):
    tests = []
    for path in sorted((root / "dv").rglob("tests.list")):
        tests.extend(parse_list(path))
    seen = set()
    for test in tests:
        if test.name in seen:
            sys.exit(f"test {test.name} is registered twice")
        seen.add(test.name)
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


# A test that ran under coverage is recorded with its status, its CPU and wall seconds and
# its fields, and a run given that record takes the result instead of running the test again.
# The fields must match, so that a record of another definition of the test is refused.
COVERED_STATUS = ("pass", "fail", "timeout", "nobuild")


def fields_of(test):
    words = [test.kind, test.filelist, test.top, str(test.seed), *test.c_files, *test.plusargs]
    if test.random_init:
        words.append("@random_init=" + test.random_init)
    return " ".join(words)


def write_covered(path, rows):
    # written whole under another name and then renamed, so that a cut-off run leaves no record
    lines = ["# test\tstatus\tCPU s\twall s\tfields"]
    for test, status, usage in rows:
        times = [f"{usage.cpu:.1f}", f"{usage.wall:.1f}"] if usage else ["-", "-"]
        lines.append("\t".join([test.name, status, *times, fields_of(test)]))
    partial = path.with_name(path.name + ".part")
    partial.write_text("\n".join(lines) + "\n")
    partial.replace(path)


def read_covered(path):
    if not path.exists():
        sys.exit(f"{path} is missing, so the tests that ran under coverage have no result")
    rows = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        words = line.split("\t")
        if len(words) != 5 or words[1] not in COVERED_STATUS:
            sys.exit(f"{path}:{number}: expected test, status, CPU and wall seconds and fields")
        name, status, cpu, wall, fields = words
        rows[name] = (status, None if cpu == "-" else float(cpu), None if wall == "-" else float(wall),
                      fields)
    return rows


def take_covered(test, row):
    status, cpu, wall, fields = row
    if fields != fields_of(test):
        return Result(test, "fail", f"ran with other fields: {fields}", wall, cpu, "under coverage")
    detail = {"pass": "", "fail": "failed", "timeout": "timed out", "nobuild": "did not build"}[status]
    return Result(test, status, detail, wall, cpu, "under coverage")


# command templates come from the Makefile, so the tool and its options live in one place
def expand(template, test, extra="", **more):
    fields = {
        "filelist": test.filelist,
        "c_files": " ".join(test.c_files),
        "top": test.top,
        "seed": str(test.seed),
        "plusargs": " ".join(test.plusargs),
        "module": test.random_init,
        "extra": extra,
        **{name: str(value) for name, value in more.items()},
    }
    return shlex.split(template.format(**fields))


def prepare_workdir(workdir, source_root, rtl_dir=None):
    # file lists name paths from the repository root, so the work folder mirrors it with links
    workdir.mkdir(parents=True, exist_ok=True)
    for entry in source_root.iterdir():
        if entry.name in ("build", ".git") or entry.name.startswith("."):
            continue
        link = workdir / entry.name
        target = rtl_dir if (entry.name == "rtl" and rtl_dir) else entry
        if link.is_symlink() or link.is_file():
            link.unlink()
        elif link.exists():
            continue
        link.symlink_to(Path(target).resolve())


def session_usage(session):
    # user and system time of the live members, each with the time of the children it has reaped
    members = []
    ticks = 0
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat", "rb") as stat:
                fields = stat.read().rpartition(b")")[2].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            members.append(int(entry.name))
            ticks += sum(int(value) for value in fields[11:15])
    return ticks / TICKS, members


def stop_session(session):
    # a member that started its own process group is found by its session
    with contextlib.suppress(ProcessLookupError):
        os.killpg(session, signal.SIGKILL)
    for pid in session_usage(session)[1]:
        with contextlib.suppress(ProcessLookupError):
            os.kill(pid, signal.SIGKILL)


def run_command(command, workdir, log_path, cpu_limit=None, wall_limit=None):
    if wall_limit is None and cpu_limit is not None:
        wall_limit = WALL_FACTOR * cpu_limit
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=workdir, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
    LIVE.add(process.pid)
    handle = os.pidfd_open(process.pid)
    ended = poll()
    ended.register(handle, POLLIN)
    cpu = 0.0
    limit, limit_s = "", 0.0
    try:
        while True:
            left = POLL_S if wall_limit is None else start + wall_limit - time.monotonic()
            if ended.poll(max(0.0, min(POLL_S, left)) * 1000):
                break
            cpu = session_usage(process.pid)[0]
            # A child reaped while the members are read can be counted twice, so a sample past
            # the CPU limit is taken again before the run is ended.
            if cpu_limit is not None and cpu > cpu_limit:
                if ended.poll(100):
                    break
                cpu = session_usage(process.pid)[0]
                if cpu > cpu_limit:
                    limit, limit_s = "CPU", cpu_limit
                    break
            if wall_limit is not None and time.monotonic() - start >= wall_limit:
                limit, limit_s = "wall", wall_limit
                break
    finally:
        # the leader is not reaped before its group is ended, so its number cannot be reused
        stop_session(process.pid)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        os.close(handle)
        LIVE.discard(process.pid)
    result = Usage(process.returncode, max(cpu, usage.ru_utime + usage.ru_stime), time.monotonic() - start,
                   limit, limit_s)
    with open(log_path, "a") as log:
        log.write(f"# {result.describe()}, {result.times()}\n")
    return result


# the C sources of the tests, each set built once a run into a shared object
C_LIBS = {}
C_LOCK = threading.Lock()


def c_sources(test, args):
    """What a run names for its C sources: the shared object built from them once, or with no
    build template or a failed build the sources themselves, which the simulator then builds."""
    sources = " ".join(test.c_files)
    if not test.c_files or not args.c_lib:
        return sources
    with C_LOCK:
        if sources not in C_LIBS:
            lib = ROOT / "build" / "dpi" / hashlib.sha1(sources.encode()).hexdigest()[:16]
            lib.parent.mkdir(parents=True, exist_ok=True)
            # built under a name of this process and renamed, since two runners may build it at once
            part = lib.with_name(f"{lib.name}.{os.getpid()}.so")
            done = subprocess.run(shlex.split(args.c_lib.format(lib=part, c_files=sources)), cwd=ROOT,
                                  capture_output=True, text=True, stdin=subprocess.DEVNULL)
            if done.returncode == 0:
                part.replace(lib.with_suffix(".so"))
                C_LIBS[sources] = args.c_load.format(lib=lib)
            else:
                print(f"building {sources} failed, so each run builds them:\n{done.stdout}{done.stderr}", flush=True)
                C_LIBS[sources] = sources
        return C_LIBS[sources]


def run_test(test, args, workdir, rtl_dir=None):
    core = CORES.get()
    try:
        return run_test_on(test, args, workdir, rtl_dir, ["taskset", "--cpu-list", str(core)])
    finally:
        CORES.put(core)


def verdict(test, usage, text):
    if usage.limit:
        return Result(test, "timeout", usage.describe(), usage.wall, usage.cpu)
    if usage.code != 0:
        return Result(test, "fail", f"exit status {usage.code}", usage.wall, usage.cpu)
    if FAIL_MARK in text:
        return Result(test, "fail", f"log holds {FAIL_MARK}", usage.wall, usage.cpu)
    if PASS_MARK not in text:
        return Result(test, "fail", f"log lacks {PASS_MARK}", usage.wall, usage.cpu)
    return Result(test, "pass", "", usage.wall, usage.cpu)


def run_test_on(test, args, workdir, rtl_dir, pin):
    prepare_workdir(workdir, ROOT, rtl_dir)
    extra = args.random_init.format(seed=test.seed, module=test.random_init) if test.random_init else ""
    cpu_limit = test.timeout_s * args.cpu_scale

    # kind py runs a Python check of the reference model, with the file list field naming the script
    if test.kind == "py":
        command = [sys.executable, test.filelist, "--seed", str(test.seed)]
    else:
        command = pin + expand(args.sim, test, extra, status=workdir / "status.txt", c_files=c_sources(test, args))
        (workdir / "status.txt").unlink(missing_ok=True)
    log_path = workdir / "sim.log"
    usage = run_command(command, workdir, log_path, cpu_limit)
    if test.kind != "py" and sim_output.refused(workdir / "status.txt"):
        return Result(test, "nobuild", "build: refused", usage.wall, usage.cpu)
    return verdict(test, usage, log_path.read_text(errors="replace"))


def batched(test, args):
    # A bench without foreign code runs its tests as rows of one batch, which builds once for
    # the rows whose build options agree. The simulator builds every row of a bench with DPI.
    return bool(args.batch) and test.kind != "py" and not test.c_files


def take_cores(count):
    with TAKING:
        return [CORES.get() for _ in range(count)]


def scan_rows(session, rows_dir):
    """CPU seconds of each row's live processes, each with its reaped children, and their ids."""
    prefix = str(rows_dir) + "/"
    rows = {}
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat", "rb") as stat:
                fields = stat.read().rpartition(b")")[2].split()
            if int(fields[3]) != session:
                continue
            # a row's processes write to the row's own stdout
            out = os.readlink(f"/proc/{entry.name}/fd/1")
        except OSError:
            continue
        if not out.startswith(prefix):
            continue
        row = int(out[len(prefix):].split("/", 1)[0])
        cpu, pids = rows.get(row, (0.0, []))
        rows[row] = (cpu + sum(int(value) for value in fields[11:15]) / TICKS, pids + [int(entry.name)])
    return rows


def run_batch(tests, args, workdir, out_root):
    """Run TESTS, which share a file list and top and have no C sources, as the rows of one batch.
    Each row keeps its test's CPU limit and the wall-clock limit behind it: the runner counts the
    CPU time of the row's processes and ends a row past either limit, which then fails."""
    cores = take_cores(min(len(tests), max(1, args.jobs)))
    try:
        prepare_workdir(workdir, ROOT)
        lanes = []
        for test in tests:
            extra = args.random_init.format(seed=test.seed, module=test.random_init) if test.random_init else ""
            lanes.append(shlex.join(expand(args.row, test, extra)))
        (workdir / "rows.list").write_text("\n".join(lanes) + "\n")
        out = workdir / "batch"
        shutil.rmtree(out, ignore_errors=True)
        command = ["taskset", "--cpu-list", ",".join(map(str, cores))] + expand(
            args.batch, tests[0], lanes="rows.list", out="batch", jobs=len(cores))
        limits = [t.timeout_s * args.cpu_scale for t in tests]
        used = [0.0] * len(tests)
        seen = [None] * len(tests)
        last = [None] * len(tests)
        ended_by = {}
        start = now = time.monotonic()
        log_path = workdir / "batch.log"
        with open(log_path, "w") as log:
            log.write("# " + shlex.join(command) + "\n")
            log.flush()
            process = subprocess.Popen(command, cwd=workdir, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        LIVE.add(process.pid)
        handle = os.pidfd_open(process.pid)
        ended = poll()
        ended.register(handle, POLLIN)
        rows_dir = sim_output.batch_rows(out).resolve()
        try:
            while not ended.poll(POLL_S * 1000):
                now = time.monotonic()
                if now - start >= WALL_FACTOR * sum(limits):
                    break
                sample = scan_rows(process.pid, rows_dir)
                for row, (cpu, pids) in sample.items():
                    if row >= len(tests) or row in ended_by:
                        continue
                    seen[row] = seen[row] or now
                    last[row] = now
                    # a child reaped while the members are read can be counted twice, so a sample
                    # past the limit is taken again before the row is ended
                    if cpu > limits[row]:
                        time.sleep(0.1)
                        cpu, pids = scan_rows(process.pid, rows_dir).get(row, (0.0, []))
                    used[row] = max(used[row], cpu)
                    limit = ("CPU", limits[row]) if cpu > limits[row] else (
                        ("wall", WALL_FACTOR * limits[row]) if now - seen[row] >= WALL_FACTOR * limits[row] else None)
                    if limit:
                        ended_by[row] = limit
                        for pid in pids:
                            with contextlib.suppress(ProcessLookupError):
                                os.kill(pid, signal.SIGKILL)
        finally:
            stop_session(process.pid)
            _, status, usage = os.wait4(process.pid, 0)
            os.close(handle)
            LIVE.discard(process.pid)
        total = usage.ru_utime + usage.ru_stime
        wall = time.monotonic() - start
        with open(log_path, "a") as log:
            log.write(f"# exit status {os.waitstatus_to_exitcode(status)}, {total:.1f} s CPU, {wall:.1f} s wall\n")

        codes = sim_output.batch_codes(out)
        results = []
        for row, test in enumerate(tests):
            folder = out_root / test.name
            folder.mkdir(parents=True, exist_ok=True)
            text = sim_output.batch_text(out, row)
            (folder / "sim.log").write_text(f"# row {row} of {workdir / 'batch.log'}: {lanes[row]}\n" + text)
            kind, code = codes.get(row, (None, None))
            seconds = (last[row] - seen[row]) if seen[row] else 0.0
            if row in ended_by:
                usage = Usage(-9, used[row], seconds, *ended_by[row])
            elif kind == "EXIT" and code is not None:
                usage = Usage(int(code), used[row], seconds)
            elif kind is None and now - start >= WALL_FACTOR * sum(limits):
                usage = Usage(-9, used[row], seconds, "wall", WALL_FACTOR * sum(limits))
            else:
                results.append(Result(test, "fail", f"batch record: {kind or 'none'} {code or ''}".strip(),
                                      seconds, used[row], row=True))
                continue
            results.append(verdict(test, usage, text))
            results[-1].row = True
        return results
    finally:
        for core in cores:
            CORES.put(core)


def run_all(tests, args, out, on_result=None, from_end=False):
    """Run TESTS, longest first, the batched ones as one batch per bench; returns the results.
    Fills the core pool, see share_cores."""
    groups = {}
    items = []
    for test in tests:
        if batched(test, args):
            key = (test.filelist, test.top)
            if key not in groups:
                groups[key] = []
                items.append(("batch", groups[key]))
            groups[key].append(test)
        else:
            items.append(("one", test))

    def rank(item):
        what, value = item
        first = value[0] if what == "batch" else value
        return (first.kind != "top", -max(t.timeout_s for t in value) if what == "batch" else -value.timeout_s)

    # longest first, so that the last tests end together: the top-level tests by their time
    # limits, then the rest
    items.sort(key=rank)
    share_cores(args.jobs, from_end)
    results = []

    def run_item(item):
        what, value = item
        if what == "one":
            return [run_test(value, args, out / value.name)]
        name = re.sub(r"[^A-Za-z0-9]+", "_", Path(value[0].filelist).with_suffix("").as_posix())
        return run_batch(value, args, out / "_batch" / f"{name}__{value[0].top}", out)

    # A run that failed after the simulator restarted itself behind a fault of its own is run
    # once more, alone, and that run decides. The first run's outcome is printed, never counted.
    def work(item):
        results = run_item(item)
        for index, result in enumerate(results):
            log = out / result.test.name / "sim.log"
            if result.status == "pass" or not log.exists() or sim_output.RESTART_NOTE not in log.read_text(errors="replace"):
                continue
            print(f"RERUN  {result.test.name}  {result.detail} after the simulator restarted itself "
                  f"({result.times()})", flush=True)
            again = run_test(result.test, args, out / f"{result.test.name}.rerun")
            again.where = "run again" + (", " + again.where if again.where else "")
            results[index] = again
        return results

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(work, item) for item in items]
        for future in concurrent.futures.as_completed(futures):
            for result in future.result():
                results.append(result)
                if on_result:
                    on_result(result)
    return results


def select(tests, args):
    chosen = tests
    if args.unit:
        prefix = f"dv/unit/{args.unit}/"
        chosen = [t for t in chosen if t.source.startswith(prefix)]
    if args.tests:
        pattern = re.compile(args.tests)
        chosen = [t for t in chosen if pattern.search(t.name)]
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True, help="simulation command template")
    parser.add_argument("--batch", default="", help="template of a batch of rows of one bench without C sources")
    parser.add_argument("--row", default="", help="template of the options of one row of a batch")
    parser.add_argument("--c-lib", default="", help="template that builds the C sources into a shared object {lib}")
    parser.add_argument("--c-load", default="", help="template of the options that load the shared object {lib}")
    parser.add_argument("--random-init", default="", help="options for a random start state")
    parser.add_argument("--cpu-scale", type=float, default=1.0,
                        help="CPU seconds a run may use for each second of its test's limit")
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--unit", default="", help="only the tests under dv/unit/UNIT")
    parser.add_argument("--list", default="", help="run this list file instead of every tests.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default=str(ROOT / "build" / "test"))
    parser.add_argument("--known", default=str(ROOT / "dv" / "tests" / "known_failures.list"))
    parser.add_argument("--covered", default="",
                        help="record of a coverage run, whose tests are taken from it and not run")
    args = parser.parse_args()

    tests = select(parse_list((ROOT / args.list).resolve()) if args.list else collect(), args)
    known = read_known(Path(args.known))
    out = Path(args.out)
    covered = read_covered(Path(args.covered)) if args.covered else {}

    def report(result):
        name = result.test.name
        log = "" if result.where else f", log {out / name}"
        if result.status == "pass":
            note = "  (listed as a known failure, can be removed)" if name in known else ""
            print(f"PASS   {name}  {result.times()}{note}", flush=True)
        elif name in known:
            print(f"KNOWN  {name}  {result.detail} ({result.times()}): {known[name]}", flush=True)
        else:
            print(f"FAIL   {name}  {result.detail}  ({result.times()}{log})", flush=True)

    results = [take_covered(t, covered[t.name]) for t in tests if t.name in covered]
    for result in results:
        report(result)
    tests = [t for t in tests if t.name not in covered]

    results += run_all(tests, args, out, report)

    passed = sum(r.status == "pass" for r in results)
    known_failed = sum(r.status != "pass" and r.test.name in known for r in results)
    failed = len(results) - passed - known_failed
    if not results:
        print("no tests selected")
    if covered:
        print(f"{sum(bool(r.where) for r in results)} results taken from the coverage run in {args.covered}")
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
