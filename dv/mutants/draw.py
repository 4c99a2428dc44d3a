#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table, or print the table as reStructuredText.

A line is control when it sits in an always block with an asynchronous reset or names a
handshake, state or counter signal (see CONTROL_NAMES); every other line is data path.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
HERE = Path(__file__).resolve().parent
COLUMNS = ["id", "unit", "file", "line", "class", "old_text", "new_text", "test"]
SHARED_BLOCKS = {"mel_fifo", "mel_ram_1r1w", "mel_ram_1p", "mel_rst_sync"}
CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|state|count|ptr|busy|done|full|empty|credit|grant|req|pending|flag)\w*\b"
    r"|\b\w*_en\b")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|typedef|localparam|parameter|module|import"
    r"|function|task|end\w*|begin|else\s*$|//|`)")
SKIPPED = re.compile(r"\$\w+\s*\(|:\s*g_\w+")

# fixed operator list, tried in this order
OPERATORS = [
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)"), lambda m: "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), lambda m: "=="),
    ("and_to_or", re.compile(r"&&"), lambda m: "||"),
    ("or_to_and", re.compile(r"\|\|"), lambda m: "&&"),
    ("plus_to_minus", re.compile(r"(?<=\s)\+(?=\s)"), lambda m: "-"),
    ("minus_to_plus", re.compile(r"(?<=\s)-(?=\s)"), lambda m: "+"),
    ("lt_to_le", re.compile(r"(?<=\s)<(?=\s)"), lambda m: "<="),
    ("gt_to_ge", re.compile(r"(?<=\s)>(?=\s)"), lambda m: ">="),
    ("one_to_zero", re.compile(r"1'b1"), lambda m: "1'b0"),
    ("zero_to_one", re.compile(r"1'b0"), lambda m: "1'b1"),
    ("invert_condition", re.compile(r"\bif \((.*)\)(?= begin|$)"), lambda m: f"if (!({m.group(1)}))"),
    ("drop_term", re.compile(r"\s*&&\s*!?[\w.\[\]]+(?=\s*[);])"), lambda m: ""),
    ("off_by_one", re.compile(r"(?<![\w'.])(\d+)(?![\w'.])"), lambda m: str(int(m.group(1)) + 1)),
]


def unit_of(path):
    stem = path.stem
    if stem in SHARED_BLOCKS:
        return "mel_common"
    return "_".join(stem.split("_")[:2])


def candidate_lines(path):
    """Yield (line number, text, class) for every line that one of the operators can change."""
    in_assertions = False
    async_block = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//", 1)[0]
        if code.strip().startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if code.strip().startswith("`endif"):
                in_assertions = False
            continue
        if re.search(r"\balways_ff\b.*negedge", code):
            async_block, depth = True, 0
        elif re.search(r"\balways", code):
            async_block, depth = False, 0
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if DECLARATION.match(code) or SKIPPED.search(code) or not code.strip():
            continue
        if not any(pattern.search(code) for _, pattern, _ in OPERATORS):
            continue
        control = async_block or bool(CONTROL_NAMES.search(code))
        yield number, code.rstrip(), "control" if control else "data"
        if async_block and depth <= 0 and re.search(r"\bend\b", code):
            async_block = False


def changed_lines(path, revision):
    diff = subprocess.run(["git", "diff", "--unified=0", revision, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        numbers.update(range(int(start), int(start) + int(count or 1)))
    return numbers


def mutate(code, key):
    """Apply one operator, chosen from those that fit the line by a stable hash of key."""
    fitting = [(name, pattern, make) for name, pattern, make in OPERATORS if pattern.search(code)]
    name, pattern, make = fitting[int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(fitting)]
    old = code.strip()
    new = pattern.sub(make, old, count=1)
    return name, old, new


def random_source(seed, size=1 << 16):
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = str(seed).encode()
    while handle.tell() < size:
        block = hashlib.sha256(block).digest()
        handle.write(block)
    handle.close()
    return handle.name


def shuffled(items, seed):
    source = random_source(seed)
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                            text=True, check=True)
    Path(source).unlink()
    return [line for line in result.stdout.splitlines() if line]


def pick_test(unit, stem, tests):
    own = [t for t in tests if t.source.startswith(f"dv/unit/{unit.removeprefix('mel_')}/")]
    if unit == "mel_common":
        own = [t for t in own if stem.removeprefix("mel_") in t.name] or own
    top = [t for t in tests if t.kind == "top"]
    chosen = own or top
    return chosen[0].name if chosen else "-"


def read_table(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    files = [Path(f) for f in args.files] if args.files else sorted(
        p for p in (ROOT / "rtl").glob("mel_*.sv") if p.name != "mel_pkg.sv")

    pools = {"control": [], "data": []}
    for path in files:
        path = path.resolve()
        relative = path.relative_to(ROOT).as_posix()
        changed = changed_lines(path, args.since) if args.since else None
        for number, code, kind in candidate_lines(path):
            if changed is not None and number not in changed:
                continue
            if (relative, number) not in taken:
                pools[kind].append(f"{relative}:{number}")

    tests = run_tests.collect()
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []
    kinds = [args.kind] if args.kind else ["control", "data"]
    for kind in kinds:
        for entry in shuffled(pools[kind], f"{args.seed}:{kind}")[:args.count // len(kinds)]:
            relative, number = entry.rsplit(":", 1)
            path = ROOT / relative
            code = path.read_text().splitlines()[int(number) - 1].split("//", 1)[0]
            _, old, new = mutate(code, f"{args.seed}:{entry}")
            new_rows.append({
                "id": f"M{next_id:02d}", "unit": unit_of(path), "file": relative, "line": number,
                "class": kind, "old_text": old, "new_text": new,
                "test": pick_test(unit_of(path), path.stem, tests),
            })
            next_id += 1

    write_header = not table.exists()
    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, "a") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows added to {table}")


def print_rst(args):
    rows = read_table(Path(args.table))
    print("Every row below is a fault planted on purpose in a copy of the RTL, to show that the")
    print("named test fails when that line is wrong. None of them is a change to the design.")
    print()
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for index, row in enumerate([dict(zip(COLUMNS, COLUMNS))] + rows):
        cells = [row["id"], row["unit"], f"{row['file']}:{row['line']}", row["class"],
                 row["old_text"], row["new_text"], row["test"]]
        if index:
            cells[4:6] = [f"``{cell}``" for cell in cells[4:6]]
        else:
            cells = ["Id", "Unit", "Line", "Class", "Original", "Fault", "Test"]
        print("   * - " + cells[0])
        for cell in cells[1:]:
            print("     - " + cell)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="melonite")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row from one class instead of half from each")
    parser.add_argument("--since", metavar="REV",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--rst", action="store_true", help="print the table as reStructuredText")
    parser.add_argument("files", nargs="*", help="RTL files to draw from (default: every unit)")
    args = parser.parse_args()
    if args.rst:
        print_rst(args)
    else:
        draw(args)


if __name__ == "__main__":
    main()
