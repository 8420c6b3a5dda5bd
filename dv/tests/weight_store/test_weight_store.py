# ============================================================================
# test_weight_store.py
# Weight store write rules, clears and gain sums
# ============================================================================

import os
import random

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

BANK_FREE = 0
BANK_WRITING = 1
BANK_COMPLETE = 2
WS_READ_LATENCY = 2
GAIN_W = 24
SUM_MASK = (1 << 32) - 1

# ----------------------------------------------------------------------------
# Packing, field order of ivm_pkg from the most significant end
# ----------------------------------------------------------------------------

SIDE_FIELDS = [("muted", 1), ("own_mask", 16), ("layer_map", 64), ("dl_exp", 8),
               ("ul_exp", 128), ("collapsed", 16), ("rank", 4), ("cal_enable", 1),
               ("cal_count", 8)]
SIDE_W = sum(width for _, width in SIDE_FIELDS)
WS_WR_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("dir", 1), ("group", 7),
                ("layer", 4), ("quarter", 2), ("data", 384)]
SIDE_WR_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("group", 7), ("side", SIDE_W),
                  ("gain", 384), ("error", 384)]
DONE_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("group", 7)]
WS_RD_FIELDS = [("valid", 1), ("bank", 1), ("dir", 1), ("group", 7), ("layer", 4),
                ("quarter", 2)]
SIDE_RD_FIELDS = [("valid", 1), ("bank", 1), ("group", 7)]
SIDE_RSP_FIELDS = [("valid", 1), ("scheduled", 1), ("side", SIDE_W)]
WS_RSP_FIELDS = [("valid", 1), ("data", 384)]

# Gain sums, error sums and shared-lane flags of one bank, by stream lane
SUMS_W = 512 + 512 + 16


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_layers(values, width):
    word = 0
    for layer, value in enumerate(values):
        word |= value << (width * layer)
    return word


def identity_map():
    """Own user u on stream lane u, so active layer k and lane k agree."""
    return pack_layers(list(range(16)), 4)


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------

