# ============================================================================
# regmap.py
# Register table of the inline build
# ============================================================================

"""Registers of Ivinghoe-MIMO Interface Specification, section 3.

``REGISTERS`` maps a name to a ``Register``. Arrays are named with an index,
for example ``SAT_ANT[3]`` or ``DESC_DATA[15]``. ``field(name, value)`` and
``place(name, value)`` extract and insert a named field of a register.
"""

from dataclasses import dataclass, field as dataclass_field

RO, RW, W1C, RC, WO = "RO", "RW", "W1C", "RC", "WO"


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    fields: dict = dataclass_field(default_factory=dict)

    @property
    def writable_mask(self):
        if self.access != RW:
            return 0
        mask = 0
        for lsb, width in self.fields.values():
            mask |= ((1 << width) - 1) << lsb
        return mask


def _fields(**spec):
    return {name: (lsb, width) for name, (lsb, width) in spec.items()}


_TABLE = [
    Register("ID",                  0x000, RO,  0x49560100, _fields(ID=(0, 32))),
    Register("BUILD",               0x004, RO,  None, _fields(
        NUM_ANT=(0, 8), NUM_LAYER=(8, 8), NUM_NULL=(16, 4), NUM_GROUP=(20, 7),
        NUM_COLUMN=(28, 3), WEIGHTS_ONLY=(31, 1))),
    Register("CTRL",                0x008, RW,  0, _fields(ENABLE=(0, 1))),
    Register("STATUS",              0x00C, RO,  0, _fields(
        QUEUE_LEVEL=(0, 5), QUEUE_FULL=(5, 1), BANK0_STATE=(6, 2), BANK1_STATE=(8, 2),
        DL_BANK_VALID=(10, 1), DL_BANK=(11, 1), UL_BANK_VALID=(12, 1), UL_BANK=(13, 1),
        ENGINE_BUSY=(14, 1))),
    Register("GROUP_ACTIVE",        0x010, RW,  68, _fields(COUNT=(0, 7))),
    Register("RANK_THRESHOLD",      0x014, RW,  0x0100, _fields(VALUE=(0, 16))),
    Register("COLLAPSE_RATIO",      0x018, RW,  0x0100, _fields(VALUE=(0, 16))),
    Register("PIVOT_FLOOR",         0x01C, RW,  0x00000100, _fields(VALUE=(0, 32))),
    Register("DL_POWER_LIMIT",      0x020, RW,  0x4000, _fields(VALUE=(0, 16))),
    Register("WATCHDOG",            0x024, RW,  0x004000, _fields(VALUE=(0, 24))),
    Register("SLOT_STATUS",         0x028, RO,  0, _fields(
        BANK0_SLOT=(0, 8), BANK1_SLOT=(8, 8), DL_SLOT=(16, 8), UL_SLOT=(24, 8))),
    Register("SLOT_TIMEOUT",        0x02C, RW,  0x005A0000, _fields(VALUE=(0, 28))),
    Register("IRQ_ENABLE",          0x030, RW,  0, _fields(ENABLE=(0, 4))),
    Register("IRQ_STATUS",          0x034, W1C, 0, _fields(
        ERROR=(0, 1), SLOT_READY=(1, 1), DL_SWAP=(2, 1), UL_SWAP=(3, 1))),
    Register("ERR_STATUS",          0x040, W1C, 0, _fields(BITS=(0, 14))),
    Register("ERR_FIRST",           0x044, RO,  0, _fields(
        CODE=(0, 4), SLOT=(8, 8), GROUP=(16, 7), VALID=(31, 1))),
    Register("ERR_COUNT",           0x048, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_BASIS_SAT",       0x04C, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_LATE_JOB",        0x050, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_DESC_REJECT",     0x054, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_GROUP_MALFORMED", 0x058, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_RANK_DROP",       0x05C, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_LAYER_COLLAPSE",  0x060, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_PIVOT_FLOOR",     0x064, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_SATURATION",      0x068, RC,  0, _fields(VALUE=(0, 32))),
    Register("CNT_SOLVE_SAT",       0x06C, RC,  0, _fields(VALUE=(0, 32))),
    Register("PM_CTRL",             0x070, RW,  0x2, _fields(FORCE_ON=(0, 1), FREEZE=(1, 1))),
    Register("PM_WINDOW",           0x074, RO,  0, _fields(VALUE=(0, 32))),
    Register("PM_CLEAR",            0x078, WO,  0, {}),
    Register("PM_STATUS",           0x07C, RO,  0, _fields(COLUMN=(0, 8), UNIT=(8, 7))),
    Register("DESC_PUSH",           0x240, WO,  0, {}),
    Register("DESC_LEVEL",          0x244, RO,  0, _fields(LEVEL=(0, 5))),
    Register("CAL_CTRL",            0x260, RW,  0, _fields(ENABLE=(0, 1))),
    Register("CAL_STATUS",          0x264, RO,  0, _fields(
        PENDING=(0, 1), COUNT=(8, 8), DL_COUNT=(16, 8), UL_COUNT=(24, 8))),
]

