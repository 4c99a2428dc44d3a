#!/usr/bin/env python3
"""Lint every test build and proof harness under dv with slang, as its tests or proof read it."""

import argparse
import concurrent.futures
import importlib.util
import re
import shlex
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TIMEOUT_S = 300
MACRO_MODELS = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv" / "models" / "asap7").glob("*.sv"))


def load_coverage():
    spec = importlib.util.spec_from_file_location("dv_coverage", ROOT / "dv" / "coverage" / "coverage.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_builds(coverage):
    tests = run_tests.collect() + run_tests.parse_list(ROOT / "dv" / "tb" / "targets.list")
    tops = {}
    for test in tests:
        if test.kind != "py":
            tops.setdefault(test.filelist, set()).add(test.top)

    # The cover points join every build that holds their unit, as in the coverage run, and the
    # port monitor of a netlist joins every build that holds its unit, as in the gate-level run.
    # Both only add bound instances, so the rest of the build is the one that make test compiles.
    bound = dict(coverage.COVER_FILES)
    for monitor in sorted((ROOT / "dv" / "gate").glob("*_xmon.sv")):
        bound[str(monitor.relative_to(ROOT))] = f"rtl/{monitor.stem.removesuffix('_xmon')}.sv"

    runs = []
    for filelist in sorted(tops):
        present = coverage.listed_files(filelist)
        extra = [source for source, unit in bound.items() if unit in present]
        args = [word for top in sorted(tops[filelist]) for word in ("--top", top)]
        runs.append((f"{filelist} {' '.join(sorted(tops[filelist]))}", args + ["-f", filelist] + extra))
    return runs


def gate_builds():
    # the reset checks of the gate-level run, on the RTL in place of the netlist
    runs = []
    for filelist in sorted((ROOT / "dv" / "gate").glob("*_reset.f")):
        name = str(filelist.relative_to(ROOT))
        top = f"tb_{filelist.stem}"
        runs.append((f"{name} {top}", ["--top", top, "-f", name] + MACRO_MODELS))
    return runs


def proof_builds():
    runs = []
    for sby in sorted((ROOT / "dv" / "formal").rglob("*.sby")):
        sections = {}
        section = ""
        for line in sby.read_text().splitlines():
            line = line.strip()
            if line.startswith("["):
                section = line.strip("[]")
            elif line:
                sections.setdefault(section, []).append(line)

        # a proof names its sources by their names in its own folder, where [files] puts them
        files = {}
        for entry in sections.get("files", []):
            words = entry.split()
            files[Path(words[0]).name] = (sby.parent / words[-1]).resolve().relative_to(ROOT)

        commands = []
        for line in sections.get("script", []):
            match = re.match(r"(?:~?\w+:\s*)?read_slang\s+(.*)", line)
            if match and match.group(1) not in commands:
                commands.append(match.group(1))
        if not commands:
            runs.append((str(sby.relative_to(ROOT)), None))
        for command in commands:
            args = [str(files.get(word, word)) for word in command.split()]
            options = re.sub(r"\s*(--top \S+|\S+\.sv)", "", command)
            runs.append((f"{sby.relative_to(ROOT)} {options}", args))
    return runs


def lint(slang, number, run, scratch):
    label, args = run
    if args is None:
        return label, False, "no read_slang command in the script", set()
    depfile = Path(scratch) / f"{number}.d"
    try:
        done = subprocess.run(slang + ["--Mall", str(depfile)] + args, cwd=ROOT, capture_output=True,
                              text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return label, False, f"no result after {TIMEOUT_S} s", set()
    read = {(ROOT / name).resolve() for name in depfile.read_text().split()} if depfile.exists() else set()
    return label, done.returncode == 0, (done.stdout + done.stderr).strip(), read


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--slang", required=True, help="slang command with its options")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    slang = shlex.split(args.slang)
    runs = test_builds(load_coverage()) + gate_builds() + proof_builds()
    failed = 0
    read = set()
    with tempfile.TemporaryDirectory() as scratch, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = pool.map(lambda item: lint(slang, *item, scratch), enumerate(runs))
        for label, passed, output, files in results:
            print(f"lint {label}" + ("" if passed else "  FAILED"), flush=True)
            if output:
                print(output, flush=True)
            failed += not passed
            read |= files

    unread = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv").rglob("*.sv") if p.resolve() not in read)
    for name in unread:
        print(f"unread {name}  (no test build or proof reads it)")
    print(f"{len(runs)} slang builds, {failed} failed, {len(unread)} files under dv read by none")
    return 1 if failed or unread else 0


if __name__ == "__main__":
    sys.exit(main())
