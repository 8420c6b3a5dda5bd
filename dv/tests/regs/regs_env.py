# ============================================================================
# regs_env.py
# Register test environment, spec tables and bus access
# ============================================================================

import json
import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

CORE_PERIOD_PS = 2713

OKAY = 0
SLVERR = 2

# ----------------------------------------------------------------------------
# Register map, typed in from the Interface Specification, section 3
# ----------------------------------------------------------------------------

# name: (offset, access, reset, writable bits)
SPEC_REGS = {
    "ID": (0x000, "RO", 0x4956_0100, 0),
    "BUILD": (0x004, "RO", None, 0),
    "CTRL": (0x008, "RW", 0, 0x0000_0001),
    "STATUS": (0x00C, "RO", 0, 0),
    "GROUP_ACTIVE": (0x010, "RW", 68, 0x0000_007F),
    "RANK_THRESHOLD": (0x014, "RW", 0x0100, 0x0000_FFFF),
    "COLLAPSE_RATIO": (0x018, "RW", 0x0100, 0x0000_FFFF),
    "PIVOT_FLOOR": (0x01C, "RW", 0x0000_0100, 0xFFFF_FFFF),
    "DL_POWER_LIMIT": (0x020, "RW", 0x4000, 0x0000_FFFF),
    "WATCHDOG": (0x024, "RW", 0x00_4000, 0x00FF_FFFF),
    "SLOT_STATUS": (0x028, "RO", 0, 0),
    "SLOT_TIMEOUT": (0x02C, "RW", 0x005A_0000, 0x0FFF_FFFF),
    "IRQ_ENABLE": (0x030, "RW", 0, 0x0000_000F),
    "IRQ_STATUS": (0x034, "W1C", 0, 0),
    "ERR_STATUS": (0x040, "W1C", 0, 0),
    "ERR_FIRST": (0x044, "RO", 0, 0),
    "ERR_COUNT": (0x048, "RC", 0, 0),
    "CNT_BASIS_SAT": (0x04C, "RC", 0, 0),
    "CNT_LATE_JOB": (0x050, "RC", 0, 0),
    "CNT_DESC_REJECT": (0x054, "RC", 0, 0),
    "CNT_GROUP_MALFORMED": (0x058, "RC", 0, 0),
    "CNT_RANK_DROP": (0x05C, "RC", 0, 0),
    "CNT_LAYER_COLLAPSE": (0x060, "RC", 0, 0),
    "CNT_PIVOT_FLOOR": (0x064, "RC", 0, 0),
    "CNT_SATURATION": (0x068, "RC", 0, 0),
    "CNT_SOLVE_SAT": (0x06C, "RC", 0, 0),
    "DESC_PUSH": (0x240, "WO", 0, 0),
    "DESC_LEVEL": (0x244, "RO", 0, 0),
}
for _p in range(8):
    SPEC_REGS[f"SAT_ANT({_p})"] = (0x100 + 4 * _p, "RC", 0, 0)
for _i in range(16):
    SPEC_REGS[f"SAT_LANE({_i})"] = (0x140 + 4 * _i, "RC", 0, 0)
    SPEC_REGS[f"SINR({_i})"] = (0x180 + 4 * _i, "RO", 0, 0)
for _w in range(16):
    SPEC_REGS[f"DESC_DATA({_w})"] = (0x200 + 4 * _w, "RW", 0, 0xFFFF_FFFF)

# Calibration registers, kept apart from the table above because a write
# can commit the table or be refused. CAL_COEF(a) exists for a < NUM_ANT.
SPEC_CAL = {
    "CAL_CTRL": (0x260, "RW", 0, 0x0000_0001),
    "CAL_STATUS": (0x264, "RO", 0, 0),
}
CAL_COEF_BASE = 0x300
CAL_ONE = 0x0000_4000
CAL_MAG_LIMIT = 1 << 28

# Offsets that the map leaves out, answered SLVERR
UNMAPPED = [0x038, 0x03C, 0x0FC, 0x120, 0x13C,
            0x1C0, 0x1FC, 0x248, 0x25C, 0x268, 0x2FC, 0x400, 0xFFC]

