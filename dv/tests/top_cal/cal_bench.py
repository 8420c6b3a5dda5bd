# ============================================================================
# cal_bench.py
# Calibration tables, commits and weight checks
# ============================================================================

import pathlib
import sys

TESTS = pathlib.Path(__file__).resolve().parents[1]
DV = TESTS.parent
for path in (DV, TESTS / "engine", TESTS / "chol", TESTS / "top", TESTS / "top_null"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import numpy as np  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

import engine_bench  # noqa: E402
import null_bench  # noqa: E402
from common import cal_tables, regmap  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.env import OKAY, SLVERR  # noqa: E402
from model import control  # noqa: E402
from model import numerics as num  # noqa: E402
from model.control import DL  # noqa: E402
from model.numerics import Calibration, cal_word  # noqa: E402
from top_bench import ScoreboardError, TopBench  # noqa: E402

PIVOT_FLOOR    = 0x100
DL_POWER_LIMIT = 0x4000

CAL_CTRL_ENABLE = control.CAL_CTRL_ENABLE
CAL_CTRL_COMMIT = control.CAL_CTRL_COMMIT

# Coefficients of magnitude exactly 1.0: 1, -1, j, -j and (1 + j) / sqrt(2)
UNIT_WORDS = [cal_word(0x4000, 0), cal_word(-0x4000, 0), cal_word(0, 0x4000),
              cal_word(0, -0x4000), cal_word(0x2D41, 0x2D41)]


def expect(condition, text):
    if not condition:
        raise ScoreboardError(text)


def expect_binding(binding, enable, count, row, table, what):
    want = Calibration(enable=enable, count=count, row=row, table=tuple(table))
    expect(binding == want, f"{what} bound {binding}, expected {want}")


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------

def random_table(rng, num_ant, units=True):
    """Coefficients of any phase and a magnitude from 0.5 to 1.0. With
    ``units`` the first antennas take the coefficients of magnitude 1.0."""
    words = list(cal_tables.random_table(rng, num_ant))
    if units:
        words[:len(UNIT_WORDS)] = UNIT_WORDS[:num_ant]
    return words


def group_weights(plan, binding):
    """Model weights of one group for the binding of its bank."""
    rows, group_exp = num.normalize_group(plan.mantissa, plan.row_exp)
    plan.weights = num.engine_group(plan.own_mask, plan.layer_map, plan.dl_reg, plan.ul_noise,
                                    dict(zip(plan.users, rows)), group_exp, PIVOT_FLOOR,
                                    DL_POWER_LIMIT, muted=plan.muted,
                                    cal=binding or Calibration())
    return plan.weights


# ----------------------------------------------------------------------------
# Register access as software does it
# ----------------------------------------------------------------------------

class CalSoftware:
    """Writes and reads of the calibration registers, each answer compared
    with the register model. ``sequencer`` is the control model that holds
    the commit count and the bank of each stream."""

    def __init__(self, env, calibration, sequencer):
        self.env = env
        self.cal = calibration
        self.sequencer = sequencer

    async def write_coef(self, antenna, word, strobe_bytes=None):
        strobes = 0xF
        if strobe_bytes is not None:
            first, count = strobe_bytes
            strobes = ((1 << count) - 1) << first
        accepted = self.cal.write_coef(antenna, word, strobes)
        resp = await self.env.write_resp(regmap.cal_coef(antenna), word, strobe_bytes)
        want = OKAY if accepted else SLVERR
        if resp != want:
            raise ScoreboardError(f"CAL_COEF({antenna}) write {word:#010x} answered {resp}, "
                                  f"expected {want}")
        return accepted

    async def write_table(self, words):
        for antenna, word in enumerate(words):
            if not await self.write_coef(antenna, word):
                raise ScoreboardError(f"CAL_COEF({antenna}) {word:#010x} refused by the model")

    async def write_ctrl(self, value, strobe_bytes=None):
        strobes = 0xF
        if strobe_bytes is not None:
            first, count = strobe_bytes
            strobes = ((1 << count) - 1) << first
        accepted = self.cal.write_ctrl(value, strobes)
        resp = await self.env.write_resp("CAL_CTRL", value, strobe_bytes)
        want = OKAY if accepted else SLVERR
        if resp != want:
            raise ScoreboardError(f"CAL_CTRL write {value:#x} answered {resp}, expected {want}")
        return accepted

    async def commit(self, enable):
        if not await self.write_ctrl(CAL_CTRL_COMMIT | (CAL_CTRL_ENABLE if enable else 0)):
            raise ScoreboardError("commit refused by the model")

    async def check(self, table=False, where=""):
        """CAL_CTRL and CAL_STATUS, and with ``table`` every CAL_COEF entry."""
        wrong = []
        want = {"CAL_CTRL": self.cal.read_ctrl(), "CAL_STATUS": self.sequencer.cal_status()}
        for name, value in want.items():
            seen = await self.env.read(name)
            if seen != value:
                wrong.append(f"{name} {seen:#x} (model {value:#x})")
        if table:
            for antenna, value in enumerate(self.cal.table):
                seen = await self.env.read(regmap.cal_coef(antenna))
                if seen != value:
                    wrong.append(f"CAL_COEF({antenna}) {seen:#010x} (model {value:#010x})")
        if wrong:
            raise ScoreboardError(f"{where}: " + ", ".join(wrong))

    async def status(self):
        value = await self.env.read("CAL_STATUS")
        return {name: regmap.field("CAL_STATUS", name, value)
                for name in ("PENDING", "COUNT", "DL_COUNT", "UL_COUNT")}


# ----------------------------------------------------------------------------
# Inline bench
# ----------------------------------------------------------------------------

class CalBench(TopBench):
    """ivm_top with Rayleigh groups, the weight-store tap and the calibration
    model. Every group of a slot is computed with the binding that the model
    gives the bank of the slot, and each symbol is compared sample for sample
    with the weights of its serving slot."""

    def __init__(self, dut, seed, group_active=2, layers=2):
        super().__init__(dut, seed=seed, group_active=group_active, sink_ready=1.0,
                         source_gap=0.0)
        self.cal = control.CalRegisters(self.env.num_ant, regs=self.regs)
        self.model.calibration = self.cal
        self.software = CalSoftware(self.env, self.cal, self.model)
        self.np_rng = np.random.default_rng(seed)
        self.layers = layers
        self.groups = {}
        self.counts = {}
        self.bindings = {}
        self.tap = None

    async def start(self, enable=True):
        await self.env.start()
        self.model_cycle = self.env.cycle
        self.tap = null_bench.WriteTap(self.dut)
        await self.configure(enable)

    def core_reset_model(self):
        super().core_reset_model()
        self.model.calibration = self.cal
        self.model.reset()
        self.model_cycle = self.env.cycle

    # ---- slots -------------------------------------------------------------

    def plan_slot(self, slot, dl_symbols, ul_symbols):
        slot %= 256
        users = sorted(int(u) for u in self.np_rng.choice(self.env.num_layer, self.layers,
                                                          replace=False))
        own_mask = sum(1 << user for user in users)
        layer_map = [int(lane) for lane in self.np_rng.permutation(16)]
        exps = [int(e) for e in self.np_rng.integers(-13, -10, size=self.layers)]
        plans = []
        for group in range(self.group_active):
            terms = {} if not plans else {"dl_reg": plans[0].dl_reg,
                                          "ul_noise": plans[0].ul_noise}
            plans.append(engine_bench.plan_group(self.np_rng, group, own_mask, layer_map,
                                                 self.env.num_ant, row_exp=exps, **terms))
        self.groups[slot] = plans
        self.counts[slot] = (dl_symbols, ul_symbols)
        return plans

    def descriptor(self, slot, first, last, eos):
        head = self.groups[slot][0]
        dl_symbols, ul_symbols = self.counts[slot]
        return Descriptor(slot=slot, first_group=first, last_group=last, own_mask=head.own_mask,
                          end_of_slot=eos, dl_reg=head.dl_reg, ul_noise=head.ul_noise,
                          layer_map=list(head.layer_map),
                          num_dl_symbols=dl_symbols if eos else 0,
                          num_ul_symbols=ul_symbols if eos else 0)

    async def push_range(self, slot, first, last, eos):
        """Push one descriptor. Once the slot holds a bank, its groups are computed
        with the binding of that bank."""
        slot %= 256
        await self.push(self.descriptor(slot, first, last, eos))
        return self.bind(slot, first, last)

    def bind(self, slot, first=0, last=None):
        """Compute the groups of a slot with the binding of its bank, if it has
        one yet. Returns the binding."""
        slot %= 256
        binding = self.model.slot_binding(slot)
        if binding is not None:
            self.bindings[slot] = binding
            last = self.group_active - 1 if last is None else last
            for plan in self.groups[slot][first:last + 1]:
                group_weights(plan, binding)
        return binding

    def send_range(self, slot, first, last):
        for plan in self.groups[slot % 256][first:last + 1]:
            rows, exponents = plan.chan_rows()
            self.env.chan.send_group(slot, plan.group, 0, plan.own_mask, rows=rows,
                                     row_exp=exponents)
            self.ingest.arrive(slot, plan.group)
            self._collect_outcomes()

    async def ready(self, slot, dl_symbols=1, ul_symbols=1):
        """Plan, push and compute a whole slot and wait for its bank."""
        self.plan_slot(slot, dl_symbols, ul_symbols)
        binding = await self.push_range(slot, 0, self.group_active - 1, True)
        self.send_range(slot, 0, self.group_active - 1)
        await self.env.chan_source.wait_idle()
        await self.wait_complete(slot)
        return binding

    async def wait_written(self, slot, group, timeout=100000):
        """Wait until the side entry of a group leaves the engine, then mark it
        written in the model."""
        for _ in range(timeout):
            if any(side["slot"] == slot and side["group"] == group for side in self.tap.sides):
                bank = self.model.slot(slot).bank
                self.advance_model()
                self.model.group_done(bank, slot, group)
                self._forward_tasks()
                return
            await RisingEdge(self.dut.clk)
        raise ScoreboardError(f"group {group} of slot {slot} never written")

    def check_weights(self, slot):
        """Every weight word and side entry of the slot against the model."""
        plans = self.groups[slot % 256]
        errors, _, _ = null_bench.check_writes(self.tap, slot % 256, plans)
        binding = self.bindings.get(slot % 256)
        if errors:
            self.log.error("slot %d, binding %s", slot, binding)
        null_bench.report(self.log, errors)

    # ---- symbols -----------------------------------------------------------

    def serving_plans(self, decision):
        if decision.bank is None:
            return []
        return self.groups.get(decision.serving_slot, [])

    async def cal_symbol(self, direction, slot, timeout=200000):
        """One symbol, compared with the model weights of the serving slot, then
        CAL_STATUS against the model. Returns the decision."""
        slot %= 256
        env = self.env
        self.advance_model()
        decision = self.model.sym_start(direction, slot)
        self._forward_tasks()
        plans = self.serving_plans(decision)
        length = self.group_active * engine_bench.GROUP_SC
        if direction == DL:
            symbol = engine_bench.downlink_symbol(self.np_rng, plans, self.group_active,
                                                  env.num_ant)
            start = min(len(beats) for beats in env.ant_sink.beats)
            env.layer_source.send(engine_bench.layer_beats(slot, symbol))
            done = lambda: min(len(beats) for beats in env.ant_sink.beats) >= start + length
        else:
            symbol = engine_bench.uplink_symbol(self.np_rng, plans, self.group_active,
                                                env.num_ant)
            start = len(env.layer_sink.beats)
            env.ant_source.send(engine_bench.ant_beats(slot, symbol, env.ports))
            done = lambda: len(env.layer_sink.beats) >= start + length
        for _ in range(timeout):
            if done():
                break
            await RisingEdge(self.dut.clk)
        else:
            raise ScoreboardError(f"{control.DIR_NAME[direction]} symbol of slot {slot} "
                                  f"did not come out")
        await env.core_cycles(4)
        self.advance_model()
        self.model.sym_end(direction)
        self._forward_tasks()
        if direction == DL:
            errors = null_bench.check_downlink(env, slot, symbol, start)
        else:
            codes = null_bench.expected_sinr(plans) if plans else num.sinr_lanes([], None)
            errors = null_bench.check_uplink(env, slot, symbol, codes, start)
        where = f"{control.DIR_NAME[direction]} symbol of slot {slot} ({decision})"
        if errors:
            self.log.error("%s", where)
        null_bench.report(self.log, errors)
        await self.software.check(where=where)
        self.checked_symbols += 1
        return decision
