# ============================================================================
# runner.py
# Verilator build and cocotb run helper for the tests
# ============================================================================

import fcntl
import hashlib
import os
import pathlib
import re
import resource
import shutil
import time
import uuid

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_runner

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL = pathlib.Path(os.environ.get("IVM_RTL_DIR", ROOT / "rtl"))
BUILD = pathlib.Path(os.environ.get("IVM_BUILD_DIR", ROOT / "build"))
COVERAGE = os.environ.get("IVM_COVERAGE", "0") == "1"
COVER_DIR = ROOT / "dv" / "coverage"

# Mutant copies of rtl/ sit one per row at the same depth below the work folder
MUTANT_COPY = RTL.resolve() != (ROOT / "rtl").resolve()

PRESETS = {
    "full": (64, 16, 8, 68, 6, 48),
    "layout": (16, 4, 8, 68, 2, 48),
}

# Cover modules, each holding its own binds, and the units they are bound into
COVER_UNITS = {
    "ivm_cover_regs":    "ivm_regs",
    "ivm_cover_axil":    "ivm_axil_cdc",
    "ivm_cover_axi":     "ivm_axi_master",
    "ivm_cover_seq":     ("ivm_job_seq_stream", "ivm_chan_ingest_match"),
    "ivm_cover_abandon": "ivm_job_seq",
    "ivm_cover_engine":  "ivm_weight_engine",
    "ivm_cover_proj":    "ivm_proj",
    "ivm_cover_exp":     "ivm_chan_ingest_exp",
    "ivm_cover_apply":   "ivm_apply_loader",
    "ivm_cover_power":   "ivm_power_mgr",
}


def cover_sources(srcs):
    """Cover modules with a unit in the build. A bind into a unit that is not
    in the build is ignored."""
    units = {pathlib.Path(src).stem for src in srcs}
    modules = []
    for module, bound in COVER_UNITS.items():
        if ({bound} if isinstance(bound, str) else set(bound)) & units:
            modules.append(str(COVER_DIR / f"{module}.sv"))
    return modules