# Field macros of the register header and their values from the same
# sections: shifts, masks in place, reset values, codes and descriptor layout
SPEC_FIELDS = {
    "IVM_ID_VALUE": 0x4956_0100,
    "IVM_ID_BLOCK_SHIFT": 16, "IVM_ID_BLOCK_MASK": 0xFFFF_0000,
    "IVM_ID_MAJOR_SHIFT": 8, "IVM_ID_MAJOR_MASK": 0x0000_FF00,
    "IVM_ID_MINOR_SHIFT": 0, "IVM_ID_MINOR_MASK": 0x0000_00FF,
    "IVM_GROUP_ACTIVE_RESET": 68,
    "IVM_RANK_THRESHOLD_RESET": 0x0100,
    "IVM_COLLAPSE_RATIO_RESET": 0x0100,
    "IVM_PIVOT_FLOOR_RESET": 0x0100,
    "IVM_DL_POWER_LIMIT_RESET": 0x4000,
    "IVM_WATCHDOG_RESET": 0x4000,
    "IVM_SLOT_TIMEOUT_RESET": 0x005A_0000,
    "IVM_COUNTER_MAX": 0xFFFF_FFFF,
    "IVM_DESC_WORDS": 16,
    "IVM_DESC_QUEUE_DEPTH": 16,
    "IVM_BUILD_NUM_ANT_SHIFT": 0, "IVM_BUILD_NUM_ANT_MASK": 0x0000_00FF,
    "IVM_BUILD_NUM_LAYER_SHIFT": 8, "IVM_BUILD_NUM_LAYER_MASK": 0x0000_FF00,
    "IVM_BUILD_NUM_NULL_SHIFT": 16, "IVM_BUILD_NUM_NULL_MASK": 0x000F_0000,
    "IVM_BUILD_NUM_GROUP_SHIFT": 20, "IVM_BUILD_NUM_GROUP_MASK": 0x07F0_0000,
    "IVM_BUILD_NUM_COLUMN_SHIFT": 28, "IVM_BUILD_NUM_COLUMN_MASK": 0x7000_0000,
    "IVM_BUILD_WEIGHTS_ONLY_SHIFT": 31, "IVM_BUILD_WEIGHTS_ONLY_MASK": 0x8000_0000,
    "IVM_CTRL_ENABLE_SHIFT": 0, "IVM_CTRL_ENABLE_MASK": 0x1,
    "IVM_STATUS_QUEUE_LEVEL_SHIFT": 0, "IVM_STATUS_QUEUE_LEVEL_MASK": 0x1F,
    "IVM_STATUS_QUEUE_FULL_SHIFT": 5, "IVM_STATUS_QUEUE_FULL_MASK": 0x20,
    "IVM_STATUS_BANK0_STATE_SHIFT": 6, "IVM_STATUS_BANK0_STATE_MASK": 0xC0,
    "IVM_STATUS_BANK1_STATE_SHIFT": 8, "IVM_STATUS_BANK1_STATE_MASK": 0x300,
    "IVM_STATUS_DL_BANK_VALID_SHIFT": 10, "IVM_STATUS_DL_BANK_VALID_MASK": 0x400,
    "IVM_STATUS_DL_BANK_SHIFT": 11, "IVM_STATUS_DL_BANK_MASK": 0x800,
    "IVM_STATUS_UL_BANK_VALID_SHIFT": 12, "IVM_STATUS_UL_BANK_VALID_MASK": 0x1000,
    "IVM_STATUS_UL_BANK_SHIFT": 13, "IVM_STATUS_UL_BANK_MASK": 0x2000,
    "IVM_STATUS_ENGINE_BUSY_SHIFT": 14, "IVM_STATUS_ENGINE_BUSY_MASK": 0x4000,
    "IVM_BANK_FREE": 0, "IVM_BANK_WRITING": 1, "IVM_BANK_COMPLETE": 2,
    "IVM_GROUP_ACTIVE_MASK": 0x7F,
    "IVM_RANK_THRESHOLD_MASK": 0xFFFF,
    "IVM_COLLAPSE_RATIO_MASK": 0xFFFF,
    "IVM_PIVOT_FLOOR_MASK": 0xFFFF_FFFF,
    "IVM_DL_POWER_LIMIT_MASK": 0xFFFF,
    "IVM_WATCHDOG_MASK": 0xFF_FFFF,
    "IVM_SLOT_TIMEOUT_MASK": 0x0FFF_FFFF,
    "IVM_SLOT_STATUS_BANK0_SLOT_SHIFT": 0, "IVM_SLOT_STATUS_BANK0_SLOT_MASK": 0xFF,
    "IVM_SLOT_STATUS_BANK1_SLOT_SHIFT": 8, "IVM_SLOT_STATUS_BANK1_SLOT_MASK": 0xFF00,
    "IVM_SLOT_STATUS_DL_SLOT_SHIFT": 16, "IVM_SLOT_STATUS_DL_SLOT_MASK": 0xFF_0000,
    "IVM_SLOT_STATUS_UL_SLOT_SHIFT": 24, "IVM_SLOT_STATUS_UL_SLOT_MASK": 0xFF00_0000,
    "IVM_IRQ_ERROR_MASK": 0x1, "IVM_IRQ_SLOT_READY_MASK": 0x2,
    "IVM_IRQ_DL_SWAP_MASK": 0x4, "IVM_IRQ_UL_SWAP_MASK": 0x8, "IVM_IRQ_ALL_MASK": 0xF,
    "IVM_ERR_STATUS_MASK": 0x3FFE,
    "IVM_ERR_FIRST_CODE_SHIFT": 0, "IVM_ERR_FIRST_CODE_MASK": 0xF,
    "IVM_ERR_FIRST_SLOT_SHIFT": 8, "IVM_ERR_FIRST_SLOT_MASK": 0xFF00,
    "IVM_ERR_FIRST_GROUP_SHIFT": 16, "IVM_ERR_FIRST_GROUP_MASK": 0x7F_0000,
    "IVM_ERR_FIRST_VALID_SHIFT": 31, "IVM_ERR_FIRST_VALID_MASK": 0x8000_0000,
    "IVM_SINR_VALUE_SHIFT": 0, "IVM_SINR_VALUE_MASK": 0xFF,
    "IVM_SINR_VALID_SHIFT": 8, "IVM_SINR_VALID_MASK": 0x100, "IVM_SINR_NONE": 0x80,
    "IVM_DESC_LEVEL_SHIFT": 0, "IVM_DESC_LEVEL_MASK": 0x1F,
    "IVM_ERR_NONE": 0, "IVM_ERR_LATE_JOB": 1, "IVM_ERR_DESC_REJECT": 2,
    "IVM_ERR_QUEUE_FULL": 3, "IVM_ERR_GROUP_MALFORMED": 4, "IVM_ERR_GROUP_ORDER": 5,
    "IVM_ERR_SYMBOL_LENGTH": 6, "IVM_ERR_PORT_MISMATCH": 7, "IVM_ERR_STALE_SLOT": 8,
    "IVM_ERR_SYMBOL_COUNT": 9, "IVM_ERR_WATCHDOG": 10, "IVM_ERR_AXI": 11,
    "IVM_ERR_CAL_RANGE": 12, "IVM_ERR_CAL_PENDING": 13,
    "IVM_CAL_CTRL_ENABLE_SHIFT": 0, "IVM_CAL_CTRL_ENABLE_MASK": 0x1,
    "IVM_CAL_CTRL_COMMIT_SHIFT": 1, "IVM_CAL_CTRL_COMMIT_MASK": 0x2,
    "IVM_CAL_STATUS_PENDING_SHIFT": 0, "IVM_CAL_STATUS_PENDING_MASK": 0x1,
    "IVM_CAL_STATUS_COUNT_SHIFT": 8, "IVM_CAL_STATUS_COUNT_MASK": 0xFF00,
    "IVM_CAL_STATUS_DL_COUNT_SHIFT": 16, "IVM_CAL_STATUS_DL_COUNT_MASK": 0xFF_0000,
    "IVM_CAL_STATUS_UL_COUNT_SHIFT": 24, "IVM_CAL_STATUS_UL_COUNT_MASK": 0xFF00_0000,
    "IVM_CAL_COEF_I_SHIFT": 0, "IVM_CAL_COEF_I_MASK": 0xFFFF,
    "IVM_CAL_COEF_Q_SHIFT": 16, "IVM_CAL_COEF_Q_MASK": 0xFFFF_0000,
    "IVM_CAL_COEF_RESET": 0x4000, "IVM_CAL_FRAC": 14, "IVM_CAL_MAG_LIMIT": 1 << 28,
    "IVM_CAL_COEF_WORDS": 64,
    "IVM_DESC_W0_SLOT_SHIFT": 0, "IVM_DESC_W0_SLOT_MASK": 0xFF,
    "IVM_DESC_W0_END_OF_SLOT_SHIFT": 8, "IVM_DESC_W0_END_OF_SLOT_MASK": 0x100,
    "IVM_DESC_W0_FIRST_GROUP_SHIFT": 16, "IVM_DESC_W0_FIRST_GROUP_MASK": 0x7F_0000,
    "IVM_DESC_W0_LAST_GROUP_SHIFT": 24, "IVM_DESC_W0_LAST_GROUP_MASK": 0x7F00_0000,
    "IVM_DESC_W1_OWN_MASK_SHIFT": 0, "IVM_DESC_W1_OWN_MASK_MASK": 0xFFFF,
    "IVM_DESC_W1_NULL_MASK_SHIFT": 16, "IVM_DESC_W1_NULL_MASK_MASK": 0xFF_0000,
    "IVM_DESC_W2_DL_REG": 2, "IVM_DESC_W3_UL_NOISE": 3,
    "IVM_DESC_W6_NUM_DL_SYMBOLS_SHIFT": 0, "IVM_DESC_W6_NUM_DL_SYMBOLS_MASK": 0xFF,
    "IVM_DESC_W6_NUM_UL_SYMBOLS_SHIFT": 8, "IVM_DESC_W6_NUM_UL_SYMBOLS_MASK": 0xFF00,
    "IVM_DESC_W8_DEST_ADDR_LO": 8, "IVM_DESC_W9_DEST_ADDR_HI": 9,
}
for _u in range(16):
    SPEC_FIELDS[f"IVM_DESC_LAYER_MAP_WORD({_u})"] = 4 + _u // 8
    SPEC_FIELDS[f"IVM_DESC_LAYER_MAP_SHIFT({_u})"] = 4 * (_u % 8)
