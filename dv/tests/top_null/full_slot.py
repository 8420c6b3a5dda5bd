# ============================================================================
# full_slot.py
# Full slots with nulls at the full-band rate
# ============================================================================

import pathlib
import sys
import time

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

import null_bench as nb  # noqa: E402
import engine_bench  # noqa: E402
from common.env import Beat, IvmEnv, PortArraySource, StreamSource, symbol_tuser  # noqa: E402

SIM_SEED        = 2

NUM_SLOTS       = 3
NUM_GROUPS      = 68
SLOT_CYCLES     = 184320
SYMBOLS         = 14
SYMBOL_CYCLES   = SLOT_CYCLES / SYMBOLS
DL_SYMBOLS      = 7
UL_SYMBOLS      = 7
BEAT_CYCLES     = 4

# Downlink lead plus uplink lag of one symbol in total, the tolerance at 13 to
# 16 layers (Ivinghoe-MIMO Interface Specification, section 7.7)
LEAD_SYMBOLS    = 0.5
LAG_SYMBOLS     = 0.5
START_MARGIN    = 2000


# ----------------------------------------------------------------------------
# Paced streams
# ----------------------------------------------------------------------------

class PacedBeat(Beat):
    """A beat that its source offers no earlier than cycle ``release``."""

    __slots__ = ("release",)

    def __init__(self, data, user, last, release):
        super().__init__(data, user, last)
        self.release = release


class PacedSource(StreamSource):
    def due(self):
        return self.queue[0].release <= self.env.cycle


class PacedPortSource(PortArraySource):
    def due(self, port):
        return self.queues[port][0].release <= self.env.cycle


def pace_streams(env):
    """Replace the stream sources of the environment by paced ones."""
    for name, paced in (("layer_source", PacedSource(env, "s_layer")),
                        ("ant_source", PacedPortSource(env, "s_ant", env.ports))):
        env.components.remove(getattr(env, name))
        setattr(env, name, paced)


def paced_layer_beats(slot, symbol, start):
    count = len(symbol.inputs)
    beats = engine_bench.layer_beats(slot, symbol)
    return [PacedBeat(beat.data, beat.user, beat.last, start + BEAT_CYCLES * index)
            for index, beat in enumerate(beats)]


def paced_ant_beats(slot, symbol, ports, start):
    per_port = engine_bench.ant_beats(slot, symbol, ports)
    return [[PacedBeat(beat.data, beat.user, beat.last, start + BEAT_CYCLES * index)
             for index, beat in enumerate(beats)] for beats in per_port]


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

