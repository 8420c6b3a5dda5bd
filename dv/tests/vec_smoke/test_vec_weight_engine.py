# ============================================================================
# test_vec_weight_engine.py
# Engine sequencing smoke tests: load, Gram, drain and cycle counts
# ============================================================================

import collections
import pathlib
import random
import sys

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402
from vec_groups import (  # noqa: E402
    BUF_RD_REQ, BUF_READ_LATENCY, BUF_RELEASE, GRAM_ENTRY, GRAM_W, GROUP_REQ, SIDE_WR, STATUS,
    expected_gram, make_groups,
)
from vec_model import signed  # noqa: E402

RTL_SOURCES = [
    "ivm_pkg.sv",
    "ivm_fifo.sv",
    "ivm_ram_pkg.sv",
    "ivm_ram_1r1w.sv",
    "ivm_clock_gate.sv",
    "ivm_rsqrt_table.sv",
    "ivm_rsqrt.sv",
    "ivm_vec_row_file.sv",
    "ivm_vec_adder_tree.sv",
    "ivm_vec_max_tree.sv",
    "ivm_vec_lane.sv",
    "ivm_vec_engine.sv",
    "ivm_load.sv",
    "ivm_gram.sv",
    "ivm_basis_coef.sv",
    "ivm_ratio_cmp.sv",
    "ivm_orth.sv",
    "ivm_proj.sv",
    "ivm_weight_engine.sv",
]

# Timing stand-in for the solve unit, with a slow factorization
STANDIN_SOURCES = [str(HERE / "solve_standin.sv")]

# The solve unit and its sub-modules
SOLVE_SOURCES = ["ivm_num_pkg.sv", "ivm_ram_1rw.sv"] + sorted(
    path.name for pattern in ("ivm_chol*.sv", "ivm_solve*.sv")
    for path in runner.RTL.glob(pattern))

# Encoding of owner_q while solve holds the vector engine
OWNER_SOLVE = 5

# ----------------------------------------------------------------------------
# Ingest side
# ----------------------------------------------------------------------------


