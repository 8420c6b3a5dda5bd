# ============================================================================
# test_ws_smoke.py
# Weight store smoke tests
# ============================================================================

import pathlib
import random
import sys

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = ["ivm_pkg.sv", "ivm_ram_pkg.sv", "ivm_ram_1rw.sv", "ivm_weight_store.sv"]

BANK_FREE = 0
BANK_WRITING = 1
BANK_COMPLETE = 2
DIR_DL = 0
DIR_UL = 1
WS_READ_LATENCY = 2

# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------

SIDE_FIELDS = [("muted", 1), ("own_mask", 16), ("layer_map", 64), ("dl_exp", 8),
               ("ul_exp", 8), ("collapsed", 16), ("rank", 4)]
WS_WR_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("dir", 1), ("group", 7),
                ("layer", 4), ("quarter", 2), ("data", 384)]
SIDE_WR_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("group", 7), ("side", 117),
                  ("gain", 384), ("error", 384)]
DONE_FIELDS = [("valid", 1), ("bank", 1), ("slot", 8), ("group", 7)]
WS_RD_FIELDS = [("valid", 1), ("bank", 1), ("dir", 1), ("group", 7), ("layer", 4),
                ("quarter", 2)]
SIDE_RD_FIELDS = [("valid", 1), ("bank", 1), ("group", 7)]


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


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = [(BANK_FREE, 0), (BANK_FREE, 0)]
        preset = runner.PRESETS[cocotb.plusargs["preset"]]
        self.num_layer = preset[1]
        self.words_per_layer = preset[0] // 16

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("bank_ctrl_i", "ws_wr_i", "side_wr_i", "ws_rd_req_i", "side_rd_req_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def bank_word(self, clear=(0, 0)):
        word = 0
        for bank in (1, 0):
            state, slot = self.banks[bank]
            word = (word << 11) | state << 9 | slot << 1 | clear[bank]
        return word

    async def cycle(self, ws_wr=None, side_wr=None, ws_rd=None, side_rd=None, clear=(0, 0)):
        """Drive one cycle and return the outputs seen in it."""
        dut = self.dut
        dut.bank_ctrl_i.value = self.bank_word(clear)
        dut.ws_wr_i.value = pack(WS_WR_FIELDS, dict(ws_wr, valid=1)) if ws_wr else 0
        dut.side_wr_i.value = pack(SIDE_WR_FIELDS, dict(side_wr, valid=1)) if side_wr else 0
        dut.ws_rd_req_i.value = pack(WS_RD_FIELDS, dict(ws_rd, valid=1)) if ws_rd else 0
        dut.side_rd_req_i.value = pack(SIDE_RD_FIELDS, dict(side_rd, valid=1)) if side_rd else 0
        await ReadOnly()
        seen = {
            "done": unpack(DONE_FIELDS, int(dut.group_done_o.value)),
            "ws_rsp": int(dut.ws_rd_rsp_o.value),
            "side_rsp": int(dut.side_rd_rsp_o.value),
            "sums": int(dut.gain_sum_o.value),
            "cs": int(dut.ws_ram_read.value) | int(dut.ws_ram_write.value)
            | int(dut.side_ram_read.value) | int(dut.side_ram_write.value),
        }
        await RisingEdge(dut.clk)
        return seen

    async def idle(self, count=1):
        seen = []
        for _ in range(count):
            seen.append(await self.cycle())
        return seen

    async def read_word(self, bank, direction, group, layer, quarter):
        request = {"bank": bank, "dir": direction, "group": group, "layer": layer,
                   "quarter": quarter}
        seen = [await self.cycle(ws_rd=request)]
        seen += await self.idle(WS_READ_LATENCY)
        for index in range(WS_READ_LATENCY):
            assert seen[index]["ws_rsp"] >> 384 == 0, "weight response early"
        assert seen[WS_READ_LATENCY]["ws_rsp"] >> 384 == 1, "weight response late"
        return seen[WS_READ_LATENCY]["ws_rsp"] & ((1 << 384) - 1)

    async def read_side(self, bank, group):
        seen = [await self.cycle(side_rd={"bank": bank, "group": group})]
        seen += await self.idle(WS_READ_LATENCY)
        for index in range(WS_READ_LATENCY):
            assert seen[index]["side_rsp"] >> 118 == 0, "side response early"
        response = seen[WS_READ_LATENCY]["side_rsp"]
        assert response >> 118 == 1, "side response late"
        return response >> 117 & 1, response & ((1 << 117) - 1)


def sums_of(seen, bank):
    word = seen["sums"] >> (1024 * bank)
    gains = [(word >> (512 + 32 * layer)) & 0xFFFFFFFF for layer in range(16)]
    errors = [(word >> (32 * layer)) & 0xFFFFFFFF for layer in range(16)]
    return gains, errors


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    return bench


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_rules_and_reads(dut):
    """Writes land only in a writing bank of their slot, reads answer after two cycles."""
    bench = await setup(dut)
    rng = random.Random(3)
    quarters = bench.words_per_layer
    layers = bench.num_layer
    seen = await bench.idle(3)
    assert all(s["cs"] == 0 for s in seen), "RAM selected while idle"

    bench.banks = [(BANK_WRITING, 20), (BANK_WRITING, 21)]
    words = {}
    for bank, slot in ((0, 20), (1, 21)):
        for direction in (DIR_DL, DIR_UL):
            for group in (0, 33, 67):
                layer = rng.randrange(layers)
                quarter = rng.randrange(quarters)
                data = rng.getrandbits(384)
                words[(bank, direction, group, layer, quarter)] = data
                await bench.cycle(ws_wr={"bank": bank, "slot": slot, "dir": direction,
                                         "group": group, "layer": layer,
                                         "quarter": quarter, "data": data})
    side = {"muted": 0, "own_mask": 0b11, "layer_map": 0x10, "dl_exp": 0xFB, "ul_exp": 3,
            "collapsed": 0, "rank": 2}
    seen = await bench.cycle(side_wr={"bank": 0, "slot": 20, "group": 33,
                                      "side": pack(SIDE_FIELDS, side)})
    assert seen["done"]["valid"] == 0
    seen = await bench.cycle()
    assert seen["done"] == {"valid": 1, "bank": 0, "slot": 20, "group": 33}
    seen = await bench.cycle()
    assert seen["done"]["valid"] == 0

    # Dropped: wrong slot, wrong bank for the slot, bank complete
    first = next(iter(words))
    bank, direction, group, layer, quarter = first
    await bench.cycle(ws_wr={"bank": bank, "slot": 19, "dir": direction, "group": group,
                             "layer": layer, "quarter": quarter, "data": 1})
    await bench.cycle(ws_wr={"bank": 1 - bank, "slot": 20 + bank, "dir": direction,
                             "group": group, "layer": layer, "quarter": quarter, "data": 2})
    seen = await bench.cycle(side_wr={"bank": 1, "slot": 20, "group": 5, "side": 0})
    seen = await bench.cycle()
    assert seen["done"]["valid"] == 0
    bench.banks = [(BANK_COMPLETE, 20), (BANK_COMPLETE, 21)]
    await bench.cycle(ws_wr={"bank": bank, "slot": 20 + bank, "dir": direction, "group": group,
                             "layer": layer, "quarter": quarter, "data": 3})
    seen = await bench.cycle(side_wr={"bank": 0, "slot": 20, "group": 6, "side": 0})
    seen = await bench.cycle()
    assert seen["done"]["valid"] == 0

    for key, data in words.items():
        assert await bench.read_word(*key) == data, f"word {key}"
    scheduled, entry = await bench.read_side(0, 33)
    assert scheduled == 1 and unpack(SIDE_FIELDS, entry) == side
    for bank, group in ((0, 6), (1, 5), (1, 33), (0, 0)):
        scheduled, _ = await bench.read_side(bank, group)
        assert scheduled == 0, f"bank {bank} group {group} scheduled"

    # Back-to-back reads, one per cycle
    keys = list(words)
    seen = []
    for key in keys:
        bank, direction, group, layer, quarter = key
        seen.append(await bench.cycle(ws_rd={"bank": bank, "dir": direction, "group": group,
                                             "layer": layer, "quarter": quarter}))
    seen += await bench.idle(WS_READ_LATENCY)
    for index, key in enumerate(keys):
        response = seen[index + WS_READ_LATENCY]["ws_rsp"]
        assert response >> 384 == 1 and response & ((1 << 384) - 1) == words[key]
    seen = await bench.idle(2)
    assert all(s["cs"] == 0 for s in seen), "RAM selected while idle"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def every_word_distinct(dut):
    """Every layer and quarter of the first and last group holds its own word."""
    bench = await setup(dut)
    bench.banks = [(BANK_FREE, 0), (BANK_WRITING, 40)]
    words = {}
    for group in (0, 1, 67):
        for layer in range(bench.num_layer):
            for quarter in range(bench.words_per_layer):
                for direction in (DIR_DL, DIR_UL):
                    data = (group << 16 | layer << 8 | quarter << 4 | direction) * 0x1_0001
                    words[(1, direction, group, layer, quarter)] = data
                    await bench.cycle(ws_wr={"bank": 1, "slot": 40, "dir": direction,
                                             "group": group, "layer": layer,
                                             "quarter": quarter, "data": data})
    bench.banks = [(BANK_FREE, 0), (BANK_COMPLETE, 40)]
    keys = list(words)
    seen = []
    for bank, direction, group, layer, quarter in keys:
        seen.append(await bench.cycle(ws_rd={"bank": bank, "dir": direction, "group": group,
                                             "layer": layer, "quarter": quarter}))
    seen += await bench.idle(WS_READ_LATENCY)
    for index, key in enumerate(keys):
        response = seen[index + WS_READ_LATENCY]["ws_rsp"]
        assert response >> 384 == 1 and response & ((1 << 384) - 1) == words[key], f"{key}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def gain_sums_and_clear(dut):
    """Sums count the active layers of unmuted groups, and clear with the bank."""
    bench = await setup(dut)
    layers = bench.num_layer
    bench.banks = [(BANK_FREE, 0), (BANK_WRITING, 8)]
    await bench.cycle(clear=(0, 1))

    def side_write(group, own_mask, muted, gain_base, error_base):
        gains = [gain_base + layer for layer in range(16)]
        errors = [error_base + 2 * layer for layer in range(16)]
        side = pack(SIDE_FIELDS, {"muted": muted, "own_mask": own_mask})
        return {"bank": 1, "slot": 8, "group": group, "side": side,
                "gain": pack_layers(gains, 24), "error": pack_layers(errors, 24)}

    await bench.cycle(side_wr=side_write(1, 0b0101, 0, 1000, 50))
    await bench.cycle(side_wr=side_write(2, 0b0011, 0, 0xFFFFF0, 7))
    await bench.cycle(side_wr=side_write(3, 0b1111, 1, 500, 500))
    seen = await bench.cycle()
    gains, errors = sums_of(seen, 1)
    # Groups 1 and 2 carry two layers each, group 3 is muted
    expect_gain = [1000 + 0xFFFFF0, 1001 + 0xFFFFF1] + [0] * 14
    expect_error = [50 + 7, 52 + 9] + [0] * 14
    assert gains[:layers] == expect_gain[:layers]
    assert errors[:layers] == expect_error[:layers]
    assert sums_of(seen, 0) == ([0] * 16, [0] * 16)

    # A write in the clear cycle is kept, older groups are gone
    seen = await bench.cycle(side_wr=side_write(4, 0b0010, 0, 9, 4), clear=(0, 1))
    seen = await bench.cycle()
    gains, errors = sums_of(seen, 1)
    assert gains[:layers] == ([9] + [0] * 15)[:layers]
    assert errors[:layers] == ([4] + [0] * 15)[:layers]
    for group, expect in ((1, 0), (2, 0), (3, 0), (4, 1)):
        scheduled, _ = await bench.read_side(1, group)
        assert scheduled == expect, f"group {group}"

    seen = await bench.cycle(clear=(0, 1))
    seen = await bench.cycle()
    assert sums_of(seen, 1) == ([0] * 16, [0] * 16)
    scheduled, _ = await bench.read_side(1, 4)
    assert scheduled == 0


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["layout", "full"])
def test_ws_smoke(preset):
    runner.run(
        "ivm_weight_store",
        "test_ws_smoke",
        SOURCES,
        preset=preset,
        build_name=f"ws_smoke_{preset}",
        plusargs=[f"+preset={preset}"],
    )
