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
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common import runner  # noqa: E402

# A top-level test of the RTL suite that reads the ports alone, for each top:
# test directory, module, case, simulator seed and the preset variable it reads
GATE_TESTS = {
    # One slot of five groups, every record word against the model
    "ivm_top_weights": ("top_weights", "test_weights_records", "zero_noise", 2,
                        "VWEIGHTS_PRESET"),
    # One slot of three groups with nulls, both symbols, every output beat
    # against the model
    "ivm_top":         ("top_null", "test_top_null", "ports_only_slot", 2, "VNULL_PRESET"),
}

# cocotb builds with four make jobs unless told otherwise
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("IVM_BUILD_JOBS", "2"))


def existing(variable):
    paths = os.environ.get(variable, "").split()
    assert paths, f"{variable} is not set"
    for path in paths:
        assert pathlib.Path(path).is_file(), f"{variable}: {path} not found"
    return [str(pathlib.Path(path).resolve()) for path in paths]


def run_icarus(top, preset, test):
    _, module, case, seed, _ = test
    build_dir = runner.BUILD / "sim" / f"gls_{top}_{preset}_icarus"
    tools = cocotb_runner.get_runner("icarus")
    tools.build(sources=existing("IVM_GLS_NETLIST") + existing("IVM_GLS_CELLS")
                + existing("IVM_GLS_MACROS"),
                hdl_toplevel=top, build_dir=build_dir, timescale=("1ps", "1ps"), always=True)
    return tools.test(test_module=module, hdl_toplevel=top, build_dir=build_dir,
                      test_dir=build_dir / "run", testcase=case, seed=seed)


def run_verilator(top, preset, test):
    _, module, case, seed, _ = test

    # cocotb takes the language of the top from the last source
    sources = [str(HERE / f"{top}_ports.vlt")] + existing("IVM_GLS_NETLIST") \
        + existing("IVM_GLS_MACROS")

    # The netlist turns into over 200 MB of C++, so only the top ports are
    # made visible and every file is compiled on its own without optimization
    os.environ["MAKEFLAGS"] = " ".join(
        [os.environ.get("MAKEFLAGS", ""), "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"])
    extra_args = ["--no-public-flat-rw", "--output-groups", "0", "--timescale-override",
                  "1ps/1ps"]
    return runner.run(top, module, sources, preset=preset,
                      build_name=f"gls_{top}_{preset}", testcase=case, seed=seed,
                      extra_args=extra_args, arm=None, netlist=True)


def test_gate():
    top = os.environ.get("IVM_GLS_TOP", "ivm_top_weights")
    preset = os.environ.get("IVM_GLS_PRESET", "layout").lower()
    simulator = os.environ.get("IVM_GLS_SIM", "verilator")
    assert top in GATE_TESTS, f"no gate-level test for {top}"
    test = GATE_TESTS[top]

    # cocotb hands sys.path to the simulator, which imports the test module
    tests = str(DV / "tests" / test[0])
    if tests not in sys.path:
        sys.path.insert(0, tests)
    os.environ[test[4]] = preset
    if simulator == "icarus":
        results = run_icarus(top, preset, test)
    elif simulator == "verilator":
        results = run_verilator(top, preset, test)
    else:
        raise AssertionError(f"IVM_GLS_SIM {simulator} is neither icarus nor verilator")
    tests, failed = get_results(pathlib.Path(results))
    assert tests == 1 and failed == 0, f"{failed} of {tests} tests failed"
