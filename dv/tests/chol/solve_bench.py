# ============================================================================
# solve_bench.py
# ivm_solve bench with the model as vector engine
# ============================================================================

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from common.packed import (CTRL, DIR_DL, DIR_UL, ENGINE_JOB, GRAM_ENTRY, SIDE_WR,
                           VOP_NAMES, VOP_REQ, VOP_RSP, WS_WR, signed)
from model import numerics as num

CLK_PERIOD_PS = 2713


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

@dataclass
class GroupCase:
    slot: int
    group: int
    bank: int
    own_mask: int
    dl_reg: int
    ul_noise: int
    group_exp: int
    rows: dict
    layer_map: list = field(default_factory=lambda: list(range(16)))
    muted: bool = False
    label: str = ""
    neighbors: dict = field(default_factory=dict)
    # Calibration binding of the bank (num.Calibration), and whether this job
    # takes the commit and so carries the table to copy
    cal: object = None
    cal_take: bool = False

    def cal_bind(self):
        cal = self.cal or num.Calibration()
        return {"take": int(self.cal_take), "row": cal.row, "enable": int(cal.enable),
                "count": cal.count}

    @property
    def null_mask(self):
        return sum(1 << index for index in self.neighbors)

    def expected(self, pivot_floor, dl_power_limit, **nulling):
        """Model weights; nulling takes rank_threshold and collapse_ratio."""
        if self.neighbors:
            nulling["neighbor_rows"] = self.neighbors
        else:
            nulling = {}
        return num.engine_group(self.own_mask, self.layer_map, self.dl_reg, self.ul_noise,
                                self.rows, self.group_exp, pivot_floor, dl_power_limit,
                                muted=self.muted, cal=self.cal, **nulling)

    def gram_entries(self):
        users = num.active_users(self.own_mask)
        engine = num.VectorEngine(len(next(iter(self.rows.values()))[0]))
        for k, user in enumerate(users):
            engine.load_row(k, *self.rows[user])
        entries = num.gram_upper(engine, list(range(len(users))))
        header = {"num_layer": len(users),
                  "dl_reg": num.scale_term(self.dl_reg, self.group_exp),
                  "ul_noise": num.scale_term(self.ul_noise, self.group_exp)}
        words = []
        for index, (k, j, re, im) in enumerate(entries):
            words.append(GRAM_ENTRY.pack(valid=1, first=int(index == 0),
                                         last=int(index == len(entries) - 1), row=k, col=j,
                                         re=re, im=im, hdr=header))
        return words

    def job_word(self, copy):
        task = {"slot": self.slot, "group": self.group, "bank": self.bank,
                "own_mask": self.own_mask, "null_mask": 0, "dl_reg": self.dl_reg,
                "ul_noise": self.ul_noise, "layer_map": self.layer_map}
        info = {"task_info": task, "muted": int(self.muted), "buf_index": 0,
                "group_exp": self.group_exp}
        return ENGINE_JOB.pack(valid=1, group_info=info, copy=copy)


def expected_writes(case, weights):
    words, side = [], None
    common = {"bank": case.bank, "slot": case.slot, "group": case.group}
    if not weights.muted:
        for direction, layers in ((DIR_DL, weights.dl_words), (DIR_UL, weights.ul_words)):
            for layer, layer_words in enumerate(layers):
                for quarter, data in enumerate(layer_words):
                    words.append(dict(common, dir=direction, layer=layer, quarter=quarter,
                                      data=data))
    side = dict(common, side=weights.side(), gain=list(weights.gain),
                error=list(weights.error))
    return words, side


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class UnitBench:
    """Clock, reset and the loop that drives after the rising edge and samples
    on the falling edge, for a unit with ``clk`` and ``rst_n``."""

    async def start_clock(self):
        """Reset is asserted before the first clock edge, as in the top-level
        bench, and released after five cycles."""
        dut = self.dut
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.tasks = [cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps",
                                              period_high=CLK_PERIOD_PS // 2)
                                        .start(start_high=False))]
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        self.tasks.append(cocotb.start_soon(self._loop()))
        await ClockCycles(dut.clk, 2)

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self._drive()
            await FallingEdge(dut.clk)
            self._sample()
            self.cycle += 1


