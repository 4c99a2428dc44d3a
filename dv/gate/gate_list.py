#!/usr/bin/env python3
"""Write the file lists and the test list that run registered tests on a synthesized netlist."""

import argparse
import re
import shlex
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# timeouts of the RTL runs are stretched by this much for gate-level runs
TIMEOUT_SCALE = 40


def expand(path, words):
    text = re.sub(r"//[^\n]*", "", Path(path).read_text())
    for word in shlex.split(text, comments=True):
        if word == "-f":
            words.append(word)
        elif words and words[-1] == "-f":
            words.pop()
            expand(ROOT / word, words)
        else:
            words.append(word)
    return words


def gate_sources(filelist, netlist, models, monitors=()):
    kept = []
    given = {Path(model).resolve() for model in models}
    for word in expand(ROOT / filelist, []):
        # the netlist stands in for the RTL, but the packages are still read by the testbench
        if word.startswith("rtl/") and word.endswith(".sv") and not word.endswith("_pkg.sv"):
            continue
        # a macro model named by the test's own list is already among the models
        if not word.startswith("+") and (ROOT / word).resolve() in given:
            continue
        kept.append(word if word.startswith("+") else str((ROOT / word).resolve()))
    defines = [word for word in kept if word.startswith("+define+")]
    sources = [word for word in kept if not word.startswith("+")]
    packages = [word for word in sources if word.endswith("_pkg.sv")]
    testbench = [word for word in sources if not word.endswith("_pkg.sv")]
    return (defines + packages + [str(Path(netlist).resolve())] + [str(Path(m).resolve()) for m in models]
            + testbench + [str(m.resolve()) for m in monitors])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--models", nargs="+", required=True, help="cell and macro simulation models")
    parser.add_argument("--tests", nargs="+", required=True, help="registered tests to run on the netlist")
    parser.add_argument("--reset-check", required=True, help="file list of the reset check, dv/gate/<unit>_reset.f with testbench tb_<unit>_reset")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    netlist = Path(args.netlist)
    if not netlist.is_file() or netlist.stat().st_size == 0:
        sys.exit(f"no netlist at {netlist}")
    if not Path(args.reset_check).is_file():
        sys.exit(f"no reset check at {args.reset_check}")
    for model in args.models:
        if not Path(model).is_file():
            sys.exit(f"no cell model at {model}")

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    registered = {test.name: test for test in run_tests.collect()}
    # checks bound to the ports of the netlist top in every registered test, dv/gate/<top>_xmon.sv
    monitors = [path for path in [ROOT / "dv" / "gate" / f"{netlist.stem}_xmon.sv"] if path.is_file()]
    # the runner passes a listed known failure, which would hide a failure on the netlist
    known = run_tests.read_known(ROOT / "dv" / "tests" / "known_failures.list")
    # the reset check goes first, because it is far shorter than any registered test
    name = Path(args.reset_check).stem
    filelist = out / f"{name}.f"
    filelist.write_text("\n".join(gate_sources(args.reset_check, args.netlist, args.models)) + "\n")
    lines = [f"{name}  unit  {filelist}  tb_{name}  1  3600"]
    for name in args.tests:
        if name not in registered:
            sys.exit(f"no registered test {name}")
        if name in known:
            sys.exit(f"{name} is a known failure, so a failure on the netlist would pass")
        test = registered[name]
        filelist = out / f"{name}.f"
        filelist.write_text("\n".join(gate_sources(test.filelist, args.netlist, args.models, monitors)) + "\n")
        # no random start state, so the netlist runs from unknown values
        fields = [name, test.kind, str(filelist), test.top, str(test.seed),
                  str(int(test.timeout_s * TIMEOUT_SCALE))] + test.c_files + test.plusargs
        lines.append("  ".join(fields))
    (out / "tests.list").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