for _a in range(64):
    SPEC_FIELDS[f"IVM_REG_CAL_COEF({_a})"] = 0x300 + 4 * _a
for _c in range(14):
    SPEC_FIELDS[f"IVM_ERR_STATUS_BIT({_c})"] = 1 << _c

PRESETS = {
    "full": dict(NUM_ANT=64, NUM_LAYER=16, NUM_NULL=8, NUM_GROUP=68, NUM_COLUMN=6),
    "layout": dict(NUM_ANT=16, NUM_LAYER=4, NUM_NULL=8, NUM_GROUP=68, NUM_COLUMN=2),
}


def build_value(preset, weights_only=0):
    cfg = PRESETS[preset]
    return (cfg["NUM_ANT"] | cfg["NUM_LAYER"] << 8 | cfg["NUM_NULL"] << 16
            | cfg["NUM_GROUP"] << 20 | cfg["NUM_COLUMN"] << 28 | weights_only << 31)


# Error codes, section 9
ERR = dict(LATE_JOB=1, DESC_REJECT=2, QUEUE_FULL=3, GROUP_MALFORMED=4, GROUP_ORDER=5,
           SYMBOL_LENGTH=6, PORT_MISMATCH=7, STALE_SLOT=8, SYMBOL_COUNT=9,
           WATCHDOG=10, AXI=11, CAL_RANGE=12, CAL_PENDING=13)

