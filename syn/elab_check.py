# ============================================================================
# elab_check.py
# Judge the Yosys elaboration log of the whole design
# ============================================================================

import re
import sys

# The clock gate holds the only intended latch. read_slang flattens the
# design, so a latch is also accepted when its source line lies in the clock
# gate file, as listed by the second selection of the Makefile.
LATCH_OWNER = "ivm_clock_gate"

PROBLEMS = (
    re.compile(r"found logic loop", re.I),
    re.compile(r"multiple conflicting drivers", re.I),
    re.compile(r"is used but has no driver", re.I),
    re.compile(r"undriven", re.I),
    re.compile(r"^ERROR", re.I),
)


def main(log_path, latch_path, gate_path):
    try:
        log = open(log_path).read().splitlines()
        latches = open(latch_path).read().split()
        gate_latches = set(open(gate_path).read().split())
    except OSError as error:
        print(f"elab: cannot read {error.filename}: the run did not finish")
        return 1

    failures = [line for line in log if any(p.search(line) for p in PROBLEMS)]
    if not any("Executing CHECK pass" in line for line in log):
        failures.append("check pass never ran")
    if not any(re.search(r"Found and reported \d+ problems", line) for line in log):
        failures.append("check summary missing")
    summary = [line for line in log if re.search(r"Found and reported \d+ problems", line)]
    failures += [line for line in summary if not re.search(r"reported 0 problems", line)]
    failures += [f"latch {name}" for name in latches
                 if not name.startswith(LATCH_OWNER + "/") and name not in gate_latches]

    for line in failures:
        print(f"elab: {line.strip()}")
    print(f"elab: {log_path}: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3]))
