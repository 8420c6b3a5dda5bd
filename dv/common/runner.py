# ============================================================================
# runner.py
# Verilator build and cocotb run helper for the tests
# ============================================================================

import fcntl
import os
import pathlib

from cocotb_tools.runner import get_runner

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL = pathlib.Path(os.environ.get("IVM_RTL_DIR", ROOT / "rtl"))
BUILD = pathlib.Path(os.environ.get("IVM_BUILD_DIR", ROOT / "build"))

PRESETS = {
    "full": (64, 16, 8, 68, 6, 48),
    "layout": (16, 4, 8, 68, 2, 48),
}


def cfg_literal(preset):
    value = 0
    for field in PRESETS[preset]:
        value = (value << 32) | field
    return "192'h%048x" % value


def read_filelist(name):
    files = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            files.append(str((RTL / line).resolve()))
    return files


def run(toplevel, test_module, sources, preset="full", params=None,
        build_name=None, testcase=None, seed=12345, extra_args=(),
        plusargs=(), waves=False, arm="rst_n"):
    """Build toplevel once per build name and run one cocotb test module.

    Assertions stay off until the first clock edge that sees ``arm``, a reset
    input of the toplevel, released after an edge that saw it asserted, so
    that random initial state before the first reset is never checked.
    ``arm=None`` leaves them on from time zero.
    """
    build_name = build_name or f"{toplevel}_{preset}"
    build_dir = BUILD / "sim" / build_name
    parameters = dict(params or {})
    parameters.setdefault("CFG", cfg_literal(preset))
    srcs = []
    for src in sources:
        if src.endswith(".f"):
            srcs += read_filelist(src)
        else:
            path = pathlib.Path(src)
            srcs.append(str(path if path.is_absolute() else RTL / src))
    bind = build_dir / "ivm_assert_bind.sv"
    if arm:
        srcs += [str(ROOT / "dv" / "common" / "ivm_assert_ctl.sv"), str(bind)]
    build_args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
        "--output-split", "20000",
        "-j", os.environ.get("IVM_BUILD_JOBS", str(os.cpu_count() or 2)),
        *extra_args,
    ]
    if waves:
        build_args += ["--trace-fst", "--trace-structs"]
    runner = get_runner("verilator")

    # Test files that share a build may run in parallel workers
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if arm:
            bind.write_text(f"bind {toplevel} ivm_assert_ctl u_assert_ctl "
                            f"(.clk(clk), .arm({arm}));\n")
        runner.build(
            sources=srcs,
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=build_dir,
            always=False,
            waves=waves,
        )
        fcntl.flock(lock, fcntl.LOCK_UN)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir / "run" / test_module,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        waves=waves,
    )
    return results