IRQ_ERROR = 1 << 0
IRQ_SLOT_READY = 1 << 1
IRQ_DL_SWAP = 1 << 2
IRQ_UL_SWAP = 1 << 3

# ----------------------------------------------------------------------------
# Struct packing, fields from the most significant down as in ivm_pkg
# ----------------------------------------------------------------------------

ERR_FIELDS = [("err_valid", 1), ("err_code", 4), ("err_slot", 8), ("err_group", 7)]

SEQ_FIELDS = ERR_FIELDS + [
    ("late_job", 1), ("desc_reject", 1), ("slot_ready", 1), ("dl_swap", 1), ("ul_swap", 1),
    ("queue_level", 5), ("bank_state1", 2), ("bank_state0", 2), ("bank_slot1", 8),
    ("bank_slot0", 8), ("dl_bank_valid", 1), ("dl_bank", 1), ("ul_bank_valid", 1),
    ("ul_bank", 1), ("dl_slot", 8), ("ul_slot", 8), ("cal_take", 1), ("cal_count", 8),
    ("dl_cal_count", 8), ("ul_cal_count", 8)]
INGEST_FIELDS = ERR_FIELDS + [("malformed", 1)]
ENGINE_FIELDS = [("busy", 1), ("rank_drops", 4), ("collapsed_layers", 5), ("pivot_hits", 6),
                 ("solve_sat", 1), ("basis_sat", 1), ("cal_loaded", 1)]
