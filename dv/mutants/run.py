# ============================================================================
# run.py
# Apply each mutant to a copy of rtl and run its test
# ============================================================================
"""Run the deliberate test bugs of table.csv.

Every row is applied to its own copy of rtl/ and its named test is run
against the copy. A row counts as killed only when the test fails after a
successful build. A row noted as equivalent is proved so by equiv.py
instead. A survivor, a failed proof, a row whose text no longer matches, a
build error, or a row with neither a test nor an equivalence note is reported,
and the run fails unless the row carries a waiver note. The run also fails
before any row starts when more than two rows of the table are waived. Each
row's time and outcome are kept in times.csv of the work folder, and the next
run there starts the longest rows first. A row's build is removed when its
test ends; its log and its mutated copy of rtl/ stay.
"""

import argparse
import collections
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

import equiv

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
WORK = ROOT / "build" / "mutants"
TIMES = "times.csv"

# Wall-clock limit of one row's test. A row that reaches it is not killed.
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "2400"))

# Waived rows allowed in the whole table
WAIVER_CAP = 2

# Rows in parallel, and the compile jobs of each row's build
CORES = len(os.sched_getaffinity(0))
JOBS = int(os.environ.get("MUTANT_JOBS") or CORES)
BUILD_JOBS = min(CORES, max(4, CORES // JOBS))


def apply(row, rtl_copy):
    path = rtl_copy / pathlib.Path(row["file"]).relative_to("rtl")
    text = equiv.mutated_text(row, path.read_text())
    if text is None:
        return False
    path.write_text(text)
    return True


def recorded():
    """Outcome and seconds of each row in the last run on this folder."""
    if not (WORK / TIMES).exists():
        return {}
    return {entry["id"]: entry for entry in csv.DictReader((WORK / TIMES).open())}


def order(rows, times):
    # Longest rows first, so that a long row never starts last. Without
    # recorded times the proofs over a whole top start first, and then one
    # row of each test before the second of any, so that rows that build the
    # same model seldom run at once and the later ones find it in ccache.
    if times:
        return sorted(rows, key=lambda row: -float(times.get(row["id"], {}).get("seconds", "inf")))
    seen = collections.Counter()
    rank = {}
    for row in rows:
        rank[row["id"]] = seen[row["test"]]
        seen[row["test"]] += 1
    return sorted(rows, key=lambda row: (not (row["note"].startswith("equivalent")
                                              and ".f " in row["note"] + " "),
                                         rank[row["id"]]))


def run_row(row):
    if row["note"].startswith("equivalent"):
        return equiv.prove(row, WORK / row["id"])
    if not row["test"]:
        return "no test"
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        return "line gone"
    # cocotb stops a test module at its first failing test, as pytest -x does
    # for the cases, because one failure already kills the row
    env = dict(os.environ, IVM_RTL_DIR=str(rtl_copy), IVM_BUILD_DIR=str(work / "build"),
               IVM_BUILD_JOBS=os.environ.get("IVM_BUILD_JOBS", str(BUILD_JOBS)),
               COCOTB_MAX_FAILURES="1")
    log = work / "test.log"
    # The test runs in its own process group, so that a time-out also ends
    # the simulator that it started. The row's build is removed when the
    # test ends (its log and mutated copy stay), so that the whole table
    # never holds more than one build per job on the disk.
    try:
        with log.open("w") as handle:
            process = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-x", row["test"]],
                                       cwd=ROOT, env=env, stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                returncode = process.wait(timeout=TIMEOUT)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "time-out"
    finally:
        shutil.rmtree(work / "build", ignore_errors=True)
    text = log.read_text()
    if "%Error" in text and "Exiting due to" in text:
        return "build error"
    # pytest returns 1 only when a collected test failed. Any other nonzero
    # code (no test collected, usage or internal error) is not a kill.
    if returncode == 0:
        return "survived"
    return "killed" if returncode == 1 else f"pytest exit {returncode}"


def timed(row):
    started = time.monotonic()
    try:
        outcome = run_row(row)
    except Exception as error:  # a crash of the runner is never a kill
        outcome = f"error {type(error).__name__}"
    return outcome, time.monotonic() - started


def main():
    global WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true", help="only the rows marked for CI")
    parser.add_argument("--work", type=pathlib.Path, default=WORK,
                        help="folder of the row copies and builds")
    parser.add_argument("ids", nargs="*", help="row ids, all rows when none are given")
    args = parser.parse_args()
    WORK = args.work.resolve()

    rows = list(csv.DictReader(TABLE.open()))
    waivers = [row["id"] for row in rows if row["note"].strip().lower().startswith("waived")]
    if len(waivers) > WAIVER_CAP:
        print(f"mutants: {len(waivers)} rows waived ({' '.join(waivers)}), "
              f"at most {WAIVER_CAP} allowed")
        return 1

    if args.ci:
        rows = [row for row in rows if row.get("ci") == "yes"]
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no such row: {' '.join(sorted(unknown, key=int))}")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no row selected")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    times = recorded()
    counts = collections.Counter()
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futures = {pool.submit(timed, row): row for row in order(rows, times)}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, seconds = future.result()
            waived = row["note"].startswith("waived")
            if outcome in ("killed", "equivalent", "survived"):
                counts["waived" if outcome == "survived" and waived else outcome] += 1
            else:
                counts["failed"] += 1
            print(f"mutant {row['id']:>3} {row['unit']:<16} {outcome:<12} {seconds:6.0f} s "
                  f"{row['test']}", flush=True)
            times[row["id"]] = {"id": row["id"], "seconds": f"{seconds:.0f}",
                                   "outcome": outcome}
            with (WORK / TIMES).open("w", newline="") as handle:
                writer = csv.DictWriter(handle, fieldnames=["id", "seconds", "outcome"])
                writer.writeheader()
                writer.writerows(sorted(times.values(), key=lambda entry: int(entry["id"])))
    minutes = (time.monotonic() - started) / 60
    failures = counts["survived"] + counts["failed"]
    print(f"mutants: {len(rows) - failures} of {len(rows)} killed, proved equivalent or waived "
          f"in {minutes:.1f} minutes with {JOBS} jobs")
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, {counts['failed']} "
          f"other (time-out, not proved, build error, line gone, no test or pytest exit)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
