# ============================================================================
# durations.py
# Per-file CPU time of the tests from a runner times.log
# ============================================================================

import collections
import csv
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TESTS = ROOT / "dv" / "tests"


def main():
    log, out = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    files = {path.stem: path.relative_to(ROOT).as_posix() for path in TESTS.rglob("test_*.py")}
    seconds = collections.Counter()
    for number, line in enumerate(log.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 7:
            sys.exit(f"{log}:{number}: cannot parse '{line}'")
        stem = fields[2].split(".")[0]
        if stem not in files:
            sys.exit(f"{log}:{number}: no test file {stem}.py")
        seconds[files[stem]] += float(fields[4]) + float(fields[6])
    with out.open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["file", "seconds"])
        for name, total in sorted(seconds.items(), key=lambda entry: -entry[1]):
            writer.writerow([name, f"{total:.0f}"])


if __name__ == "__main__":
    main()