APPLY_FIELDS = ERR_FIELDS + [("sat_ant", 8), ("sat_layer", 16), ("sinr_valid", 1),
                             ("sinr", 128)]
PUSH_RSP_FIELDS = [("ready", 1), ("level", 5)]
CTRL_FIELDS = [("enable", 1), ("num_group_active", 7), ("rank_threshold", 16),
               ("collapse_ratio", 16), ("pivot_floor", 32), ("dl_power_limit", 16),
               ("watchdog_limit", 24), ("slot_timeout", 28)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def width(fields):
    return sum(w for _, w in fields)


def sinr_vector(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & 0xFF) << (8 * lane)
    return word


def err_fields(code, slot, group):
    return dict(err_valid=1, err_code=code, err_slot=slot, err_group=group)


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------

def load_header():
    with open(os.environ["IVM_REGS_HEADER_JSON"]) as handle:
        return json.load(handle)


class RegsEnv:
    def __init__(self, dut):
        self.dut = dut
        self.header = load_header()
        self.bus_period_ps = int(cocotb.plusargs.get("axil_period_ps", "10000"))
        self.preset = cocotb.plusargs.get("preset", "full")
        self.weights_only = int(cocotb.plusargs.get("weights_only", "0"))
        self.status = {
            "seq": {}, "ingest": {}, "engine": {}, "apply": {},
            "push_rsp": {"ready": 1, "level": 0},
        }
        self.handles = {
            "seq": (dut.seq_status, SEQ_FIELDS),
            "ingest": (dut.ingest_status, INGEST_FIELDS),
            "engine": (dut.engine_status, ENGINE_FIELDS),
            "apply": (dut.apply_status, APPLY_FIELDS),
            "push_rsp": (dut.desc_push_rsp, PUSH_RSP_FIELDS),
        }
        for handle, fields in self.handles.values():
            assert len(handle) == width(fields), f"{handle._name} width {len(handle)}"
        self.pushes = []
        self.core_requests = 0
        self.axil = None

    def offset(self, name):
        return self.header[name]

    # ------------------------------------------------------------------------
    # Clocks and resets

    async def start(self, master=True):
        dut = self.dut
        dut.s_axil_aresetn.value = 0
        dut.core_rst_n.value = 0
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        self.drive_all()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CORE_PERIOD_PS, unit="ps",
                                period_high=CORE_PERIOD_PS // 2).start())
        cocotb.start_soon(Clock(dut.s_axil_aclk, self.bus_period_ps, unit="ps").start())
        if master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.s_axil_aclk,
                                      dut.s_axil_aresetn, reset_active_level=False)
        await ClockCycles(dut.s_axil_aclk, 4)
        await ClockCycles(dut.clk, 4)
        dut.core_rst_n.value = 1
        dut.s_axil_aresetn.value = 1
        cocotb.start_soon(self.watch_core())
        await ClockCycles(dut.s_axil_aclk, 4)

    async def watch_core(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.rst_n.value) and (int(dut.desc_push.value) >> 512) & 1:
                self.pushes.append(int(dut.desc_push.value) & ((1 << 512) - 1))
            if int(dut.rst_n.value) and int(dut.reg_req.value) >> 49 & 1:
                self.core_requests += 1

    # ------------------------------------------------------------------------
    # Status inputs

    def drive(self, unit):
        handle, fields = self.handles[unit]
        handle.value = pack(fields, self.status[unit])

    def drive_all(self):
        for unit in self.handles:
            self.drive(unit)

    def set_status(self, unit, **values):
        self.status[unit].update(values)
        self.drive(unit)

    async def pulse(self, cycles=1, **units):
        """Hold the given fields for some core cycles, then put the levels back."""
        await FallingEdge(self.dut.clk)
        saved = {}
        for unit, values in units.items():
            saved[unit] = dict(self.status[unit])
            self.status[unit].update(values)
            self.drive(unit)
        await ClockCycles(self.dut.clk, cycles, rising=False)
        for unit in units:
            self.status[unit] = saved[unit]
            self.drive(unit)

    # ------------------------------------------------------------------------
    # Bus access

    async def read(self, offset):
        result = await self.axil.read(offset, 4)
        if result is None:
            return None, None
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write(self, offset, value, strobe=0xF):
        lanes = [lane for lane in range(4) if strobe >> lane & 1]
        if not lanes:
            raise ValueError("empty strobe")
        first, last = lanes[0], lanes[-1]
        assert lanes == list(range(first, last + 1)), "strobes must be contiguous"
        data = (value >> (8 * first)).to_bytes(4, "little")[: last - first + 1]
        result = await self.axil.write(offset + first, data)
        if result is None:
            return None
        return int(result.resp)

    async def read_ok(self, offset):
        value, resp = await self.read(offset)
        assert resp == OKAY, f"read 0x{offset:03x} answered {resp}"
        return value

    async def write_ok(self, offset, value, strobe=0xF):
        resp = await self.write(offset, value, strobe)
        assert resp == OKAY, f"write 0x{offset:03x} answered {resp}"

    async def at_core_request(self, **units):
        """Present a one-cycle event in the cycle in which the next access is
        on the register bus, so that the register file sees both together."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.reg_req.value) >> 49 & 1:
                break
        saved = {}
        for unit, values in units.items():
            saved[unit] = dict(self.status[unit])
            self.status[unit].update(values)
            self.drive(unit)
        await FallingEdge(dut.clk)
        for unit in units:
            self.status[unit] = saved[unit]
            self.drive(unit)


async def handshake(dut, channel, **fields):
    """Drive one beat on an AXI4-Lite request channel by hand. Ready only
    changes at rising edges, so its value at a falling edge decides the
    handshake at the next rising edge."""
    await FallingEdge(dut.s_axil_aclk)
    for name, value in fields.items():
        getattr(dut, f"s_axil_{name}").value = value
    valid = getattr(dut, f"s_axil_{channel}valid")
    ready = getattr(dut, f"s_axil_{channel}ready")
    valid.value = 1
    while not int(ready.value):
        await FallingEdge(dut.s_axil_aclk)
    await RisingEdge(dut.s_axil_aclk)
    valid.value = 0


async def response(dut, channel, cycles=200):
    """Wait for a response beat, with ready held high, and return it."""
    getattr(dut, f"s_axil_{channel}ready").value = 1
    for _ in range(cycles):
        await FallingEdge(dut.s_axil_aclk)
        if int(getattr(dut, f"s_axil_{channel}valid").value):
            if channel == "b":
                return int(dut.s_axil_bresp.value), None
            return int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value)
    return None, None


def rng_for(name):
    return random.Random(zlib.crc32(name.encode()))
