# ============================================================================
# test_gate.py
# Top-level test on the synthesized netlist
# ============================================================================

import os
import pathlib
import sys

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parent
TESTS = DV / "tests" / "top_weights"
for path in (DV, TESTS):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from common import runner  # noqa: E402

# One slot of five groups from the RTL suite, every record word against the model
TEST_MODULE = "test_weights_records"
TEST_CASE   = "zero_noise"
SEED        = 2

# cocotb builds with four make jobs unless told otherwise
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("IVM_BUILD_JOBS", "2"))


def existing(variable):
    paths = os.environ.get(variable, "").split()
    assert paths, f"{variable} is not set"
    for path in paths:
        assert pathlib.Path(path).is_file(), f"{variable}: {path} not found"
    return [str(pathlib.Path(path).resolve()) for path in paths]


def run_icarus(top, preset):
    build_dir = runner.BUILD / "sim" / f"gls_{top}_{preset}_icarus"
    tools = cocotb_runner.get_runner("icarus")
    tools.build(sources=existing("IVM_GLS_NETLIST") + existing("IVM_GLS_CELLS")
                + existing("IVM_GLS_MACROS"),
                hdl_toplevel=top, build_dir=build_dir, timescale=("1ps", "1ps"), always=True)
    return tools.test(test_module=TEST_MODULE, hdl_toplevel=top, build_dir=build_dir,
                      test_dir=build_dir / "run", testcase=TEST_CASE, seed=SEED)


def run_verilator(top, preset):
    # cocotb takes the language of the top from the last source
    sources = [str(HERE / f"{top}_ports.vlt")] + existing("IVM_GLS_NETLIST") \
        + existing("IVM_GLS_MACROS")

    # The netlist turns into over 200 MB of C++, so only the top ports are
    # made visible and every file is compiled on its own without optimization
    os.environ["MAKEFLAGS"] = " ".join(
        [os.environ.get("MAKEFLAGS", ""), "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"])
    extra_args = ["--no-public-flat-rw", "--output-groups", "0", "--timescale-override",
                  "1ps/1ps"]
    return runner.run(top, TEST_MODULE, sources, preset=preset,
                      build_name=f"gls_{top}_{preset}", testcase=TEST_CASE, seed=SEED,
                      extra_args=extra_args, arm=None, netlist=True)


def test_gate():
    top = os.environ.get("IVM_GLS_TOP", "ivm_top_weights")
    preset = os.environ.get("IVM_GLS_PRESET", "layout").lower()
    simulator = os.environ.get("IVM_GLS_SIM", "verilator")
    assert top == "ivm_top_weights", f"no gate-level test for {top}"
    os.environ["VWEIGHTS_PRESET"] = preset
    if simulator == "icarus":
        results = run_icarus(top, preset)
    elif simulator == "verilator":
        results = run_verilator(top, preset)
    else:
        raise AssertionError(f"IVM_GLS_SIM {simulator} is neither icarus nor verilator")
    tests, failed = get_results(pathlib.Path(results))
    assert tests == 1 and failed == 0, f"{failed} of {tests} tests failed"
