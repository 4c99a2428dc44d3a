#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of rtl/ and run the test that must catch it.

A row listed in equivalent.tsv counts as equivalent only when its eqy proof passes on this run.
"""

import argparse
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
HERE = Path(__file__).resolve().parent
MAX_WAIVERS = 2
MAX_SHIFT = 40


def read_words(path):
    if not path.exists():
        return []
    return [line.split("#", 1)[0].strip() for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()]


def read_waivers(path):
    waivers = {}
    for line in read_words(path):
        mutant, _, reason = line.partition("\t")
        if not reason.strip():
            sys.exit(f"{path}: waiver of {mutant} gives no reason")
        waivers[mutant.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_table(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_equivalent(path):
    proofs = {}
    for line in read_words(path):
        fields = [f.strip() for f in line.split("\t")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{path}: expected id, reason and eqy script: {line}")
        script = HERE / fields[2]
        if not script.exists():
            sys.exit(f"{path}: {fields[0]} names a missing script {fields[2]}")
        proofs[fields[0]] = script
    return proofs


# The script reads the original sources from gold/ and the mutated copy from gate/.
# Only the PASS mark counts, since the checker also exits 0 on an undecided proof. The
# proof's limit stays on wall time, as for the formal runner, because its solvers run in
# parallel.
def run_proof(script, workdir, timeout_s):
    folder = workdir / "eqy"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(ROOT / "rtl")
    (folder / "gate").symlink_to((workdir / "rtl").resolve())
    usage = run_tests.run_command(["eqy", "-f", "-j", "2", "-d", "proof", str(script)], folder,
                                  folder / "eqy.log", wall_limit=timeout_s)
    marks = {name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
             if (folder / "proof" / name).exists()}
    # the proof's own folder holds up to a hundred megabytes, and its log is kept beside it
    shutil.rmtree(folder / "proof", ignore_errors=True)
    return usage.code == 0 and not usage.limit and marks == {"PASS"}


# Edits above a drawn line move it. The row keeps its recorded number, and the nearest
# line within MAX_SHIFT that still holds the old text is taken, so a line that is gone
# or that two candidates match equally well stops the run.
def find_line(row, lines):
    number = int(row["line"])
    found = [n for n in range(max(1, number - MAX_SHIFT), min(len(lines), number + MAX_SHIFT) + 1)
             if row["old_text"] in lines[n - 1]]
    if not found:
        sys.exit(f"{row['id']}: no line near {row['file']}:{number} holds: {row['old_text']}")
    found.sort(key=lambda n: abs(n - number))
    if len(found) > 1 and abs(found[0] - number) == abs(found[1] - number):
        sys.exit(f"{row['id']}: lines {found[0]} and {found[1]} of {row['file']} both hold the old text")
    if found[0] != number:
        print(f"{row['id']}: {row['file']}:{number} has moved to line {found[0]}")
    return found[0]


def make_copy(row, out):
    workdir = out / row["id"]
    copy = workdir / "rtl"
    if copy.is_symlink():
        copy.unlink()
    elif copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().split("\n")
    number = find_line(row, lines)
    lines[number - 1] = lines[number - 1].replace(row["old_text"], row["new_text"], 1)
    target.write_text("\n".join(lines))
    return workdir


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--batch", default="")
    parser.add_argument("--row", default="")
    parser.add_argument("--c-lib", default="")
    parser.add_argument("--c-load", default="")
    parser.add_argument("--random-init", default="")
    parser.add_argument("--cpu-scale", type=float, default=1.0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--planted", default=str(HERE / "planted.tsv"))
    parser.add_argument("--enabled", default=str(HERE / "enabled_units"))
    parser.add_argument("--waivers", default=str(HERE / "waivers.tsv"))
    parser.add_argument("--equivalent", default=str(HERE / "equivalent.tsv"))
    parser.add_argument("--proof-timeout", type=float, default=900.0)
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    enabled = set(read_words(Path(args.enabled)))
    waivers = read_waivers(Path(args.waivers))
    proofs = read_equivalent(Path(args.equivalent))
    both = sorted(set(waivers) & set(proofs))
    if both:
        print("rows both waived and listed as equivalent: " + " ".join(both))
        return 1
    # the rows planted by hand are kept apart from the drawn ones, and run the same way
    table = Path(args.table)
    rows = read_table(table) + read_table(Path(args.planted))
    ids = [r["id"] for r in rows]
    twice = sorted({i for i in ids if ids.count(i) > 1})
    if twice:
        print("mutant ids listed twice: " + " ".join(twice))
        return 1
    rows = [r for r in rows if r["unit"] in enabled]
    if not rows:
        print(f"no mutants of an enabled unit in {table}")
        return 1

    tests = {t.name: t for t in run_tests.collect()}
    missing = sorted({r["test"] for r in rows if r["test"] not in tests})
    if missing:
        print("mutant table names unregistered tests: " + " ".join(missing))
        return 1

    # each named test must pass on the unchanged RTL, or its kills mean nothing; they run as
    # make test runs them, one batch for the tests of a bench without C sources. Beside make
    # test in CI, the simulator runs here start from the other end of the cores.
    out = Path(args.out)
    names = sorted({r["test"] for r in rows})
    baseline = {r.test.name: r for r in run_tests.run_all([tests[n] for n in names], args, out / "baseline",
                                                          from_end=True)}
    broken = [n for n in names if baseline[n].status != "pass"]
    if broken:
        print("tests that fail without a mutant: " + " ".join(broken))
        return 1

    # each mutant is a build of its own, which its one test runs
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def run_one(row):
            workdir = make_copy(row, out)
            result = run_tests.run_test(tests[row["test"]], args, workdir)
            proved = None
            if row["id"] in proofs:
                proved = run_proof(proofs[row["id"]], workdir, args.proof_timeout)
            return row, result, proved

        results = list(pool.map(run_one, rows))

    words = {"fail": "killed", "pass": "survived", "nobuild": "no-build", "timeout": "timeout"}
    counts = {}
    unwaived = 0
    for row, result, proved in results:
        outcome = words[result.status]
        if proved is not None and outcome == "killed":
            outcome = "contradicted"
        elif proved is not None and outcome == "survived":
            outcome = "equivalent" if proved else "unproved"
        counts[outcome] = counts.get(outcome, 0) + 1
        note = ""
        if outcome not in ("killed", "equivalent"):
            if row["id"] in waivers:
                note = f"  waived: {waivers[row['id']]}"
            else:
                unwaived += 1
        print(f"{row['id']:5} {outcome:12} {row['file']}:{row['line']}  {row['test']}{note}")
    kinds = ("killed", "equivalent", "survived", "unproved", "contradicted", "no-build", "timeout")
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in kinds)
    print(f"mutants: {summary}, {unwaived} not waived")
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
