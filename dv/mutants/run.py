#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of rtl/ and run the test that must catch it."""

import argparse
import concurrent.futures
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
HERE = Path(__file__).resolve().parent
MAX_WAIVERS = 2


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
    number = int(row["line"])
    if row["old_text"] not in lines[number - 1]:
        sys.exit(f"{row['id']}: {row['file']}:{number} does not hold: {row['old_text']}")
    lines[number - 1] = lines[number - 1].replace(row["old_text"], row["new_text"], 1)
    target.write_text("\n".join(lines))
    return workdir


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--random-init", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--enabled", default=str(HERE / "enabled_units"))
    parser.add_argument("--waivers", default=str(HERE / "waivers.tsv"))
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    enabled = set(read_words(Path(args.enabled)))
    waivers = read_waivers(Path(args.waivers))
    table = Path(args.table)
    rows = []
    if table.exists():
        lines = table.read_text().splitlines()
        columns = lines[0].split("\t")
        rows = [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]
        rows = [r for r in rows if r["unit"] in enabled]
    if not rows:
        print(f"no mutants of an enabled unit in {table}")
        return 1

    tests = {t.name: t for t in run_tests.collect()}
    missing = sorted({r["test"] for r in rows if r["test"] not in tests})
    if missing:
        print("mutant table names unregistered tests: " + " ".join(missing))
        return 1

    # each named test must pass on the unchanged RTL, or its kills mean nothing
    out = Path(args.out)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        names = sorted({r["test"] for r in rows})
        baseline = dict(zip(names, pool.map(
            lambda n: run_tests.run_test(tests[n], args, out / "baseline" / n), names)))
        broken = [n for n, r in baseline.items() if r.status != "pass"]
        if broken:
            print("tests that fail without a mutant: " + " ".join(broken))
            return 1

        def run_one(row):
            workdir = make_copy(row, out)
            return row, run_tests.run_test(tests[row["test"]], args, workdir)

        results = list(pool.map(run_one, rows))

    words = {"fail": "killed", "pass": "survived", "nobuild": "no-build", "timeout": "timeout"}
    counts = {}
    unwaived = 0
    for row, result in results:
        outcome = words[result.status]
        counts[outcome] = counts.get(outcome, 0) + 1
        note = ""
        if outcome != "killed":
            if row["id"] in waivers:
                note = f"  waived: {waivers[row['id']]}"
            else:
                unwaived += 1
        print(f"{row['id']:5} {outcome:9} {row['file']}:{row['line']}  {row['test']}{note}")
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in ("killed", "survived", "no-build", "timeout"))
    print(f"mutants: {summary}, {unwaived} not waived")
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