class SolveBench(UnitBench):
    """Drives Gram entries and jobs, and serves vector-engine requests from the model."""

    def __init__(self, dut, rng, num_ant, ready_rate=0.8, max_latency=6, gram_gap=0.2):
        self.dut = dut
        self.rng = rng
        # Own draws for the Cholesky clock enable, so the traffic stays the same
        self.gate_rng = np.random.default_rng(7)
        self.num_ant = num_ant
        self.engine = num.VectorEngine(num_ant)
        self.ready_rate = ready_rate
        self.max_latency = max_latency
        self.gram_gap = gram_gap
        self.cycle = 0
        self.ready = 0
        self.pending = []
        self.last_due = 0
        self.ws_writes = []
        self.side_writes = []
        self.pivot_hits = 0
        self.hits_by_side = []
        self.stray_hits = []
        self.done = 0
        self.done_cycles = []
        self.requests = 0
        self.factor_ready = 0
        self.job_ready = 0
        self.job_word = None
        self.jobs_taken = 0
        self.gram_words = []
        self.side_cycles = []

    async def start(self, ctrl):
        dut = self.dut
        dut.ctrl_i.value = CTRL.pack(**ctrl)
        dut.gram_i.value = 0
        dut.job_i.value = 0
        dut.vop_rsp_i.value = 0
        dut.chol_clk_en_i.value = 1
        await self.start_clock()

    async def interrupt(self, case, after_requests, limit=20000):
        """Start one group, then reset the unit once the solve has issued some requests."""
        dut = self.dut
        traffic = cocotb.start_soon(self.run_groups([case]))
        await self.wait_until(lambda: self.requests >= after_requests, limit,
                              f"{after_requests} engine requests")
        traffic.cancel()
        side_before = len(self.side_writes)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.gram_words = []
        self.job_word = None
        self.pending = []
        self.last_due = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        assert side_before == 0, "the group finished before the reset"
        self.ws_writes = []
        self.side_writes = []
        self.side_cycles = []
        self.hits_by_side = []
        self.stray_hits = []
        self.done = 0
        self.done_cycles = []
        self.pivot_hits = 0

    def _drive(self):
        dut = self.dut
        self.ready = int(self.rng.random() < self.ready_rate)
        response = {"ready": self.ready}
        if self.pending and self.pending[0][0] <= self.cycle:
            _, fields = self.pending.pop(0)
            response.update(fields, valid=1)
        dut.vop_rsp_i.value = VOP_RSP.pack(**response)
        dut.gram_i.value = self.gram_words.pop(0) if self.gram_words and \
            self.rng.random() >= self.gram_gap else 0
        dut.job_i.value = self.job_word or 0

    def _sample(self):
        dut = self.dut
        request = int(dut.vop_req_o.value)
        if request >> (VOP_REQ.width - 1) and self.ready:
            self._execute(VOP_REQ.unpack(request))
        ws = int(dut.ws_wr_o.value)
        if ws >> (WS_WR.width - 1):
            ws = WS_WR.unpack(ws)
            del ws["valid"]
            self.ws_writes.append(ws)
        side = int(dut.side_wr_o.value)
        if side >> (SIDE_WR.width - 1):
            side = SIDE_WR.unpack(side)
            del side["valid"]
            self.side_writes.append(side)
            self.side_cycles.append(self.cycle)
            self.hits_by_side.append(int(dut.pivot_hits_o.value))
        elif int(dut.pivot_hits_o.value):
            self.stray_hits.append(self.cycle)
        self.pivot_hits += int(dut.pivot_hits_o.value)

        # The enable is set while the clock is low, where the gate latch is open.
        # Outside the unit's active cycles it is dropped at random.
        active = int(dut.chol_active_o.value)
        dut.chol_clk_en_i.value = active | int(self.gate_rng.random() < 0.5)
        if int(dut.done_o.value):
            self.done += 1
            self.done_cycles.append(self.cycle)
        self.factor_ready = int(dut.factor_ready_o.value)
        self.job_ready = int(dut.job_ready_o.value)
        if self.job_word is not None and self.job_ready:
            self.job_word = None
            self.jobs_taken += 1

    def _execute(self, request):
        op = VOP_NAMES[request["op"]]
        result = self.engine.execute(
            op, row_a=request["row_a"], row_b=request["row_b"],
            coef_re=signed(request["coef_re"], 18), coef_im=signed(request["coef_im"], 18),
            shift=request["shift"], first=bool(request["first"]), last=bool(request["last"]),
            quarter=request["quarter"], data=request["data"])
        self.requests += 1
        fields = {"op": request["op"], "tag": request["tag"]}
        for key, value in result.items():
            fields[key] = value
        due = max(self.cycle + self.rng.randint(1, self.max_latency), self.last_due + 1)
        self.last_due = due
        self.pending.append((due, fields))

    # ---- group traffic -----------------------------------------------------

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    async def run_groups(self, cases, limit_per_group=20000):
        """Gram of group g+1 is sent before the job of group g, as the engine does."""

        async def send_gram(index):
            case = cases[index]
            # Own rows of a copy are reloaded only after the group two back is written
            await self.wait_until(lambda: len(self.side_writes) >= index - 1,
                                  limit_per_group, f"side entry of group {index - 2}")
            copy = index % 2
            base = num.ROW_OWN1 if copy else num.ROW_OWN0
            for user in range(16):
                re, im = case.rows.get(user, (np.zeros(self.num_ant), np.zeros(self.num_ant)))
                self.engine.load_row(base + user, re, im)
            await self.wait_until(lambda: self.factor_ready and not self.gram_words,
                                  limit_per_group, f"factor_ready for group {index}")
            self.gram_words = case.gram_entries()
            await self.wait_until(lambda: not self.gram_words, limit_per_group,
                                  f"Gram entries of group {index}")
            await ClockCycles(self.dut.clk, 8 + self.rng.randint(0, 20))

        async def send_job(index):
            await self.wait_until(lambda: self.job_word is None, limit_per_group,
                                  f"job_ready before group {index}")
            self.job_word = cases[index].job_word(index % 2)
            await self.wait_until(lambda: self.job_word is None, limit_per_group,
                                  f"job_ready for group {index}")

        for index, case in enumerate(cases):
            if case.muted:
                await self.wait_until(lambda: len(self.side_writes) >= index - 1,
                                      limit_per_group, f"side entry of group {index - 2}")
            else:
                await send_gram(index)
            if index > 0:
                await send_job(index - 1)
        if cases:
            await send_job(len(cases) - 1)
        await self.wait_until(lambda: len(self.side_writes) >= len(cases),
                              limit_per_group, "the last side entry")
        await ClockCycles(self.dut.clk, 20)

    def check(self, cases, pivot_floor, dl_power_limit):
        log = self.dut._log
        want_words, want_sides, want_hits = [], [], []
        for case in cases:
            weights = case.expected(pivot_floor, dl_power_limit)
            words, side = expected_writes(case, weights)
            want_words += words
            want_sides.append(side)
            want_hits.append(weights.pivot_hits)
        errors = compare_writes(self.ws_writes, want_words, self.side_writes, want_sides,
                                [case.label for case in cases])
        if self.hits_by_side != want_hits:
            errors.append(f"pivot_hits_o in the side entry cycles {self.hits_by_side}, "
                          f"expected {want_hits}")
        if self.stray_hits:
            errors.append(f"pivot_hits_o nonzero outside a side entry, cycles "
                          f"{self.stray_hits[:4]}")
        if self.done != len(cases):
            errors.append(f"{self.done} done pulses for {len(cases)} jobs")

        # Side entry one cycle after done, or with it for a muted group
        for index, (case, done, side) in enumerate(zip(cases, self.done_cycles,
                                                       self.side_cycles)):
            delay = 0 if case.muted else 1
            if side - done != delay:
                errors.append(f"group {index} ({case.label}): side entry {side - done} cycles "
                              f"after done_o, expected {delay}")
        if self.pending:
            errors.append(f"{len(self.pending)} engine responses never delivered")
        for line in errors[:12]:
            log.error(line)
        assert not errors, f"{len(errors)} mismatches against the model, first: {errors[0]}"
        log.info("%d groups, %d weight words, %d engine requests, %d pivot hits",
                 len(cases), len(self.ws_writes), self.requests, sum(self.hits_by_side))