class EngineBench:
    """Ingest side of the engine: group offers, buffer reads and releases."""

    def __init__(self, dut, groups, num_ant):
        self.dut = dut
        self.groups = groups
        self.num_ant = num_ant
        self.errors = []
        self.cycle = 0
        self.offered = 0
        self.released = 0
        self.read_pipe = collections.deque([None] * BUF_READ_LATENCY)
        self.gram_entries = []
        self.side_writes = []
        self.events = collections.defaultdict(list)
        self.hold_after = None
        self.gaps = None

    def buffered(self, index):
        """A group reuses the entry of the group four ahead, once that one is released."""
        if index >= len(self.groups):
            return False
        earlier = sum(1 for group in self.groups[:max(index - 3, 0)] if not group["muted"])
        return self.groups[index]["muted"] or self.released >= earlier

    def group_word(self, index):
        group = self.groups[index]
        task = dict(slot=group["slot"], group=group["group"], bank=group["bank"],
                    own_mask=group["own_mask"], null_mask=group["null_mask"],
                    dl_reg=group["dl_reg"], ul_noise=group["ul_noise"])
        return GROUP_REQ.pack(valid=1, task_info=task, muted=group["muted"],
                              buf_index=group["buf_index"], group_exp=group["exp"])

    def beat_data(self, buf_index, row, beat):
        group = self.buffer[buf_index]
        word = 0
        for lane in range(16):
            value = group["rows"][row][16 * beat + lane]
            sample = (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)
            word |= sample << (32 * lane)
        return word

    async def run(self, max_cycles):
        dut = self.dut
        self.buffer = {}
        unreleased = collections.deque()
        offering = False
        while self.cycle < max_cycles:
            # Offer the next buffered group
            hold = self.hold_after is not None and self.offered >= self.hold_after
            # A gap may only start while nothing is on offer
            if self.gaps is not None and not offering:
                rng, chance = self.gaps
                hold = hold or rng.random() < chance
            if not hold and self.buffered(self.offered):
                dut.group_req_i.value = self.group_word(self.offered)
                offering = True
            else:
                dut.group_req_i.value = 0
                offering = False

            response = self.read_pipe.popleft()
            if response is None:
                dut.buf_rd_rsp_i.value = 0
            else:
                dut.buf_rd_rsp_i.value = (1 << 512) | self.beat_data(*response)

            await ReadOnly()
            if offering and dut.group_rsp_o.value.to_unsigned() & 1:
                offering = False
                group = self.groups[self.offered]
                if not group["muted"]:
                    self.buffer[group["buf_index"]] = group
                    unreleased.append(self.offered)
                self.events["offer"].append(self.cycle)
                self.offered += 1

            read = BUF_RD_REQ.unpack(dut.buf_rd_req_o.value)
            self.read_pipe.append(
                (read["buf_index"], read["row"], read["beat"]) if read["valid"] else None)
            if read["valid"]:
                group = self.buffer.get(read["buf_index"])
                present = (group["null_mask"] | group["own_mask"] << 8) if group else 0
                if not present >> read["row"] & 1:
                    self.errors.append(f"cycle {self.cycle}: read of absent row {read}")

            release = BUF_RELEASE.unpack(dut.buf_release_o.value)
            if release["valid"]:
                expected = self.groups[unreleased.popleft()]["buf_index"] if unreleased else None
                if release["buf_index"] != expected:
                    self.errors.append(f"cycle {self.cycle}: release {release} expected "
                                       f"{expected}")
                self.released += 1
                self.events["release"].append(self.cycle)

            entry = GRAM_ENTRY.unpack(dut.gram_entry.value)
            if entry["valid"]:
                self.gram_entries.append((self.cycle, entry))

            side = SIDE_WR.unpack(dut.side_wr_o.value)
            if side["valid"]:
                self.side_writes.append((self.cycle, side))

            for name, signal in (("load_start", dut.load_job), ("gram_start", dut.gram_job),
                                 ("solve_start", dut.solve_job)):
                if signal.value.to_unsigned() >> (len(signal) - 1) & 1:
                    if not self.events[name] or self.events[name][-1] != self.cycle - 1:
                        self.events[name].append(self.cycle)
            # Vector engine use while solve owns it: accepted, stalled or idle
            if int(dut.owner_q.value) == OWNER_SOLVE:
                offered = dut.solve_vop_req.value.to_unsigned() >> (len(dut.solve_vop_req) - 1)
                accepted = dut.solve_vop_rsp.value.to_unsigned() >> (len(dut.solve_vop_rsp) - 1)
                kind = "accepted" if accepted else "stalled" if offered else "idle"
                self.events["solve_" + kind].append(self.cycle)
            for name, signal in (("load_done", dut.load_done), ("gram_done", dut.gram_done),
                                 ("solve_done", dut.solve_done)):
                if signal.value:
                    self.events[name].append(self.cycle)

            await RisingEdge(dut.clk)
            self.cycle += 1
            if len(self.side_writes) == len(self.groups):
                break

    def check(self):
        """Gram entries and side writes against NumPy, group by group."""
        entries = collections.deque(self.gram_entries)
        for index, (cycle, side) in enumerate(self.side_writes):
            group = self.groups[index]
            if (side["group"], side["slot"], side["side"]["muted"]) != (
                    group["group"], group["slot"], group["muted"]):
                self.errors.append(f"side write {index}: {side['group']} expected "
                                   f"{group['group']}")
            if group["muted"]:
                continue
            expected, hdr = expected_gram(group)
            for want in expected:
                if not entries:
                    self.errors.append(f"group {index}: Gram entries missing")
                    break
                _, got = entries.popleft()
                fields = dict(row=got["row"], col=got["col"], re=signed(got["re"], GRAM_W),
                              im=signed(got["im"], GRAM_W), first=got["first"],
                              last=got["last"])
                if fields != want:
                    self.errors.append(f"group {index} entry {want['row']},{want['col']}: "
                                       f"{fields} expected {want}")
                if got["hdr"] != hdr:
                    self.errors.append(f"group {index}: header {got['hdr']} expected {hdr}")
        if len(self.side_writes) != len(self.groups):
            self.errors.append(f"{len(self.side_writes)} side writes for "
                               f"{len(self.groups)} groups")
        if entries:
            self.errors.append(f"{len(entries)} extra Gram entries")


def engine_groups(*args, **kwargs):
    """Random groups with an empty nulling set.

    The Gram entries are checked against the loaded own rows, which a
    nonempty nulling set would project first.
    """
    groups = make_groups(*args, **kwargs)
    for group in groups:
        group["null_mask"] = 0
    return groups


async def follow_activity(dut):
    """Clock enables equal to the unit activity, as the top level wires them."""
    while True:
        await FallingEdge(dut.clk)
        dut.unit_clk_en_i.value = dut.unit_active_o.value