def build_jobs():
    """Compile jobs of one build: IVM_BUILD_JOBS, or the cores shared out
    among the pytest workers."""
    if "IVM_BUILD_JOBS" in os.environ:
        return int(os.environ["IVM_BUILD_JOBS"])
    cores = len(os.sched_getaffinity(0))
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))

    # At least four, because workers that need the same build wait on its lock
    return min(cores, max(4, cores // workers))


def use_ccache():
    """Let the Verilator makefile compile through ccache when it is installed.

    Every mutant row and every model build compiles the same Verilator
    library files, and a mutant changes only a few of the split files, so
    most objects come from the cache. The cache sits in the build folder of
    the repository, shared by every worker and mutant row.
    """
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


def cfg_literal(preset):
    value = 0
    for field in PRESETS[preset]:
        value = (value << 32) | field
    return "192'h%048x" % value


def run_folder(testcase):
    """Run folder of the calling pytest case, or of the cocotb tests outside
    pytest."""
    current = os.environ.get("PYTEST_CURRENT_TEST")
    if current:
        nodeid = current.rsplit(" ", 1)[0]
        path, _, name = nodeid.partition("::")
        label = f"{pathlib.Path(path).stem}.{name}"
    elif isinstance(testcase, str):
        label = testcase
    else:
        label = "all"
    return re.sub(r"[^\w.-]+", "_", label).strip("_")


def read_filelist(name):
    files = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            files.append(str((RTL / line).resolve()))
    return files


def log_times(build_name, test_module, testcase, build_seconds, build_cpu, test_seconds, test_cpu):
    line = (f"{build_name} {test_module} {run_folder(testcase)} "
            f"{build_seconds:.1f} {build_cpu:.1f} {test_seconds:.1f} {test_cpu:.1f}\n")
    with open(BUILD / "sim" / "times.log", "a") as handle:
        handle.write(line)


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run(toplevel, test_module, sources, preset="full", params=None,
        build_name=None, testcase=None, seed=12345, extra_args=(),
        plusargs=(), waves=False, arm="rst_n", netlist=False):
    """Build toplevel once per distinct model and run one cocotb test module.

    Assertions stay off until the first clock edge that sees ``arm``, a reset
    input of the toplevel, released after an edge that saw it asserted, so
    that random initial state before the first reset is never checked.
    ``arm=None`` leaves them on from time zero. A gate netlist
    (``netlist=True``) has no ``CFG`` parameter.
    """
    build_name = build_name or f"{toplevel}_{preset}"
    parameters = dict(params or {})
    if not netlist:
        parameters.setdefault("CFG", cfg_literal(preset))
    srcs = []
    for src in sources:
        if src.endswith(".f"):
            srcs += read_filelist(src)
        else:
            path = pathlib.Path(src)
            srcs.append(str(path if path.is_absolute() else RTL / src))

    # One output file per split piece, so that ccache finds every piece that
    # a mutant leaves alone. Verilator groups the pieces by -j otherwise.
    build_args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
        "--output-split", "20000",
        "--output-groups", "0",
        *extra_args,
    ]
    if waves:
        build_args += ["--trace-fst", "--trace-structs"]
    if COVERAGE:
        build_args += ["--coverage-line", "--coverage-toggle", "--coverage-user"]
        if arm:
            build_args.append(str(COVER_DIR / "ivm_cover_zero.cpp"))

    # Build names with the same sources and options share one model
    key = repr((toplevel, srcs, sorted(parameters.items()), build_args, waves, arm, COVERAGE))
    build_dir = BUILD / "sim" / f"{toplevel}.{hashlib.sha1(key.encode()).hexdigest()[:10]}"
    bind = build_dir / "ivm_assert_bind.sv"
    cover_bind = build_dir / "ivm_cover_bind.sv"
    if arm:
        srcs += [str(ROOT / "dv" / "common" / "ivm_assert_ctl.sv"), str(bind)]
    if COVERAGE:
        srcs += cover_sources(srcs)
        if arm:
            srcs += [str(COVER_DIR / "ivm_cover_zero.sv"), str(cover_bind)]

    # Verilator writes the source paths into the model. A mutant copy is named
    # relative to its build, so that every row writes the same text and the
    # pieces that the mutant leaves alone hit in ccache. The names go through
    # a file list because cocotb makes every source path absolute.
    source_list = None
    if MUTANT_COPY and not COVERAGE:
        source_list = "".join(os.path.relpath(src, build_dir) + "\n" for src in srcs)
        build_args += ["-f", "sources.f"]
        srcs = []
    build_args += ["-j", str(build_jobs())]
    use_ccache()
    # cocotb compiles the C++ of a build with at most this many make jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = build_jobs()
    runner = get_runner("verilator")

    # Test files that share a build may run in parallel workers
    build_dir.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    cpu = child_cpu()
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if arm:
            bind.write_text(f"bind {toplevel} ivm_assert_ctl u_assert_ctl "
                            f"(.clk(clk), .arm({arm}));\n")
        if COVERAGE and arm:
            cover_bind.write_text(f"bind {toplevel} ivm_cover_zero u_cover_zero "
                                  f"(.clk(clk), .arm({arm}));\n")
        listed = build_dir / "sources.f"
        if source_list is not None and (not listed.exists() or listed.read_text() != source_list):
            listed.write_text(source_list)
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
    build_seconds = time.monotonic() - started
    build_cpu = child_cpu() - cpu
    # Every run writes its own coverage file and runs in its own folder,
    # because the cases of one test module can run at once in the same build
    if COVERAGE:
        data = BUILD / "coverage-data"
        data.mkdir(parents=True, exist_ok=True)
        name = f"{build_name}.{test_module}.{uuid.uuid4().hex[:12]}.dat"
        plusargs = [*plusargs, f"+verilator+coverage+file+{data / name}"]
    started = time.monotonic()
    cpu = child_cpu()
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=build_dir / "run" / test_module / run_folder(testcase),
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
            waves=waves,
        )
    finally:
        log_times(build_name, test_module, testcase, build_seconds, build_cpu,
                  time.monotonic() - started, child_cpu() - cpu)
    return results