class StoreModel:
    """Weight store rules of the Interface Specification, sections 5.1 and 10.

    Own user u is placed on stream lane u, so the sum of active layer k is
    the sum of lane k."""

    def __init__(self, num_group, num_layer, quarters):
        self.num_group = num_group
        self.num_layer = num_layer
        self.quarters = quarters
        self.words = {}
        self.sides = [dict(), dict()]
        self.gain = [[0] * 16 for _ in range(2)]
        self.error = [[0] * 16 for _ in range(2)]

    def writing(self, banks, bank, slot):
        state, bank_slot = banks[bank]
        return state == BANK_WRITING and bank_slot == slot

    def cycle(self, banks, clear, ws_wr, side_wr):
        """Apply one cycle and return the group done pulse it causes."""
        for bank in (0, 1):
            if clear[bank]:
                self.sides[bank].clear()
                self.gain[bank] = [0] * 16
                self.error[bank] = [0] * 16
        if ws_wr and self.writing(banks, ws_wr["bank"], ws_wr["slot"]):
            key = (ws_wr["bank"], ws_wr["dir"], ws_wr["group"], ws_wr["layer"], ws_wr["quarter"])
            self.words[key] = ws_wr["data"]
        done = None
        if side_wr and self.writing(banks, side_wr["bank"], side_wr["slot"]) \
                and side_wr["group"] < self.num_group:
            bank = side_wr["bank"]
            assert side_wr["group"] not in self.sides[bank], "stimulus writes a group twice"
            self.sides[bank][side_wr["group"]] = side_wr["side"]
            side = unpack(SIDE_FIELDS, side_wr["side"])
            layers = bin(side["own_mask"] & ((1 << self.num_layer) - 1)).count("1")
            if not side["muted"]:
                for k in range(layers):
                    self.gain[bank][k] += side_wr["gains"][k]
                    self.error[bank][k] += side_wr["errors"][k]
            done = {"valid": 1, "bank": bank, "slot": side_wr["slot"],
                    "group": side_wr["group"]}
        return done


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = [(BANK_FREE, 0), (BANK_FREE, 0)]
        self.num_layer = int(os.environ.get("IVM_NUM_LAYER", "4"))
        self.quarters = int(os.environ.get("IVM_NUM_ANT", "16")) // 16
        self.num_group = 68
        self.model = StoreModel(self.num_group, self.num_layer, self.quarters)
        self.done_expect = None
        for name, fields in (("ws_wr_i", WS_WR_FIELDS), ("side_wr_i", SIDE_WR_FIELDS),
                             ("ws_rd_req_i", WS_RD_FIELDS), ("side_rd_req_i", SIDE_RD_FIELDS),
                             ("group_done_o", DONE_FIELDS), ("side_rd_rsp_o", SIDE_RSP_FIELDS),
                             ("ws_rd_rsp_o", WS_RSP_FIELDS)):
            width = sum(w for _, w in fields)
            assert len(getattr(dut, name)) == width, f"{name} is not {width} bits"
        assert len(dut.gain_sum_o) == 2 * SUMS_W

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("bank_ctrl_i", "ws_wr_i", "side_wr_i", "ws_rd_req_i", "side_rd_req_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def bank_word(self, clear):
        word = 0
        for bank in (1, 0):
            state, slot = self.banks[bank]
            word = (word << 11) | state << 9 | slot << 1 | clear[bank]
        return word

    async def cycle(self, ws_wr=None, side_wr=None, ws_rd=None, side_rd=None, clear=(0, 0)):
        """Drive one cycle, check the done pulse against the model, return the outputs."""
        dut = self.dut
        dut.bank_ctrl_i.value = self.bank_word(clear)
        dut.ws_wr_i.value = pack(WS_WR_FIELDS, dict(ws_wr, valid=1)) if ws_wr else 0
        side_word = 0
        if side_wr:
            side_word = pack(SIDE_WR_FIELDS, dict(side_wr, valid=1,
                                                   gain=pack_layers(side_wr["gains"], GAIN_W),
                                                   error=pack_layers(side_wr["errors"], GAIN_W)))
        dut.side_wr_i.value = side_word
        dut.ws_rd_req_i.value = pack(WS_RD_FIELDS, dict(ws_rd, valid=1)) if ws_rd else 0
        dut.side_rd_req_i.value = pack(SIDE_RD_FIELDS, dict(side_rd, valid=1)) if side_rd else 0
        await ReadOnly()
        seen = {
            "done": unpack(DONE_FIELDS, int(dut.group_done_o.value)),
            "ws_rsp": unpack(WS_RSP_FIELDS, int(dut.ws_rd_rsp_o.value)),
            "side_rsp": unpack(SIDE_RSP_FIELDS, int(dut.side_rd_rsp_o.value)),
            "sums": int(dut.gain_sum_o.value),
        }
        if self.done_expect:
            assert seen["done"] == self.done_expect, f"group done {seen['done']}"
        else:
            assert seen["done"]["valid"] == 0, f"unexpected group done {seen['done']}"
        self.done_expect = self.model.cycle(self.banks, clear, ws_wr, side_wr)
        await RisingEdge(dut.clk)
        return seen

    async def idle(self, count=1):
        return [await self.cycle() for _ in range(count)]

    def check_sums(self, seen):
        for bank in (0, 1):
            word = seen["sums"] >> (SUMS_W * bank)
            assert word & 0xFFFF == 0, f"bank {bank} reports a lane shared by two users"
            for layer in range(self.num_layer):
                gain = (word >> (16 + 512 + 32 * layer)) & SUM_MASK
                error = (word >> (16 + 32 * layer)) & SUM_MASK
                assert self.model.gain[bank][layer] <= SUM_MASK
                assert gain == self.model.gain[bank][layer], f"bank {bank} gain {layer}"
                assert error == self.model.error[bank][layer], f"bank {bank} error {layer}"

    async def check_words(self):
        keys = list(self.model.words)
        seen = []
        for bank, direction, group, layer, quarter in keys:
            seen.append(await self.cycle(ws_rd={"bank": bank, "dir": direction, "group": group,
                                               "layer": layer, "quarter": quarter}))
        seen += await self.idle(WS_READ_LATENCY)
        for index, key in enumerate(keys):
            response = seen[index + WS_READ_LATENCY]["ws_rsp"]
            assert response["valid"] == 1, f"no response for {key}"
            assert response["data"] == self.model.words[key], f"word {key}"
        return len(keys)

    async def check_sides(self):
        checked = 0
        for bank in (0, 1):
            for group in range(self.num_group):
                seen = [await self.cycle(side_rd={"bank": bank, "group": group})]
                seen += await self.idle(WS_READ_LATENCY)
                response = seen[WS_READ_LATENCY]["side_rsp"]
                expect = self.model.sides[bank].get(group)
                assert response["valid"] == 1
                assert response["scheduled"] == (expect is not None), f"bank {bank} group {group}"
                assert response["side"] == (expect or 0), f"bank {bank} group {group} entry"
                checked += 1
        return checked

    def side_write(self, rng, bank, slot, group, own_mask=None, muted=0, gains=None):
        layers = rng.randrange(1, self.num_layer + 1)
        own_mask = (1 << layers) - 1 if own_mask is None else own_mask
        side = pack(SIDE_FIELDS, {"muted": muted, "own_mask": own_mask,
                                  "layer_map": identity_map(), "dl_exp": rng.getrandbits(8),
                                  "ul_exp": rng.getrandbits(128), "rank": rng.randrange(9),
                                  "cal_enable": rng.getrandbits(1),
                                  "cal_count": rng.getrandbits(8)})
        gains = gains or [rng.getrandbits(GAIN_W) for _ in range(16)]
        return {"bank": bank, "slot": slot, "group": group, "side": side, "gains": gains,
                "errors": [rng.getrandbits(GAIN_W) for _ in range(16)]}


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    return bench


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def write_rules(dut):
    """Writes land only in a writing bank of their slot, at random states and slots."""
    bench = await setup(dut)
    rng = random.Random(int(os.environ.get("IVM_SEED", "5")))
    dropped = 0
    for step in range(800):
        if step % 50 == 0:
            bench.banks = [(rng.choice([BANK_FREE, BANK_WRITING, BANK_COMPLETE]),
                            rng.randrange(256)) for _ in range(2)]
        bank = rng.randrange(2)
        state, slot = bench.banks[bank]
        slot = slot if rng.random() < 0.6 else rng.randrange(256)
        ws_wr = side_wr = None
        if rng.random() < 0.7:
            ws_wr = {"bank": bank, "slot": slot, "dir": rng.randrange(2),
                     "group": rng.randrange(bench.num_group),
                     "layer": rng.randrange(bench.num_layer),
                     "quarter": rng.randrange(bench.quarters), "data": rng.getrandbits(384)}
        else:
            group = rng.randrange(bench.num_group)
            if group not in bench.model.sides[bank]:
                side_wr = bench.side_write(rng, bank, slot, group, muted=rng.random() < 0.2)
        accepted = state == BANK_WRITING and slot == bench.banks[bank][1]
        dropped += (ws_wr is not None or side_wr is not None) and not accepted
        await bench.cycle(ws_wr=ws_wr, side_wr=side_wr)
    seen = await bench.idle(2)
    bench.check_sums(seen[-1])
    assert dropped > 50, "too few writes were meant to be dropped"

    # Only a bank that holds a slot is read
    bench.banks = [(BANK_COMPLETE, slot) for _, slot in bench.banks]
    assert await bench.check_words() > 60
    assert await bench.check_sides() == 2 * bench.num_group


@cocotb.test(timeout_time=500, timeout_unit="us")
async def clear_with_side_write(dut):
    """A side write in the clear cycle lands after the clear, older groups are gone."""
    bench = await setup(dut)
    rng = random.Random(11)
    bench.banks = [(BANK_WRITING, 30), (BANK_WRITING, 31)]
    await bench.cycle(clear=(1, 1))
    for group in (1, 2, 3):
        await bench.cycle(side_wr=bench.side_write(rng, 1, 31, group))
        await bench.cycle(side_wr=bench.side_write(rng, 0, 30, group))
    seen = await bench.idle(2)
    bench.check_sums(seen[-1])
    assert bench.model.gain[1][0] > 0

    bench.banks = [(BANK_WRITING, 30), (BANK_WRITING, 40)]
    await bench.cycle(side_wr=bench.side_write(rng, 1, 40, 2), clear=(0, 1))
    seen = await bench.idle(2)
    bench.check_sums(seen[-1])
    assert sorted(bench.model.sides[1]) == [2] and sorted(bench.model.sides[0]) == [1, 2, 3]
    bench.banks = [(BANK_COMPLETE, 30), (BANK_COMPLETE, 40)]
    await bench.check_sides()
    bench.banks = [(BANK_COMPLETE, 30), (BANK_WRITING, 40)]

    await bench.cycle(clear=(0, 1))
    seen = await bench.idle(2)
    bench.check_sums(seen[-1])
    assert bench.model.sides[1] == {}
    bench.banks = [(BANK_COMPLETE, 30), (BANK_COMPLETE, 40)]
    await bench.check_sides()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def gain_sums_past_24_bits(dut):
    """Sums of full-scale gains over every group carry past bit 23 and never wrap."""
    bench = await setup(dut)
    rng = random.Random(17)
    bench.banks = [(BANK_FREE, 0), (BANK_WRITING, 8)]
    await bench.cycle(clear=(0, 1))
    full = (1 << GAIN_W) - 1
    for group in range(bench.num_group):
        gains = [full - rng.randrange(16) for _ in range(16)]
        write = bench.side_write(rng, 1, 8, group, own_mask=(1 << bench.num_layer) - 1,
                                 gains=gains)
        write["errors"] = [full] * 16
        await bench.cycle(side_wr=write)
    seen = await bench.idle(2)
    bench.check_sums(seen[-1])
    assert bench.model.gain[1][0] > 1 << (GAIN_W + 6)
    assert bench.model.error[1][0] == bench.num_group * full


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

SOURCES = ["ivm_pkg.sv", "ivm_ram_pkg.sv", "ivm_ram_1rw.sv", "ivm_weight_store.sv"]


@pytest.mark.parametrize("case", ["write_rules", "clear_with_side_write",
                                  "gain_sums_past_24_bits"])
def test_weight_store(case):
    from common import runner
    os.environ["IVM_NUM_LAYER"] = "4"
    os.environ["IVM_NUM_ANT"] = "16"
    runner.run("ivm_weight_store", "test_weight_store", SOURCES, preset="layout",
               build_name="weight_store_layout", testcase=case)
