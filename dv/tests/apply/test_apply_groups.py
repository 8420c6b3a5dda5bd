# ============================================================================
# test_apply_groups.py
# Group boundaries of the apply array with a short watchdog
# ============================================================================

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from apply_tb import ApplyBench  # noqa: E402
from common import runner  # noqa: E402
from model.apply import DL, UL, Answer  # noqa: E402
from test_apply import SOURCES  # noqa: E402

# Two symbols of four groups per stream take about 2,500 cycles at the layout
# preset, so a stuck group count ends the run within seconds
WATCHDOG_CYCLES = 20000


@cocotb.test()
async def group_boundaries(dut):
    """Two symbols of four groups on each stream, every group with its own
    layer count, against the model, under a short cycle watchdog."""
    bench = ApplyBench(dut, seed=191, group_active=4)
    bench.fill_bank(0, range(4), (1, bench.num_layer))
    await bench.start()
    for index in range(2):
        bench.send(DL, 20 + 2 * index, Answer(True, 0))
        bench.send(UL, 21 + 2 * index, Answer(True, 0))
    await bench.wait_done(limit=WATCHDOG_CYCLES)
    bench.check_all()
    assert len(bench.model[DL].symbols) == 2 and len(bench.model[UL].symbols) == 2


@cocotb.test()
async def uplink_layer_exponents(dut):
    """Uplink groups whose layers each carry their own exponent, so every
    column of every pass scales by a different shift."""
    bench = ApplyBench(dut, seed=193, group_active=4)
    bench.fill_bank(0, range(4), bench.num_layer)
    for group in range(4):
        entry = bench.banks[0].groups[group]
        exponents = bench.random.sample(range(-7, 4), len(entry.users))
        entry.ul_exp = exponents
    await bench.start()
    for index in range(2):
        bench.send(UL, 31 + 2 * index, Answer(True, 0), amplitude=3000)
    await bench.wait_done(limit=WATCHDOG_CYCLES)
    bench.check_all()
    assert len(bench.model[UL].symbols) == 2


def test_apply_groups():
    runner.run("ivm_apply_gated_tb", "test_apply_groups", SOURCES, preset="layout",
               build_name="vapp_layout")
