# ============================================================================
# packed.py
# Packed struct layouts of the control boundaries
# ============================================================================

"""Pack and unpack the ivm_pkg structs that the control testbenches drive.

Every layout lists its fields from the most significant end, exactly as they
are declared in ivm_pkg. A field is a name and a width, or a name and a nested
layout. Packed arrays of a struct are handled by ``Array``.
"""

from dataclasses import dataclass


@dataclass(frozen=True)
class Array:
    element: object
    count: int


class Layout:
    """Field list of one packed struct, most significant field first."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = list(fields)
        self.offsets = {}
        position = 0
        for field_name, kind in reversed(self.fields):
            width = _width(kind)
            self.offsets[field_name] = (position, width, kind)
            position += width
        self.width = position

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            if name not in self.offsets:
                raise KeyError(f"{self.name} has no field {name}")
            lsb, width, kind = self.offsets[name]
            word |= _pack_kind(kind, value, width) << lsb
        return word

    def unpack(self, word):
        word = int(word)
        result = {}
        for name, (lsb, width, kind) in self.offsets.items():
            result[name] = _unpack_kind(kind, (word >> lsb) & ((1 << width) - 1))
        return result

    def check_width(self, signal):
        if len(signal) != self.width:
            raise ValueError(
                f"{signal._name}: {len(signal)} bits, {self.name} has {self.width}")


def _width(kind):
    if isinstance(kind, int):
        return kind
    if isinstance(kind, Layout):
        return kind.width
    return _width(kind.element) * kind.count


def _pack_kind(kind, value, width):
    if isinstance(kind, int):
        return int(value) & ((1 << width) - 1)
    if isinstance(kind, Layout):
        return value if isinstance(value, int) else kind.pack(**value)
    element_width = _width(kind.element)
    word = 0
    for index, item in enumerate(value):
        word |= _pack_kind(kind.element, item, element_width) << (index * element_width)
    return word


def _unpack_kind(kind, word):
    if isinstance(kind, int):
        return word
    if isinstance(kind, Layout):
        return kind.unpack(word)
    element_width = _width(kind.element)
    mask = (1 << element_width) - 1
    return [_unpack_kind(kind.element, (word >> (i * element_width)) & mask)
            for i in range(kind.count)]


# ----------------------------------------------------------------------------
# Sizes from ivm_pkg
# ----------------------------------------------------------------------------

SLOT_W        = 8
GROUP_W       = 7
LANE_W        = 4
NUM_LANE      = 16
MAX_LAYER     = 16
MAX_NULL      = 8
REG_TERM_W    = 32
SYMBOL_CNT_W  = 8
DESC_LEVEL_W  = 5
DESC_SEQ_W    = 5
EXP_W         = 8
NULL_W        = 3
LAYER_W       = 4
GAIN_W        = 24
GAIN_SUM_W    = 32
CAL_COUNT_W   = 8
CHAN_DATA_W   = 512
CHAN_ROW_W    = 5
WS_WORD_W     = 384
AXIL_ADDR_W   = 12
AXIL_DATA_W   = 32
LAYER_W       = 4
NULL_W        = 3
EXP_W         = 8
CHAN_ROW_W    = 5
CHAN_DATA_W   = 512
WS_WORD_W     = 384
GAIN_W        = 24
GRAM_W        = 48
VEC_ELEM_W    = 18
VEC_DOT_W     = 48
VEC_POWER_W   = 40
VEC_ROW_W     = 7
VEC_SHIFT_W   = 6
VEC_TAG_W     = 8
VEC_DATA_W    = 16 * 2 * VEC_ELEM_W

# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------

ERR_EVT = Layout("ivm_err_evt_t", [
    ("valid", 1),
    ("code",  4),
    ("slot",  SLOT_W),
    ("group", GROUP_W),
])

DESC = Layout("ivm_desc_t", [
    ("reserved_hi",    192),
    ("dest_addr",      64),
    ("reserved_w7",    32),
    ("reserved_w6",    16),
    ("num_ul_symbols", SYMBOL_CNT_W),
    ("num_dl_symbols", SYMBOL_CNT_W),
    ("layer_map",      Array(LANE_W, MAX_LAYER)),
    ("ul_noise",       REG_TERM_W),
    ("dl_reg",         REG_TERM_W),
    ("reserved_w1",    8),
    ("null_mask",      MAX_NULL),
    ("own_mask",       MAX_LAYER),
    ("reserved_w0b",   1),
    ("last_group",     GROUP_W),
    ("reserved_w0a",   1),
    ("first_group",    GROUP_W),
    ("reserved_w0",    7),
    ("end_of_slot",    1),
    ("slot",           SLOT_W),
])

DESC_PUSH = Layout("ivm_desc_push_t", [
    ("valid", 1),
    ("desc",  DESC),
])

DESC_PUSH_RSP = Layout("ivm_desc_push_rsp_t", [
    ("ready", 1),
    ("level", DESC_LEVEL_W),
])

# ivm_take_e
TAKE_ACCEPTED    = 0
TAKE_FIELD       = 1
TAKE_SLOT_ORDER  = 2
TAKE_GROUP_ORDER = 3
TAKE_STARTED     = 4
TAKE_DISCARDED   = 5

DESC_TAKE = Layout("ivm_desc_take_t", [
    ("valid",   1),
    ("outcome", 3),
    ("seq",     DESC_SEQ_W),
])

CTRL = Layout("ivm_ctrl_t", [
    ("enable",           1),
    ("num_group_active", GROUP_W),
    ("rank_threshold",   16),
    ("collapse_ratio",   16),
    ("pivot_floor",      32),
    ("dl_power_limit",   16),
    ("watchdog_limit",   24),
    ("slot_timeout",     28),
])

CAL_BIND = Layout("ivm_cal_bind_t", [
    ("take",   1),
    ("row",    1),
    ("enable", 1),
    ("count",  CAL_COUNT_W),
])

TASK = Layout("ivm_task_t", [
    ("slot",      SLOT_W),
    ("group",     GROUP_W),
    ("bank",      1),
    ("own_mask",  MAX_LAYER),
    ("null_mask", MAX_NULL),
    ("dl_reg",    REG_TERM_W),
    ("ul_noise",  REG_TERM_W),
    ("layer_map", Array(LANE_W, MAX_LAYER)),
    ("order_start", 1),
    ("cal",       CAL_BIND),
])

TASK_REQ = Layout("ivm_task_req_t", [
    ("valid",     1),
    ("task_info", TASK),
])

TASK_RSP = Layout("ivm_task_rsp_t", [
    ("ready", 1),
])

ABANDON = Layout("ivm_abandon_t", [
    ("forget",      1),
    ("forget_slot", SLOT_W),
    ("valid",  1),
    ("renew",  1),
    ("expire", 1),
    ("slot",   SLOT_W),
])

BANK_CTRL = Layout("ivm_bank_ctrl_t", [
    ("state", 2),
    ("slot",  SLOT_W),
    ("clear", 1),
])

BANK_CTRL_PAIR = Array(BANK_CTRL, 2)

GROUP_DONE = Layout("ivm_group_done_t", [
    ("valid", 1),
    ("bank",  1),
    ("slot",  SLOT_W),
    ("group", GROUP_W),
])

SYM_REQ = Layout("ivm_sym_req_t", [
    ("valid", 1),
    ("dir",   1),
    ("slot",  SLOT_W),
])

SYM_RSP = Layout("ivm_sym_rsp_t", [
    ("ready",      1),
    ("valid",      1),
    ("bank_valid", 1),
    ("bank",       1),
    ("stale",      1),
])

SYM_END = Layout("ivm_sym_end_t", [
    ("valid", 1),
    ("dir",   1),
])

SEQ_STATUS = Layout("ivm_seq_status_t", [
    ("err",           ERR_EVT),
    ("late_job",      1),
    ("desc_reject",   1),
    ("slot_ready",    1),
    ("dl_swap",       1),
    ("ul_swap",       1),
    ("queue_level",   DESC_LEVEL_W),
    ("bank_state",    Array(2, 2)),
    ("bank_slot",     Array(SLOT_W, 2)),
    ("dl_bank_valid", 1),
    ("dl_bank",       1),
    ("ul_bank_valid", 1),
    ("ul_bank",       1),
    ("dl_slot",       SLOT_W),
    ("ul_slot",       SLOT_W),
    ("cal_take",      1),
    ("cal_count",     CAL_COUNT_W),
    ("dl_cal_count",  CAL_COUNT_W),
    ("ul_cal_count",  CAL_COUNT_W),
])


GROUP = Layout("ivm_group_t", [
    ("task_info", TASK),
    ("muted",     1),
    ("buf_index", 2),
    ("group_exp", EXP_W),
])

GROUP_REQ = Layout("ivm_group_req_t", [
    ("valid",      1),
    ("group_info", GROUP),
])

BUF_RD_REQ = Layout("ivm_buf_rd_req_t", [
    ("valid",     1),
    ("buf_index", 2),
    ("row",       CHAN_ROW_W),
    ("beat",      2),
])

BUF_RD_RSP = Layout("ivm_buf_rd_rsp_t", [
    ("valid", 1),
    ("data",  CHAN_DATA_W),
])

BUF_RELEASE = Layout("ivm_buf_release_t", [
    ("valid",     1),
    ("buf_index", 2),
])

INGEST_STATUS = Layout("ivm_ingest_status_t", [
    ("err",       ERR_EVT),
    ("malformed", 1),
])

SIDE = Layout("ivm_side_t", [
    ("muted",     1),
    ("own_mask",  MAX_LAYER),
    ("layer_map", Array(LANE_W, MAX_LAYER)),
    ("dl_exp",    EXP_W),
    ("ul_exp",    Array(EXP_W, MAX_LAYER)),
    ("collapsed", MAX_LAYER),
    ("rank",      NULL_W + 1),
    ("cal_enable", 1),
    ("cal_count", CAL_COUNT_W),
])

SIDE_WR = Layout("ivm_side_wr_t", [
    ("valid", 1),
    ("bank",  1),
    ("slot",  SLOT_W),
    ("group", GROUP_W),
    ("side",  SIDE),
    ("gain",  Array(GAIN_W, MAX_LAYER)),
    ("error", Array(GAIN_W, MAX_LAYER)),
])

WS_RD_REQ = Layout("ivm_ws_rd_req_t", [
    ("valid",   1),
    ("bank",    1),
    ("dir",     1),
    ("group",   GROUP_W),
    ("layer",   LAYER_W),
    ("quarter", 2),
])

SIDE_RD_REQ = Layout("ivm_side_rd_req_t", [
    ("valid", 1),
    ("bank",  1),
    ("group", GROUP_W),
])

SIDE_RD_RSP = Layout("ivm_side_rd_rsp_t", [
    ("valid",     1),
    ("scheduled", 1),
    ("side",      SIDE),
])

GAIN_SUM = Layout("ivm_gain_sum_t", [
    ("gain_sum",  Array(GAIN_SUM_W, NUM_LANE)),
    ("error_sum", Array(GAIN_SUM_W, NUM_LANE)),
    ("mixed",     NUM_LANE),
])


def unpack_pair(layout, word):
    """Split a two-element packed array of ``layout`` into [element 0, element 1]."""
    mask = (1 << layout.width) - 1
    return [layout.unpack(int(word) & mask), layout.unpack((int(word) >> layout.width) & mask)]


# ----------------------------------------------------------------------------
# Weight engine
# ----------------------------------------------------------------------------

ENGINE_JOB = Layout("ivm_engine_job_t", [
    ("valid",      1),
    ("group_info", GROUP),
    ("copy",       1),
])

GRAM_HDR = Layout("ivm_gram_hdr_t", [
    ("num_layer", LAYER_W + 1),
    ("dl_reg",    GRAM_W),
    ("ul_noise",  GRAM_W),
])

GRAM_ENTRY = Layout("ivm_gram_entry_t", [
    ("valid", 1),
    ("first", 1),
    ("last",  1),
    ("row",   LAYER_W),
    ("col",   LAYER_W),
    ("re",    GRAM_W),
    ("im",    GRAM_W),
    ("hdr",   GRAM_HDR),
])

VOP_REQ = Layout("ivm_vop_req_t", [
    ("valid",   1),
    ("op",      3),
    ("row_a",   VEC_ROW_W),
    ("row_b",   VEC_ROW_W),
    ("row_w",   VEC_ROW_W),
    ("coef_re", VEC_ELEM_W),
    ("coef_im", VEC_ELEM_W),
    ("shift",   VEC_SHIFT_W),
    ("first",   1),
    ("last",    1),
    ("quarter", 2),
    ("data",    VEC_DATA_W),
    ("tag",     VEC_TAG_W),
])

VOP_RSP = Layout("ivm_vop_rsp_t", [
    ("ready",     1),
    ("valid",     1),
    ("op",        3),
    ("tag",       VEC_TAG_W),
    ("dot_re",    VEC_DOT_W),
    ("dot_im",    VEC_DOT_W),
    ("power_max", VEC_POWER_W),
    ("data",      VEC_DATA_W),
    ("sat",       1),
])

VOP_NAMES = ["VOP_DOT", "VOP_UPDATE", "VOP_SCALE", "VOP_POWER", "VOP_WRITE", "VOP_READ",
             "VOP_COPY", "VOP_CMUL"]

WS_WR = Layout("ivm_ws_wr_t", [
    ("valid",   1),
    ("bank",    1),
    ("slot",    SLOT_W),
    ("dir",     1),
    ("group",   GROUP_W),
    ("layer",   LAYER_W),
    ("quarter", 2),
    ("data",    WS_WORD_W),
])

ENGINE_STATUS = Layout("ivm_engine_status_t", [
    ("busy",             1),
    ("rank_drops",       NULL_W + 1),
    ("collapsed_layers", LAYER_W + 1),
    ("pivot_hits",       LAYER_W + 2),
    ("solve_sat",        1),
    ("basis_sat",        1),
    ("cal_loaded",       1),
])

DIR_DL = 0
DIR_UL = 1


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value