def compare_writes(got_words, want_words, got_sides, want_sides, labels):
    """Weight words by address and side entries, then the order of section 10."""
    errors = []

    def key(word):
        return (word["slot"], word["group"], word["dir"], word["layer"], word["quarter"])

    got_map = {}
    for word in got_words:
        if key(word) in got_map:
            errors.append(f"weight word {key(word)} written twice")
        got_map[key(word)] = word
    want_map = {key(word): word for word in want_words}
    for address in want_map:
        if address not in got_map:
            errors.append(f"weight word {address} (slot, group, dir, layer, quarter) missing")
        elif got_map[address] != want_map[address]:
            errors.append(f"weight word {address}: "
                          f"{describe_word(got_map[address], want_map[address])}")
    for address in got_map:
        if address not in want_map:
            errors.append(f"weight word {address} not expected")
    if not errors and [key(w) for w in got_words] != [key(w) for w in want_words]:
        first = next(i for i, (a, b) in enumerate(zip(got_words, want_words)) if key(a) != key(b))
        errors.append(f"weight words out of order at write {first}: got "
                      f"{key(got_words[first])}, expected {key(want_words[first])}")

    if len(got_sides) != len(want_sides):
        errors.append(f"{len(got_sides)} side entries, expected {len(want_sides)}")
    for index, (got, want) in enumerate(zip(got_sides, want_sides)):
        if got != want:
            errors.append(f"side entry {index} ({labels[index]}): {describe_side(got, want)}")
    return errors


def describe_word(got, want):
    keys = [key for key in want if got.get(key) != want[key]]
    text = f"fields {keys} differ"
    if "data" in keys:
        got_re, got_im = num.unpack_weight_word(got["data"])
        want_re, want_im = num.unpack_weight_word(want["data"])
        text += f"; got re {got_re[:4]} im {got_im[:4]}, model re {want_re[:4]} im {want_im[:4]}"
    return text


def describe_side(got, want):
    parts = []
    for key in want:
        if got.get(key) != want[key]:
            parts.append(f"{key}: got {got.get(key)}, model {want[key]}")
    return "; ".join(parts)
