# ============================================================================
# vec_groups.py
# Engine job layouts, random groups and expected Gram entries
# ============================================================================

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

from packed import Array, Layout  # noqa: E402
from vec_model import rnd  # noqa: E402

BUF_READ_LATENCY = 3
GRAM_W = 48
GRAM_LIMIT = (1 << 47) - 1

# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------

TASK = Layout("ivm_task_t", [
    ("slot", 8), ("group", 7), ("bank", 1), ("own_mask", 16), ("null_mask", 8),
    ("dl_reg", 32), ("ul_noise", 32), ("layer_map", 64),
])
GROUP_REQ = Layout("ivm_group_req_t", [
    ("valid", 1), ("task_info", TASK), ("muted", 1), ("buf_index", 2), ("group_exp", 8),
])
BUF_RD_REQ = Layout("ivm_buf_rd_req_t", [
    ("valid", 1), ("buf_index", 2), ("row", 5), ("beat", 2),
])
BUF_RELEASE = Layout("ivm_buf_release_t", [("valid", 1), ("buf_index", 2)])
GRAM_HDR = Layout("ivm_gram_hdr_t", [("num_layer", 5), ("dl_reg", GRAM_W),
                                     ("ul_noise", GRAM_W)])
GRAM_ENTRY = Layout("ivm_gram_entry_t", [
    ("valid", 1), ("first", 1), ("last", 1), ("row", 4), ("col", 4),
    ("re", GRAM_W), ("im", GRAM_W), ("hdr", GRAM_HDR),
])
SIDE = Layout("ivm_side_t", [
    ("muted", 1), ("own_mask", 16), ("layer_map", 64), ("dl_exp", 8), ("ul_exp", Array(8, 16)),
    ("collapsed", 16), ("rank", 4),
])
SIDE_WR = Layout("ivm_side_wr_t", [
    ("valid", 1), ("bank", 1), ("slot", 8), ("group", 7), ("side", SIDE),
    ("gain", Array(24, 16)), ("error", Array(24, 16)),
])
STATUS = Layout("ivm_engine_status_t", [
    ("busy", 1), ("rank_drops", 4), ("collapsed_layers", 5), ("pivot_hits", 6),
])



# ----------------------------------------------------------------------------
# Expected Gram entries, Numerics Specification section 4
# ----------------------------------------------------------------------------


def scale_term(term, group_exp):
    shift = -2 * group_exp - 16
    value = term << shift if shift >= 0 else rnd(term, -shift)
    return min(value, GRAM_LIMIT)


def expected_gram(group):
    users = [u for u in range(16) if group["own_mask"] >> u & 1]
    h = np.array([group["rows"][8 + u] for u in users], dtype=object)
    entries = []
    for k in range(len(users)):
        for j in range(k, len(users)):
            value = sum(h[k][a] * h[j][a].conjugate() for a in range(h.shape[1]))
            re = int(value.real)
            im = int(value.imag)
            entries.append(dict(row=k, col=j, re=re, im=im, first=int(k == 0 and j == 0),
                                last=int(k == j == len(users) - 1)))
    hdr = dict(num_layer=len(users), dl_reg=scale_term(group["dl_reg"], group["exp"]),
               ul_noise=scale_term(group["ul_noise"], group["exp"]))
    return entries, hdr


# ----------------------------------------------------------------------------
# Random groups
# ----------------------------------------------------------------------------


def random_sample(rng):
    pick = rng.random()
    if pick < 0.03:
        return -(1 << 15)
    if pick < 0.06:
        return (1 << 15) - 1
    return rng.randint(-(1 << 15), (1 << 15) - 1)


def make_groups(rng, count, num_ant, num_layer, own_full=False, null_full=True,
                muted_chance=0.0):
    groups = []
    for index in range(count):
        if own_full:
            own_mask = (1 << num_layer) - 1
        else:
            own_mask = rng.randrange(1, 1 << num_layer)
        null_mask = 0xFF if null_full else rng.randrange(0, 256)
        rows = {}
        for row in range(24):
            rows[row] = [complex(random_sample(rng), random_sample(rng))
                         for _ in range(num_ant)]
        groups.append(dict(
            slot=3, group=index % 68, bank=1, own_mask=own_mask, null_mask=null_mask,
            dl_reg=rng.choice([0, 1, 0x1234, rng.getrandbits(32), 0xFFFFFFFF]),
            ul_noise=rng.getrandbits(32),
            exp=rng.choice([-40, -24, -8, -1, 0, 1, 3, 8, 20, 127, -128]),
            muted=int(rng.random() < muted_chance),
            rows=rows, buf_index=index % 4))
    return groups
