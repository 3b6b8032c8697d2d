"""IPv6 anchor table placement and words"""

from dataclasses import dataclass

import apl_model as model
import host_table
import secded
from apl_model import IPV6

TABLE_WAYS = (44, 45)
TABLE_STASH = 46
TABLE_EXTENSION = 47
STASH_ENTRIES = host_table.STASH_ENTRIES
SLOTS = host_table.SLOTS

# Anchor entry fields, as (lowest bit, width)
ENTRY_PAYLOAD = (0, 87)
ENTRY_UPPER = (87, 64)
ENTRY_VRF = (151, 10)
ENTRY_FORM = (161, 1)
ENTRY_VALID = (162, 1)
ENTRY_BITS = 163
INLINE_ROUTE = (0, 17)
INLINE_LOW = (17, 63)
INLINE_LENGTH = (80, 7)
BUCKET_BITS = SLOTS * ENTRY_BITS
BUCKET_LANES = tuple(secded.lane_widths(BUCKET_BITS))
STASH_LANES = tuple(secded.lane_widths(ENTRY_BITS))
FORM_INLINE, FORM_TRIE = 0, 1

INTERNAL_BITS = 15
EXTERNAL_BITS = 16


def extension_table(stage):
    return TABLE_EXTENSION + stage - 2


def field(word, place):
    low, width = place
    return (word >> low) & model.mask(width)


def put(value, place):
    low, width = place
    return (value & model.mask(width)) << low


@dataclass(frozen=True)
class AnchorEntry:
    vrf: int
    upper: int

    @property
    def key(self):
        return self.vrf, self.upper


@dataclass(frozen=True)
class StoredEntry:
    """One anchor entry as an audit read shows it"""

    valid: int
    form: int
    vrf: int
    upper: int
    payload: int
    word: int

    @classmethod
    def decode(cls, word):
        word &= model.mask(ENTRY_BITS)
        return cls(
            field(word, ENTRY_VALID),
            field(word, ENTRY_FORM),
            field(word, ENTRY_VRF),
            field(word, ENTRY_UPPER),
            field(word, ENTRY_PAYLOAD),
            word,
        )

    @property
    def key(self):
        return self.vrf, self.upper

    def inline(self):
        """(length, low bits, route word) of an inline entry"""
        return field(self.payload, INLINE_LENGTH), field(self.payload, INLINE_LOW), field(self.payload, INLINE_ROUTE)


def join_lanes(datas, widths):
    """Word data from its lanes, lane 0 in the low bits"""
    word = 0
    shift = 0
    for data, width in zip(datas, widths):
        word |= (data & model.mask(width)) << shift
        shift += width
    return word


def bucket_entries(datas):
    """The four entries of an anchor bucket from the data of its six lanes"""
    word = join_lanes(datas, BUCKET_LANES)
    return [StoredEntry.decode(word >> (slot * ENTRY_BITS)) for slot in range(SLOTS)]


def first_node(prefixes):
    """Internal and external bitmaps of the anchor's own node, which covers /65 to /67 on bits 63:60"""
    internal = external = 0
    for bits, length in prefixes:
        nibble = (bits << (128 - length)) >> 60 & 0xF
        level = length - model.ANCHOR_LENGTH
        if level < 4:
            internal |= 1 << ((1 << level) - 1 + (nibble >> (4 - level)))
        else:
            external |= 1 << nibble
    return internal, external


def entry_word(tables, vrf, upper, node_bits):
    """(value, care) of the stored entry of a /64; a trie entry's pointers are not known"""
    prefixes = tables.long_prefixes(vrf, upper)
    if not prefixes:
        raise ValueError(f"no long prefix under vrf {vrf} /64 {upper:#x}")
    value = put(1, ENTRY_VALID) | put(vrf, ENTRY_VRF) | put(upper, ENTRY_UPPER)
    care = model.mask(ENTRY_BITS)
    if len(prefixes) == 1:
        bits, length = prefixes[0]
        address = bits << (128 - length)
        kind, index = tables.route(vrf, IPV6, address, length)
        payload = put(length, INLINE_LENGTH) | put((address & model.mask(64)) >> 1, INLINE_LOW)
        payload |= put(kind << 16 | index, INLINE_ROUTE)
        return value | payload, care
    internal, external = first_node(prefixes)
    value |= put(FORM_TRIE, ENTRY_FORM) | internal | external << INTERNAL_BITS
    pointers = model.mask(node_bits) & ~model.mask(INTERNAL_BITS + EXTERNAL_BITS)
    return value, care & ~pointers


class AnchorTable(host_table.HostTable):
    """Two ways of four-slot buckets and a stash of anchor entries, placed as the host table places /128 routes"""

    def homes(self, vrf, upper):
        return tuple(model.anchor_bucket(way, vrf, upper, self.buckets) for way in range(host_table.WAYS))

    @staticmethod
    def entry(vrf, upper, route=None):
        return AnchorEntry(vrf, upper)

    def clear_bucket(self, way, bucket):
        """Invalidate every entry of one bucket, as an audit write of the word does; returns their keys"""
        keys = [entry.key for entry in self.ways[way][bucket] if entry is not None]
        self.ways[way][bucket] = [None] * SLOTS
        return keys

    def location_text(self, vrf, upper):
        location = self.find(vrf, upper)
        if location is None:
            return "no anchor"
        if location[0] == "stash":
            return f"stash entry {location[1]}"
        way, bucket, slot = location
        return f"way {way} bucket {bucket} slot {slot}"

    # Stored words
    def bucket_word(self, way, bucket, tables=None, node_bits=0):
        value, care = 0, 0
        for slot, entry in enumerate(self.ways[way][bucket]):
            shift = slot * ENTRY_BITS
            if entry is None:
                care |= put(1, ENTRY_VALID) << shift
            else:
                entry_value, entry_care = entry_word(tables, *entry.key, node_bits)
                value |= entry_value << shift
                care |= entry_care << shift
        return value, care

    def stash_word(self, index, tables=None, node_bits=0):
        entry = self.stash[index]
        if entry is None:
            return 0, put(1, ENTRY_VALID)
        return entry_word(tables, *entry.key, node_bits)

    def lane(self, table, address, lane, tables=None, node_bits=0):
        """(value, care) of one SECDED lane of a way bucket or a stash entry"""
        if table == TABLE_STASH:
            value, care = self.stash_word(address, tables, node_bits)
            widths = STASH_LANES
        else:
            value, care = self.bucket_word(TABLE_WAYS.index(table), address, tables, node_bits)
            widths = BUCKET_LANES
        shift = sum(widths[:lane])
        return host_table.bits_of(value, shift, widths[lane]), host_table.bits_of(care, shift, widths[lane])


def without_long(tables, vrf, upper):
    """Tables with every long prefix of one /64 removed"""
    for bits, length in tables.long_prefixes(vrf, upper):
        tables = tables.with_route(vrf, IPV6, bits << (128 - length), length, None)
    return tables
