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

# cocotb builds with four make jobs unless told otherwise
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("IVM_BUILD_JOBS", "2"))


def existing(variable):
    paths = os.environ.get(variable, "").split()
    assert paths, f"{variable} is not set"
    for path in paths:
        assert pathlib.Path(path).is_file(), f"{variable}: {path} not found"
    return [str(pathlib.Path(path).resolve()) for path in paths]


def test_gate():
    top = os.environ.get("IVM_GLS_TOP", "ivm_top_weights")
    preset = os.environ.get("IVM_GLS_PRESET", "layout").lower()
    assert top == "ivm_top_weights", f"no gate-level test for {top}"
    sources = existing("IVM_GLS_NETLIST") + existing("IVM_GLS_MACROS") \
        + [str(HERE / f"{top}_ports.vlt")]
    os.environ["VWEIGHTS_PRESET"] = preset

    # Only the top ports are made visible, to keep the netlist build small
    extra_args = ["--no-public-flat-rw", "--timescale-override", "1ps/1ps"]
    results = runner.run(top, TEST_MODULE, sources, preset=preset,
                         build_name=f"gls_{top}_{preset}", testcase=TEST_CASE, seed=2,
                         extra_args=extra_args, arm=None, netlist=True)
    tests, failed = get_results(pathlib.Path(results))
    assert tests == 1 and failed == 0, f"{failed} of {tests} tests failed"
