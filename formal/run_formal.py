#!/usr/bin/env python3
# ============================================================================
# run_formal.py
# Run the SymbiYosys tasks and judge their results
# ============================================================================

import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent

# File, task and what a pass means
TASKS = [
    ("ivm_job_seq.sby", "prove_inline", "proof"),
    ("ivm_job_seq.sby", "prove_weights", "proof"),
    ("ivm_job_seq.sby", "prove_late", "proof"),
    ("ivm_fifo.sby", "prove", "proof"),
    ("ivm_bank_swap.sby", "prove_store", "proof"),
    ("ivm_bank_swap.sby", "prove_loader", "proof"),
    ("ivm_bank_swap.sby", "bmc_store", "bounded"),
    ("ivm_axil_cdc.sby", "bmc_fields", "bounded"),
    ("ivm_power_mgr.sby", "prove", "proof"),
    ("ivm_regs.sby", "prove_inline", "proof"),
    ("ivm_regs.sby", "prove_weights", "proof"),
    ("ivm_axil_cdc.sby", "prove_access", "proof"),
    ("ivm_axil_cdc.sby", "prove_answer", "proof"),
    ("ivm_job_seq.sby", "cover_inline", "cover"),
    ("ivm_job_seq.sby", "cover_weights", "cover"),
    ("ivm_fifo.sby", "cover", "cover"),
    ("ivm_bank_swap.sby", "cover_store", "cover"),
    ("ivm_bank_swap.sby", "cover_loader", "cover"),
    ("ivm_regs.sby", "cover_inline", "cover"),
    ("ivm_regs.sby", "cover_weights", "cover"),
    ("ivm_regs.sby", "cover_queue", "cover"),
    ("ivm_regs.sby", "cover_limits", "cover"),
    ("ivm_power_mgr.sby", "cover", "cover"),
    ("ivm_power_mgr.sby", "cover_limits", "cover"),
    ("ivm_axil_cdc.sby", "cover", "cover"),
]
PARALLEL = 2


def run_task(build, sby, task):
    name = f"{pathlib.Path(sby).stem}_{task}"
    workdir = build / name
    start = time.monotonic()
    with open(build / f"{name}.log", "w") as log:
        result = subprocess.run(["sby", "-f", "-d", str(workdir), sby, task], cwd=HERE,
                                stdout=log, stderr=subprocess.STDOUT)
    return name, result.returncode, time.monotonic() - start


def judge(build, name, kind, returncode, seconds):
    """Return the verdict and a detail string for one task."""
    text = (build / f"{name}.log").read_text(errors="replace")
    status_file = build / name / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    detail = ""
    if kind == "proof":
        config = (build / name / "config.sby").read_text() if (build / name).exists() else ""
        depths = re.findall(r"^depth (\d+)", config, re.M)
        depth = depths[-1] if depths else None
        frames = [int(x) for x in re.findall(r"engine_\d+: +(\d+) : ", text)]
        steps = [int(x) for x in re.findall(r"Checking assertions in step (\d+)", text)]
        if "Property proved" in text:
            detail = f"pdr, converged by frame {max(frames) if frames else 0}"
        elif "Temporal induction successful" in text and depth:
            detail = f"k-induction, depth {depth}"
        elif frames:
            detail = f"pdr, reached frame {max(frames)}"
        elif "Temporal induction failed" in text and depth:
            detail = (f"k-induction does not close at depth {depth}, "
                      f"no failure in the first {max(steps) + 1 if steps else 0} steps")
        else:
            detail = f"k-induction, base case reached step {max(steps) if steps else 0}"
    elif kind == "bounded":
        steps = [int(x) for x in re.findall(r"Checking assertions in step (\d+)", text)]
        detail = f"bmc, {max(steps) + 1 if steps else 0} steps"
    else:
        reached = len(re.findall(r"Reached cover statement", text))
        missed = len(re.findall(r"unreached cover statement", text, re.I))
        detail = f"{reached} covers reached, {missed} unreached"
    if status == "PASS" and returncode == 0:
        verdict = {"proof": "proved", "bounded": "bounded pass", "cover": "reached"}[kind]
    elif status == "FAIL":
        failed = re.findall(r"summary: +failed assertion \S+ at (\S+)", text)
        verdict = "FAILED"
        detail += ", " + " ".join(failed) if failed else ""
    elif kind == "proof" and status in ("UNKNOWN", "TIMEOUT"):
        verdict = "UNDECIDED"
    else:
        verdict = status if status != "PASS" else "ERROR"
    return verdict, f"{detail}, {seconds:.0f} s"


def main():
    build = pathlib.Path(sys.argv[1]).resolve()
    build.mkdir(parents=True, exist_ok=True)
    for tool in ("sby", "yosys", "yosys-abc", "yices-smt2"):
        if shutil.which(tool) is None:
            print(f"formal: {tool} not found")
            return 1
    start = time.monotonic()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(PARALLEL) as pool:
        jobs = {pool.submit(run_task, build, sby, task): kind for sby, task, kind in TASKS}
        for job in concurrent.futures.as_completed(jobs):
            name, returncode, seconds = job.result()
            results[name] = judge(build, name, jobs[job], returncode, seconds)
            print(f"formal: {name:28s} {results[name][0]:13s} {results[name][1]}", flush=True)
    total = time.monotonic() - start
    lines = [f"{name:28s} {verdict:13s} {detail}" for name, (verdict, detail) in sorted(results.items())]
    lines.append(f"wall time {total:.0f} s")
    (build / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    good = {"proved", "bounded pass", "reached"}
    bad = [name for name, (verdict, _) in results.items() if verdict not in good]
    if bad or len(results) != len(TASKS):
        print("formal: not passed: " + " ".join(sorted(bad)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