@cocotb.test()
async def full_slots(dut):
    """Three slots of 68 groups with 16 layers and 8 nulls. Seven downlink and
    seven uplink symbols per slot at 4 cycles per subcarrier, the downlink half
    a symbol early and the uplink half a symbol late, so the last uplink symbol
    of a slot overlaps the first downlink symbol of the next."""
    wall = time.time()
    rng = np.random.default_rng(81)
    env = IvmEnv(dut, seed=81, sink_ready=1.0, source_gap=0.0)
    pace_streams(env)
    await env.start()
    control = nb.Control()
    env.control = control
    await env.write("GROUP_ACTIVE", NUM_GROUPS)
    await env.write("CTRL", 1)
    tap = nb.WriteTap(dut)

    # Slots, weights and estimates
    first_slot = 20
    slots = []
    for index in range(NUM_SLOTS):
        plans = [nb.plan_group(rng, group, 0xFFFF, 0xFF, env.num_ant, layer_map=list(range(16)),
                               label="K=16 L=8")
                 for group in range(NUM_GROUPS)]
        for plan in plans:
            plan.compute(control)
        slots.append((first_slot + index, plans))
    for slot, plans in slots:
        for descriptor in nb.descriptors(slot, plans, DL_SYMBOLS, UL_SYMBOLS):
            await env.push_descriptor(descriptor)
        for plan in plans:
            rows, exponents = plan.chan_rows()
            env.chan.send_group(slot, plan.group, plan.null_mask, plan.own_mask, rows=rows,
                                row_exp=exponents)
    dut._log.info("%d slots planned in %.0f s", NUM_SLOTS, time.time() - wall)

    def written(slot):
        return sum(1 for side in tap.sides if side["slot"] == slot)

    for _ in range(400000):
        await RisingEdge(dut.clk)
        if written(slots[0][0]) == NUM_GROUPS:
            break
    else:
        raise AssertionError(f"slot {slots[0][0]} not written")
    base = env.cycle + START_MARGIN + int(LEAD_SYMBOLS * SYMBOL_CYCLES)

    # Symbols with their air times
    expected = {"dl": [], "ul": []}
    first_symbol = {}
    last_release = 0
    for index, (slot, plans) in enumerate(slots):
        slot_start = base + index * SLOT_CYCLES
        for position in range(SYMBOLS):
            if position < DL_SYMBOLS:
                start = int(slot_start + (position - LEAD_SYMBOLS) * SYMBOL_CYCLES)
                symbol = engine_bench.downlink_symbol(rng, plans, NUM_GROUPS, env.num_ant)
                env.layer_source.send(paced_layer_beats(slot, symbol, start))
                expected["dl"].append((slot, symbol))
            else:
                start = int(slot_start + (position + LAG_SYMBOLS) * SYMBOL_CYCLES)
                symbol = engine_bench.uplink_symbol(rng, plans, NUM_GROUPS, env.num_ant)
                env.ant_source.send(paced_ant_beats(slot, symbol, env.ports, start))
                expected["ul"].append((slot, symbol, nb.expected_sinr(plans)))
            first_symbol.setdefault(slot, start)
            last_release = max(last_release, start + BEAT_CYCLES * NUM_GROUPS * 48)
    dut._log.info("symbols queued at %.0f s, first symbol at cycle %d", time.time() - wall,
                  base - int(LEAD_SYMBOLS * SYMBOL_CYCLES))

    # Run until every subcarrier is out
    length = NUM_GROUPS * 48
    dl_total = length * len(expected["dl"])
    ul_total = length * len(expected["ul"])
    while True:
        await RisingEdge(dut.clk)
        if min(len(beats) for beats in env.ant_sink.beats) >= dl_total and \
                len(env.layer_sink.beats) >= ul_total:
            break
        if env.cycle > last_release + 100000:
            raise AssertionError(
                f"outputs incomplete at cycle {env.cycle}: downlink "
                f"{[len(b) for b in env.ant_sink.beats]} of {dl_total}, uplink "
                f"{len(env.layer_sink.beats)} of {ul_total}")
    await env.core_cycles(200)
    end_cycle = env.cycle

    # Weights, bank completion and rates
    errors = []
    for slot, plans in slots:
        slot_errors, _, _ = nb.check_writes(tap, slot, plans)
        errors += slot_errors
        cycles = [cycle for side, cycle in zip(tap.sides, tap.side_cycles)
                  if side["slot"] == slot]
        margin = first_symbol[slot] - cycles[-1]
        rate = (cycles[60] - cycles[10]) / 50
        dut._log.info("slot %d: weights complete at cycle %d, %d cycles before its first "
                      "symbol, %.0f cycles per group in steady state", slot, cycles[-1],
                      margin, rate)
        if margin <= 0:
            errors.append(f"slot {slot}: last side entry {-margin} cycles after its first symbol")

    # Every subcarrier once and in order, with the model values
    start = 0
    for slot, symbol in expected["dl"]:
        errors += nb.check_downlink(env, slot, symbol, start)
        start += length
    start = 0
    for slot, symbol, sinr in expected["ul"]:
        errors += nb.check_uplink(env, slot, symbol, sinr, start)
        start += length
    for port, beats in enumerate(env.ant_sink.beats):
        if len(beats) != dl_total:
            errors.append(f"m_ant[{port}]: {len(beats)} beats, expected {dl_total}")
    if len(env.layer_sink.beats) != ul_total:
        errors.append(f"m_layer: {len(env.layer_sink.beats)} beats, expected {ul_total}")

    # No late slot and no error of any kind
    late = await env.read("CNT_LATE_JOB")
    status = await env.read("ERR_STATUS")
    if late or status:
        errors.append(f"CNT_LATE_JOB {late}, ERR_STATUS {status:#x}")
    dut._log.info("%d slots, %d downlink and %d uplink symbols in %d cycles, %.0f s",
                  NUM_SLOTS, len(expected["dl"]), len(expected["ul"]), end_cycle,
                  time.time() - wall)
    nb.report(dut._log, errors)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def test_full_slot():
    from common import runner
    runner.run("ivm_top", "full_slot", ["ivm_top.f"], preset="full", build_name="vtop_full",
               seed=SIM_SEED)
