"""What the test runner reads of the simulator's own files and messages."""

import re
from pathlib import Path

# a run whose log holds this note was restarted by the simulator after a fault of its own
RESTART_NOTE = "poppy: note: starting anew"
_RECORD = re.compile(r"(\d+) V (\S+)(?: status=(-?\d+))?")


def refused(status_file):
    """True when the status file of a run says that the design did not build."""
    path = Path(status_file)
    return path.exists() and path.read_text().startswith("refused")


def batch_rows(out):
    """The folder whose subfolders, one a row, each hold the row's stdout and stderr."""
    return Path(out) / "rows"


def batch_codes(out):
    """Row number to (kind, exit code) from the batch's records, kind "EXIT" for a finished row."""
    codes = {}
    records = Path(out) / "records.txt"
    for line in records.read_text().splitlines() if records.exists() else []:
        match = _RECORD.match(line)
        if match:
            codes[int(match.group(1))] = (match.group(2), match.group(3))
    return codes


def batch_text(out, row):
    """The output of one row of a batch."""
    folder = batch_rows(out) / str(row)
    return "".join((folder / name).read_text(errors="replace")
                   for name in ("stdout", "stderr") if (folder / name).exists())
