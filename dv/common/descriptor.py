# ============================================================================
# descriptor.py
# Job descriptor fields and word packing
# ============================================================================

from dataclasses import dataclass, field, replace

from . import packed

DESC_WORDS = 16


@dataclass
class Descriptor:
    """One job descriptor as written to DESC_DATA[0..15].

    ``layer_map`` lists the stream lane of own users 0 to 15. ``extra_bits``
    is ORed into the 512-bit word, so reserved bits can be set on purpose.
    """

    slot: int
    first_group: int
    last_group: int
    own_mask: int
    null_mask: int = 0
    end_of_slot: bool = False
    dl_reg: int = 0
    ul_noise: int = 0
    layer_map: list = field(default_factory=lambda: list(range(16)))
    num_dl_symbols: int = 0
    num_ul_symbols: int = 0
    dest_addr: int = 0
    extra_bits: int = 0

    def to_int(self):
        value = packed.DESC.pack(
            slot=self.slot & 0xFF,
            end_of_slot=int(bool(self.end_of_slot)),
            first_group=self.first_group,
            last_group=self.last_group,
            own_mask=self.own_mask,
            null_mask=self.null_mask,
            dl_reg=self.dl_reg,
            ul_noise=self.ul_noise,
            layer_map=list(self.layer_map),
            num_dl_symbols=self.num_dl_symbols,
            num_ul_symbols=self.num_ul_symbols,
            dest_addr=self.dest_addr,
        )
        return value | self.extra_bits

    def to_words(self):
        value = self.to_int()
        return [(value >> (32 * word)) & 0xFFFFFFFF for word in range(DESC_WORDS)]

    @classmethod
    def from_int(cls, value):
        fields = packed.DESC.unpack(value)
        return cls(
            slot=fields["slot"],
            first_group=fields["first_group"],
            last_group=fields["last_group"],
            own_mask=fields["own_mask"],
            null_mask=fields["null_mask"],
            end_of_slot=bool(fields["end_of_slot"]),
            dl_reg=fields["dl_reg"],
            ul_noise=fields["ul_noise"],
            layer_map=fields["layer_map"],
            num_dl_symbols=fields["num_dl_symbols"],
            num_ul_symbols=fields["num_ul_symbols"],
            dest_addr=fields["dest_addr"],
        )

    @classmethod
    def from_words(cls, words):
        return cls.from_int(sum((w & 0xFFFFFFFF) << (32 * i) for i, w in enumerate(words)))

    def active_users(self):
        return [user for user in range(16) if self.own_mask >> user & 1]

    def groups(self):
        return range(self.first_group, self.last_group + 1)

    def copy(self, **changes):
        return replace(self, layer_map=list(self.layer_map), **changes)
