# ============================================================================
# test_job_seq_counts.py
# Symbol counts at the top of their range
# ============================================================================

import os
import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from model.control import DL, UL  # noqa: E402
from test_job_seq import assert_served, desc, make_bench, play, sources  # noqa: E402

COUNT_MAX = 255


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def full_count_slot(dut):
    """A slot declares the largest downlink count. Every declared symbol is
    served, and the two after them are in excess although the started count
    of the stream stops at its largest value."""
    bench = await make_bench(dut)
    n = 9
    await bench.push(desc(n, 0, 3, eos=True, dl=COUNT_MAX, ul=1))
    decisions = await play(bench, [(DL, n)] * (COUNT_MAX + 2))
    for decision in decisions[:COUNT_MAX]:
        assert_served(decision, n)
    for decision in decisions[COUNT_MAX:]:
        assert decision.excess and decision.zero, f"{decision} should be in excess"
    assert_served((await play(bench, [(UL, n)]))[0], n)
    await bench.finish()


@cocotb.test()
async def long_excess_run(dut):
    """A slot of one downlink symbol is sent far more symbols than the count
    can hold. Each one after the first is in excess, and the next slot is
    served as usual."""
    bench = await make_bench(dut)
    n = 40
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=0))
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=0))
    decisions = await play(bench, [(DL, n)] * (COUNT_MAX + 4))
    assert_served(decisions[0], n)
    for decision in decisions[1:]:
        assert decision.excess and decision.zero, f"{decision} should be in excess"
    assert_served((await play(bench, [(DL, n + 1)]))[0], n + 1)
    await bench.finish()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["full_count_slot", "long_excess_run"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_job_seq_counts(case):
    from common import runner
    os.environ["IVM_NUM_LAYER"] = "4"
    os.environ["IVM_SEQ_SEED"] = "7"
    runner.run("ivm_job_seq", "test_job_seq_counts", sources(), preset="layout",
               build_name="vseq_job_seq_layout", testcase=case)