async def start(dut):
    dut.group_req_i.value = 0
    dut.buf_rd_rsp_i.value = 0
    dut.ctrl_i.value = 0
    dut.unit_clk_en_i.value = 0
    # Reset is applied by its edge before the first clock, as the random
    # initial state may already hold it low
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    cocotb.start_soon(follow_activity(dut))
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def sizes(dut):
    num_ant = len(dut.u_vec_engine.u_row_file.data_a_o) // 36
    num_layer = 16 if num_ant == 64 else 4
    return num_ant, num_layer


def span(events, first, last):
    """Cycles from each start to the done that follows it."""
    result = []
    for begin in events[first]:
        later = [end for end in events[last] if end >= begin]
        if later:
            result.append(later[0] - begin + 1)
    return result


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_groups(dut):
    """Random masks, exponents and muted groups, with gaps in the ingest."""
    num_ant, num_layer = sizes(dut)
    rng = random.Random(21 + num_ant)
    await start(dut)
    groups = engine_groups(rng, 12, num_ant, num_layer, null_full=False, muted_chance=0.25)
    bench = EngineBench(dut, groups, num_ant)
    bench.gaps = (rng, 0.99)
    await bench.run(40000)
    bench.check()
    assert not bench.errors, "\n".join(bench.errors[:20])
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    status = STATUS.unpack(dut.status_o.value)
    assert status["busy"] == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def drain_at_slot_end(dut):
    """With no further group queued, the last group is still solved."""
    num_ant, num_layer = sizes(dut)
    rng = random.Random(5)
    await start(dut)
    groups = engine_groups(rng, 3, num_ant, num_layer, own_full=True)
    bench = EngineBench(dut, groups, num_ant)
    bench.hold_after = 3
    await bench.run(20000)
    bench.check()
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert len(bench.side_writes) == 3


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_mid_group(dut):
    """A reset in the middle of a group leaves no trace in the groups after it."""
    num_ant, num_layer = sizes(dut)
    rng = random.Random(17)
    await start(dut)
    groups = engine_groups(rng, 3, num_ant, num_layer, own_full=True)
    bench = EngineBench(dut, groups, num_ant)
    await bench.run(rng.randint(30, 200))

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.group_req_i.value = 0
    dut.buf_rd_rsp_i.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    groups = engine_groups(rng, 4, num_ant, num_layer, muted_chance=0.25)
    bench = EngineBench(dut, groups, num_ant)
    await bench.run(40000)
    bench.check()
    assert not bench.errors, "\n".join(bench.errors[:20])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def steady_state_cycles(dut):
    """Cycles per group with every group buffered, at full masks."""
    num_ant, num_layer = sizes(dut)
    rng = random.Random(9)
    await start(dut)
    count = 10
    groups = engine_groups(rng, count, num_ant, num_layer, own_full=True)
    bench = EngineBench(dut, groups, num_ant)
    await bench.run(60000)
    bench.check()
    assert not bench.errors, "\n".join(bench.errors[:20])

    events = bench.events
    load = span(events, "load_start", "load_done")
    gram = span(events, "gram_start", "gram_done")
    solve = span(events, "solve_start", "solve_done")
    starts = events["load_start"]
    period = [b - a for a, b in zip(starts[3:], starts[4:])]
    dut._log.info("load %s", load)
    dut._log.info("gram %s", gram)
    dut._log.info("solve %s", solve)
    dut._log.info("group period %s", period)
    dut._log.info("steady state: load %d, gram %d, solve %d, period %d cycles per group",
                  load[-2], gram[-2], solve[-2], period[-1])
    assert len(set(period)) == 1, "no steady state reached"

    # Engine use over the last solve
    begin = events["solve_start"][-2]
    end = begin + solve[-2]
    use = {kind: sum(1 for cycle in events["solve_" + kind] if begin <= cycle < end)
           for kind in ("accepted", "stalled", "idle")}
    dut._log.info("last steady solve: %d ops accepted, %d cycles stalled on rows, "
                  "%d cycles without a request", use["accepted"], use["stalled"], use["idle"])


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------


def test_weight_engine_standin():
    """Slow stand-in factorization at the layout preset: drain and factor_ready paths."""
    runner.run("ivm_weight_engine", "test_vec_weight_engine", RTL_SOURCES + STANDIN_SOURCES,
               preset="layout", build_name="vec_weight_engine_standin",
               plusargs=("+factor_cycles=300", "+solve_cycles=40"))


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_weight_engine(preset):
    """The engine with its own solve unit. The full preset gives the cycle figures."""
    sources = RTL_SOURCES[:1] + SOLVE_SOURCES + RTL_SOURCES[1:]
    runner.run("ivm_weight_engine", "test_vec_weight_engine", sources, preset=preset,
               build_name=f"vec_weight_engine_{preset}")
