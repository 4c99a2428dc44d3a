#!/usr/bin/env python3
"""Run the proofs under dv/formal and fail on any proof that fails or stays undecided.

Files named *_deep.sby hold the long runs. They are left out by default and run alone with
--deep.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
OUT = ROOT / "build" / "formal"


def task_settings(sby):
    """Mode, depth and engine of each task, from the tasks, options and engines sections."""
    tags = {}
    values = {}
    section = ""
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if not line:
            continue
        if section == "tasks":
            task, *labels = line.split()
            tags[task] = [task] + labels
        elif section in ("options", "engines"):
            label, colon, rest = line.partition(":")
            if not colon:
                label, rest = "", line
            words = rest.split()
            if section == "engines":
                values.setdefault(label.strip(), {})["engine"] = " ".join(words)
            elif len(words) == 2 and words[0] in ("mode", "depth"):
                values.setdefault(label.strip(), {})[words[0]] = words[1]
    settings = {}
    for task, labels in (tags or {"": [""]}).items():
        merged = dict(values.get("", {}))
        for label in labels:
            merged.update(values.get(label, {}))
        settings[task] = merged
    return settings


def describe(settings, task):
    merged = settings.get(task, settings.get("", {}))
    mode = merged.get("mode", "?")
    depth = merged.get("depth", "20")
    engine = merged.get("engine", "")
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded, pdr"
    if mode == "prove":
        return f"unbounded, induction depth {depth}"
    return f"{mode} depth {depth}"


def run_proof(sby, timeout_s):
    name = sby.stem
    prefix = OUT / sby.parent.name / name
    prefix.parent.mkdir(parents=True, exist_ok=True)
    log_path = OUT / sby.parent.name / f"{name}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(["sby", "-f", "--prefix", str(prefix), sby.name], cwd=sby.parent,
                                  stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=timeout_s).returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    tasks = re.findall(r"\[([^\]]+)\] DONE \((\w+), rc=(\d+)\)", text)
    settings = task_settings(sby)
    detail = []
    for task, state, _ in tasks:
        task = Path(task).name.removeprefix(name + "_")
        detail.append(f"{task} ({describe(settings, task)}) {state}")
    for step, cover in re.findall(r"Reached cover statement in step (\d+) at \S+ \S*?(c_\w+)\n", text):
        detail.append(f"{cover} step {step}")
    detail = ", ".join(detail)
    if code is None:
        return sby, "timeout", detail, seconds
    return sby, "pass" if code == 0 and tasks else "fail", detail, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=1800.0, help="limit per .sby file in seconds")
    parser.add_argument("--only", default="", help="regular expression on proof names")
    parser.add_argument("--deep", action="store_true", help="run the *_deep.sby files instead")
    args = parser.parse_args()

    proofs = sorted(p for p in (ROOT / "dv" / "formal").rglob("*.sby")
                    if p.stem.endswith("_deep") == args.deep)
    if args.only:
        proofs = [p for p in proofs if re.search(args.only, p.stem)]
    if not proofs:
        sys.exit("no proofs found")
    OUT.mkdir(parents=True, exist_ok=True)

    failed = 0
    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for sby, status, detail, seconds in pool.map(lambda p: run_proof(p, args.timeout), proofs):
            line = f"{status.upper():8} {sby.relative_to(ROOT)}  {seconds:.0f} s  ({detail})"
            lines.append(line)
            print(line, flush=True)
            failed += status != "pass"
    (OUT / "summary.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(proofs) - failed} proofs passed, {failed} failed or undecided")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
