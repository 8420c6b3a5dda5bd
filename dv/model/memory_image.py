# ============================================================================
# memory_image.py
# Memory written by the weights-only build
# ============================================================================

"""Group records, status records and ring entries of ``ivm_top_weights``
(Ivinghoe-MIMO Interface Specification, sections 8.3 to 8.5).

``ImageModel`` collects the records that a run must leave in memory, each as
(address, bytes), and ``compare`` checks a memory against them word by word.
"""

from dataclasses import dataclass, field

BEAT = 64
WORD = 4

STATUS_OK           = 0
STATUS_WRITE_FAILED = 1
STATUS_FETCH_FAILED = 2
CODE_AXI            = 11


def record_beats(num_layer, num_ant):
    return 4 + 2 * num_layer * (num_ant // 16)


def record_bytes(num_layer, num_ant):
    return BEAT * record_beats(num_layer, num_ant)


def popcount(value):
    return bin(value).count("1")


def _weight_word(re, im):
    return (int(re) & 0xFFFF) | (int(im) & 0xFFFF) << 16


def _put(buffer, offset, value):
    buffer[offset:offset + WORD] = (value & 0xFFFFFFFF).to_bytes(WORD, "little")


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------

def side_beat(slot, group, weights):
    """Side beat of a group record from the model's GroupWeights."""
    beat = bytearray(BEAT)
    layers = popcount(weights.own_mask)
    layer_map = 0
    for user, lane in enumerate(weights.layer_map):
        layer_map |= (lane & 0xF) << (4 * user)
    _put(beat, 0, (slot & 0xFF) | (group & 0x7F) << 8 | int(weights.muted) << 16
         | (layers & 0x1F) << 24)
    collapsed = 0 if weights.muted else weights.collapsed
    _put(beat, 4, (weights.own_mask & 0xFFFF) | (collapsed & 0xFFFF) << 16)
    _put(beat, 8, layer_map & 0xFFFFFFFF)
    _put(beat, 12, layer_map >> 32)
    _put(beat, 36, (weights.cal_count & 0xFF) | (weights.cal_enable & 1) << 8)
    if not weights.muted:
        _put(beat, 16, (weights.dl_exp & 0xFF) | (weights.rank & 0xF) << 16)
        exponents = list(weights.ul_exp) + [0] * (16 - len(weights.ul_exp))
        for word in range(4):
            value = 0
            for index in range(4):
                value |= (exponents[4 * word + index] & 0xFF) << (8 * index)
            _put(beat, 20 + 4 * word, value)
    return beat


def group_record(slot, group, weights, num_layer, num_ant):
    """Bytes of one group record: side beat, gains, errors, a zero beat, then the
    downlink and uplink weights of every layer up to NUM_LAYER."""
    record = bytearray(record_bytes(num_layer, num_ant))
    record[0:BEAT] = side_beat(slot, group, weights)
    if weights.muted:
        return bytes(record)
    result = weights.result
    for k in range(16):
        _put(record, 64 + 4 * k, weights.gain[k] & 0xFFFFFF)
        _put(record, 128 + 4 * k, weights.error[k] & 0xFFFFFF)
    for k in range(result.num_layer):
        for antenna in range(num_ant):
            _put(record, 256 + 4 * (k * num_ant + antenna),
                 _weight_word(result.dl_re[k, antenna], result.dl_im[k, antenna]))
            _put(record, 256 + 4 * (num_layer * num_ant + k * num_ant + antenna),
                 _weight_word(result.ul_re[k, antenna], result.ul_im[k, antenna]))
    return bytes(record)


def record_field(offset, num_layer, num_ant):
    """Name of the field at a byte offset of a group record, for messages."""
    if offset < 64:
        return f"side word {offset // 4}"
    if offset < 128:
        return f"gain[{(offset - 64) // 4}]"
    if offset < 192:
        return f"error[{(offset - 128) // 4}]"
    if offset < 256:
        return "zero beat"
    index = (offset - 256) // 4
    block = num_layer * num_ant
    kind = "dl" if index < block else "ul"
    index %= block
    return f"{kind} weight layer {index // num_ant} antenna {index % num_ant}"


@dataclass
class StatusRecord:
    """One status record. ``first`` and ``last`` are the ring indices of the slot's
    first and last accepted descriptors, ``ring_index`` that of a failed fetch."""

    slot: int
    status: int
    groups: int
    code: int = 0
    ring_index: int = 0
    resp: int = 0
    first: int = 0
    last: int = 0
    rejected: int = 0
    lost: int = 0
    written: bool = field(default=True, compare=False)

    def to_bytes(self, sequence, size):
        """Bytes of record ``sequence`` in a status area of ``size`` entries. The
        phase bit is 1 in the first pass over the area and flips at every pass."""
        phase = 1 ^ (sequence // max(size, 1) & 1)
        beat = bytearray(BEAT)
        _put(beat, 0, (self.slot & 0xFF) | (self.status & 0x3) << 8 | (self.code & 0xF) << 16
             | phase << 31)
        _put(beat, 4, self.groups & 0xFF)
        _put(beat, 8, sequence)
        _put(beat, 12, (self.ring_index & 0xFFFF) | (self.resp & 0x3) << 16)
        _put(beat, 16, (self.first & 0xFFFF) | (self.last & 0xFFFF) << 16)
        _put(beat, 20, (self.rejected & 0xFFFF) | (self.lost & 0xFFFF) << 16)
        return bytes(beat)


def parse_status(data):
    """Record, sequence number, phase bit and raw words of a status record."""
    words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(16)]
    record = StatusRecord(slot=words[0] & 0xFF, status=words[0] >> 8 & 0x3,
                          code=words[0] >> 16 & 0xF, groups=words[1] & 0xFF,
                          ring_index=words[3] & 0xFFFF, resp=words[3] >> 16 & 0x3,
                          first=words[4] & 0xFFFF, last=words[4] >> 16,
                          rejected=words[5] & 0xFFFF, lost=words[5] >> 16)
    return record, words[2], words[0] >> 31, words


# ----------------------------------------------------------------------------
# Expected image
# ----------------------------------------------------------------------------

@dataclass
class ImageModel:
    num_layer: int
    num_ant: int
    records: dict = field(default_factory=dict)
    status: list = field(default_factory=list)
    retired: list = field(default_factory=list)

    @property
    def record_size(self):
        return record_bytes(self.num_layer, self.num_ant)

    def address(self, descriptor, group):
        base = descriptor.dest_addr & ~0x3F
        return base + (group - descriptor.first_group) * self.record_size

    def expect_group(self, descriptor, group, weights):
        key = (descriptor.slot, group)
        self.records[key] = (self.address(descriptor, group),
                             group_record(descriptor.slot, group, weights, self.num_layer,
                                          self.num_ant))

    def forget_group(self, slot, group):
        self.records.pop((slot, group), None)

    def retire(self, slot):
        """Keep the records of a slot number under check before the number is used
        again for a later slot."""
        for key in [key for key in self.records if key[0] == slot]:
            self.retired.append((key, self.records.pop(key)))

    def all_records(self):
        return self.retired + sorted(self.records.items())

    def expect_status(self, record):
        self.status.append(record)

    def compare(self, memory, limit=12):
        """Word-by-word differences between memory and every expected group record."""
        errors = []
        for (slot, group), (address, want) in self.all_records():
            got = memory.read(address, len(want))
            if got == want:
                continue
            wrong = [offset for offset in range(0, len(want), WORD)
                     if got[offset:offset + WORD] != want[offset:offset + WORD]]
            for offset in wrong[:3]:
                errors.append(
                    f"slot {slot} group {group} at {address + offset:#x} "
                    f"({record_field(offset, self.num_layer, self.num_ant)}): "
                    f"{int.from_bytes(got[offset:offset + 4], 'little'):#010x}, model "
                    f"{int.from_bytes(want[offset:offset + 4], 'little'):#010x}")
            errors.append(f"slot {slot} group {group}: {len(wrong)} of {len(want) // WORD} "
                          f"words differ")
            if len(errors) >= limit:
                break
        return errors

    def lines(self):
        """Every 64-byte line that the expected group records cover."""
        result = set()
        for _, (address, data) in self.all_records():
            result.update(range(address, address + len(data), BEAT))
        return result


def ring_entry(descriptor):
    """64 bytes of a ring entry: descriptor word w at byte offset 4 w."""
    return descriptor.to_int().to_bytes(BEAT, "little")