for _port in range(8):
    _TABLE.append(Register(f"SAT_ANT[{_port}]", 0x100 + 4 * _port, RC, 0, _fields(VALUE=(0, 32))))
for _lane in range(16):
    _TABLE.append(Register(f"SAT_LANE[{_lane}]", 0x140 + 4 * _lane, RC, 0, _fields(VALUE=(0, 32))))
    _TABLE.append(Register(f"SINR[{_lane}]", 0x180 + 4 * _lane, RO, 0, _fields(
        SINR=(0, 8), VALID=(8, 1))))
for _column in range(8):
    _TABLE.append(Register(f"PM_COLUMN[{_column}]", 0x0C0 + 4 * _column, RO, 0,
                           _fields(VALUE=(0, 32))))
for _unit in range(7):
    _TABLE.append(Register(f"PM_UNIT[{_unit}]", 0x0E0 + 4 * _unit, RO, 0, _fields(VALUE=(0, 32))))
for _word in range(16):
    _TABLE.append(Register(f"DESC_DATA[{_word}]", 0x200 + 4 * _word, RW, 0, _fields(VALUE=(0, 32))))

# Weights-only build, answered SLVERR by the inline build
WEIGHTS_ONLY_TABLE = [
    Register("RING_BASE_LO",   0x080, RW, 0, _fields(ADDR=(6, 26))),
    Register("RING_BASE_HI",   0x084, RW, 0, _fields(ADDR=(0, 32))),
    Register("RING_SIZE",      0x088, RW, 0, _fields(ENTRIES=(0, 16))),
    Register("RING_PROD",      0x08C, RW, 0, _fields(INDEX=(0, 16))),
    Register("RING_CONS",      0x090, RO, 0, _fields(INDEX=(0, 16))),
    Register("STATUS_BASE_LO", 0x094, RW, 0, _fields(ADDR=(6, 26))),
    Register("STATUS_BASE_HI", 0x098, RW, 0, _fields(ADDR=(0, 32))),
    Register("STATUS_SIZE",    0x09C, RW, 0, _fields(ENTRIES=(0, 16))),
    Register("STATUS_COUNT",   0x0A0, RO, 0, _fields(COUNT=(0, 32))),
    Register("AXI_STATUS",     0x0A4, RO, 0, _fields(
        WRITES=(0, 4), READ_BUSY=(4, 1), SLOT_BUSY=(5, 1), STATUS_PENDING=(6, 1),
        QUIET=(7, 1))),
    Register("AXI_CTRL",       0x0A8, RW, 0, _fields(STOP=(0, 1))),
]

# The calibration window has one entry for each antenna of the preset, so it
# stays out of _TABLE
CAL_COEF_BASE  = 0x300
CAL_COEF_RESET = 0x0000_4000


def cal_coef(antenna):
    """Offset of CAL_COEF(antenna), I in bits 15:0 and Q in bits 31:16."""
    return CAL_COEF_BASE + 4 * antenna


REGISTERS = {register.name: register for register in _TABLE}
WEIGHTS_ONLY_REGISTERS = {register.name: register for register in WEIGHTS_ONLY_TABLE}
BY_OFFSET = {register.offset: register for register in _TABLE}

# Offsets inside the 4 KiB window that are not listed, for SLVERR checks
UNLISTED_OFFSETS = [offset for offset in range(0, 0x1000, 4) if offset not in BY_OFFSET]


def build_value(num_ant, num_layer, num_null, num_group, num_column, weights_only=0):
    return (num_ant & 0xFF) | (num_layer & 0xFF) << 8 | (num_null & 0xF) << 16 \
        | (num_group & 0x7F) << 20 | (num_column & 0x7) << 28 | (weights_only & 1) << 31


def reset_value(name, cfg):
    """Reset value of a register; ``cfg`` is a dict of the ivm_cfg_t fields."""
    register = REGISTERS[name]
    if name == "BUILD":
        return build_value(cfg["NUM_ANT"], cfg["NUM_LAYER"], cfg["NUM_NULL"],
                           cfg["NUM_GROUP"], cfg["NUM_COLUMN"])
    return register.reset


def field(name, field_name, value):
    lsb, width = REGISTERS[name].fields[field_name]
    return (value >> lsb) & ((1 << width) - 1)


def place(name, field_name, value):
    lsb, width = REGISTERS[name].fields[field_name]
    return (value & ((1 << width) - 1)) << lsb


def err_first(code, slot, group):
    """ERR_FIRST word of a logged error event."""
    return (place("ERR_FIRST", "VALID", 1) | place("ERR_FIRST", "GROUP", group)
            | place("ERR_FIRST", "SLOT", slot) | place("ERR_FIRST", "CODE", code))
