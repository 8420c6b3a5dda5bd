# ============================================================================
# test_memory_image.py
# Record layout of the memory image model
# ============================================================================

import numpy as np
from cocotbext.axi.sparse_memory import SparseMemory

from common.descriptor import Descriptor
from model import memory_image as image
from model import numerics as num


def weights_of(layers, num_ant, muted=False):
    rng = np.random.default_rng(5)
    dl_re = rng.integers(-2048, 2048, size=(layers, num_ant))
    dl_im = rng.integers(-2048, 2048, size=(layers, num_ant))
    ul_re = rng.integers(-2048, 2048, size=(layers, num_ant))
    ul_im = rng.integers(-2048, 2048, size=(layers, num_ant))
    result = num.GroupResult(num_layer=layers, dl_re=dl_re, dl_im=dl_im, ul_re=ul_re,
                             ul_im=ul_im, dl_exp=-3, ul_exp=[5, -2, 7][:layers],
                             gain=[0] * layers,
                             error=[0] * layers, collapsed=[False] * layers, pivot_hits=0)
    layer_map = [(3 * user + 1) % 16 for user in range(16)]
    return num.GroupWeights(muted=muted, own_mask=0b1011 if layers == 3 else 1,
                            layer_map=layer_map, dl_words=[], ul_words=[], dl_exp=-3,
                            ul_exp=[5, -2, 7][:layers] + [0] * (16 - min(layers, 3)),
                            collapsed=0b10, rank=0,
                            gain=[0x123456 + k for k in range(16)],
                            error=[0xFEDCBA - k for k in range(16)], result=result)


def word(data, offset):
    return int.from_bytes(data[offset:offset + 4], "little")


def test_record_sizes():
    assert image.record_bytes(16, 64) == 132 * 64 == 8448
    assert image.record_bytes(4, 16) == 12 * 64 == 768


def test_group_record_fields():
    weights = weights_of(3, 16)
    record = image.group_record(0x5A, 67, weights, 4, 16)
    layer_map = sum(lane << (4 * user) for user, lane in enumerate(weights.layer_map))
    assert word(record, 0) == 0x5A | 67 << 8 | 3 << 24
    assert word(record, 4) == 0b1011 | 0b10 << 16
    assert word(record, 8) | word(record, 12) << 32 == layer_map
    assert word(record, 16) == 0xFD
    assert word(record, 20) == 5 | 0xFE << 8 | 7 << 16
    assert not any(record[24:36])
    assert word(record, 64 + 4 * 15) == 0x123456 + 15
    assert word(record, 128) == 0xFEDCBA
    assert not any(record[192:256])
    result = weights.result
    for k, antenna in ((0, 0), (2, 15), (1, 7)):
        dl = word(record, 256 + 4 * (k * 16 + antenna))
        ul = word(record, 256 + 4 * (4 * 16 + k * 16 + antenna))
        assert num.to_signed(dl & 0xFFFF, 16) == result.dl_re[k, antenna]
        assert num.to_signed(dl >> 16, 16) == result.dl_im[k, antenna]
        assert num.to_signed(ul & 0xFFFF, 16) == result.ul_re[k, antenna]
        assert num.to_signed(ul >> 16, 16) == result.ul_im[k, antenna]

    # Layer 3 is past K, so both of its weight blocks are zero
    assert not any(record[256 + 4 * 48:256 + 4 * 64])
    assert not any(record[256 + 4 * 112:])


def test_muted_record():
    weights = weights_of(1, 16, muted=True)
    record = image.group_record(7, 2, weights, 4, 16)
    assert word(record, 0) == 7 | 2 << 8 | 1 << 16 | 1 << 24
    assert word(record, 4) == 1
    assert word(record, 16) == 0
    assert not any(record[64:])


def test_status_record():
    record = image.StatusRecord(slot=9, status=image.STATUS_WRITE_FAILED, groups=4,
                                code=image.CODE_AXI, ring_index=0x123, resp=2, first=7,
                                last=0x1234, rejected=2, lost=0xFFFF)
    data = record.to_bytes(0x87654321, 16)
    parsed, sequence, phase, _ = image.parse_status(data)
    assert parsed == record and sequence == 0x87654321
    assert phase == 1 ^ (0x87654321 // 16 & 1)
    assert word(data, 0) == 9 | 1 << 8 | 11 << 16 | phase << 31
    assert word(data, 16) == 7 | 0x1234 << 16
    assert word(data, 20) == 2 | 0xFFFF << 16
    assert image.parse_status(record.to_bytes(3, 4))[2] == 1
    assert image.parse_status(record.to_bytes(4, 4))[2] == 0
    assert image.parse_status(record.to_bytes(8, 4))[2] == 1


def test_compare_finds_one_word():
    model = image.ImageModel(4, 16)
    descriptor = Descriptor(slot=3, first_group=4, last_group=5, own_mask=0b1011,
                            dest_addr=0x1_0000_0040 | 0x17)
    model.expect_group(descriptor, 4, weights_of(3, 16))
    model.expect_group(descriptor, 5, weights_of(3, 16))
    assert model.records[(3, 5)][0] == 0x1_0000_0040 + 768
    memory = SparseMemory(2 ** 40)
    for address, data in model.records.values():
        memory.write(address, data)
    assert model.compare(memory) == []
    address = model.records[(3, 5)][0] + 256 + 4 * 70
    memory.write(address, b"\x01\x00\x00\x00")
    errors = model.compare(memory)
    assert errors and "ul weight layer 0 antenna 6" in errors[0]
