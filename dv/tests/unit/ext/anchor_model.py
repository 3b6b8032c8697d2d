"""Anchor table reference: hash, entry words and the probe's first step, written from the design"""

import trie_image as trie

CRC32 = 0x04C11DB7
CRC32C = 0x1EDC6F41
WAYS = 2
SLOTS = 4
STASH_ENTRIES = 8
VRF_BITS = 10
UPPER_BITS = 64
LOW_BITS = 63
LENGTH_BITS = 7
ROUTE_BITS = 17
HASH_BITS = 80
INLINE, TRIE = 0, 1
TABLE_WAY0, TABLE_WAY1, TABLE_STASH = 44, 45, 46
FIRST_EXT_TABLE = 47

# Build figures of the anchor table and the trie words it holds
BUILDS = {
    "small": {"vrf_count": 2, "buckets": 16, "ext_depth": 64},
    "scale16": {"vrf_count": 16, "buckets": 32, "ext_depth": 256},
    "default": {"vrf_count": 256, "buckets": 512, "ext_depth": 4096},
}


def crc(value, width, poly):
    """CRC of a width-bit value, most significant bit first, init all ones, no reflection or final XOR"""
    state = 0xFFFFFFFF
    for index in reversed(range(width)):
        feedback = (state >> 31 & 1) ^ (value >> index & 1)
        state = (state << 1) & 0xFFFFFFFF
        if feedback:
            state ^= poly
    return state


def home(way, vrf, upper, buckets):
    """Bucket of {vrf, upper} in one way: low bits of the CRC over the 10-byte input"""
    value = (vrf << UPPER_BITS) | upper
    return crc(value, HASH_BITS, CRC32 if way == 0 else CRC32C) & (buckets - 1)


class Layout:
    """Field widths of one build's anchor entry, most significant field first as in the package"""

    def __init__(self, geometry):
        self.geometry = geometry
        self.node_bits = geometry.width(trie.node_table(1))
        self.inline_bits = LENGTH_BITS + LOW_BITS + ROUTE_BITS
        self.payload_bits = max(self.inline_bits, self.node_bits)
        self.entry_bits = 2 + VRF_BITS + UPPER_BITS + self.payload_bits

    def inline_entry(self, vrf, upper, length, low, route):
        payload = (length << (LOW_BITS + ROUTE_BITS)) | (low << ROUTE_BITS) | route
        return self.entry(vrf, upper, INLINE, payload)

    def trie_entry(self, vrf, upper, node):
        return self.entry(vrf, upper, TRIE, node)

    def entry(self, vrf, upper, form, payload, valid=1):
        word = (valid << 1) | form
        word = (word << VRF_BITS) | vrf
        word = (word << UPPER_BITS) | upper
        return (word << self.payload_bits) | payload

    def split(self, word):
        payload = word & ((1 << self.payload_bits) - 1)
        word >>= self.payload_bits
        upper = word & ((1 << UPPER_BITS) - 1)
        word >>= UPPER_BITS
        vrf = word & ((1 << VRF_BITS) - 1)
        word >>= VRF_BITS
        return {"valid": word >> 1, "form": word & 1, "vrf": vrf, "upper": upper, "payload": payload}

    def bucket_word(self, entries):
        word = 0
        for slot, entry in enumerate(entries):
            word |= entry << (self.entry_bits * slot)
        return word


def inline_low(address, length):
    """Low field of an inline prefix: address bits 63 to 1, zero past the prefix length"""
    low = (address >> 1) & ((1 << LOW_BITS) - 1)
    kept = length - UPPER_BITS
    return low & ~((1 << (LOW_BITS - kept)) - 1) & ((1 << LOW_BITS) - 1)


def inline_covers(low, length, address):
    """An inline prefix of length 65 to 127 covers an address whose upper 64 bits matched"""
    return inline_low(address, length) == low


def first_step(geometry, node, address):
    """Match, result pointer and child of the first extension node on address bits 63 to 60"""
    internal, external, child_base, result_base = geometry.split_node(node)
    value = (address >> 60) & 0xF
    best = None
    for level in reversed(range(trie.STRIDE)):
        position = trie.internal_position(level, value)
        if (internal >> position) & 1:
            best = (result_base + trie.popcount_below(internal, position)) & ((1 << geometry.result_ptr_width) - 1)
            break
    child = None
    if (external >> value) & 1:
        child = (child_base + trie.popcount_below(external, value)) & ((1 << geometry.node_ptr_width) - 1)
    return best, child


class AnchorTables:
    """Both ways and the stash as lookups see them"""

    def __init__(self, build, layout):
        figures = BUILDS[build]
        self.layout = layout
        self.buckets = figures["buckets"]
        self.vrf_count = figures["vrf_count"]
        self.ways = [[[0] * SLOTS for _ in range(self.buckets)] for _ in range(WAYS)]
        self.stash = [0] * STASH_ENTRIES

    def find(self, family, vrf, address):
        """First entry that matches {vrf, upper} (way 0, way 1, stash), or None"""
        if family != 1 or vrf >= self.vrf_count:
            return None
        upper = address >> 64
        candidates = []
        for way in range(WAYS):
            candidates += self.ways[way][home(way, vrf, upper, self.buckets)]
        candidates += self.stash
        for word in candidates:
            entry = self.layout.split(word)
            if entry["valid"] and entry["vrf"] == vrf and entry["upper"] == upper:
                return entry
        return None

    def homes(self, family, vrf, address):
        """Buckets a lookup reads, as (way, bucket)"""
        if family != 1 or vrf >= self.vrf_count:
            return []
        return [(way, home(way, vrf, address >> 64, self.buckets)) for way in range(WAYS)]


class LongImage:
    """Anchor entries and extension nodes for a set of long prefixes, built bottom up per /64

    Every long prefix is (vrf, upper, low, length, route) with low the address bits 63 to 0 past the
    length cleared. A /64 with one prefix is held inline. With two or more, the anchor holds the
    first node and the prefixes take result pointers in the order of their node's internal bits.
    """

    def __init__(self, geometry, ext_depth):
        self.geometry = geometry
        self.ext_depth = ext_depth
        self.banks = {stage: {} for stage in range(2, 17)}
        self.free = {stage: 0 for stage in range(2, 17)}
        self.next_result = 0
        self.pointers = {}

    def allocate(self, stage, count):
        base = self.free[stage]
        if base + count > self.ext_depth:
            raise trie.TableFull(f"extension bank {stage}")
        self.free[stage] = base + count
        return base

    def node(self, group, index, prefixes):
        """Word of a /64's node on low nibble index, for its prefixes of length 64 + 4 index and longer"""
        first = 64 + 4 * index
        internal = 0
        for low, length, _ in prefixes:
            if length <= first + 3:
                level = length - first
                value = (low >> (60 - 4 * index)) & 0xF
                internal |= 1 << trie.internal_position(level, value)
        result_base = self.next_result
        self.next_result += bin(internal).count("1")
        for low, length, _ in prefixes:
            if length <= first + 3:
                level = length - first
                position = trie.internal_position(level, (low >> (60 - 4 * index)) & 0xF)
                self.pointers[(group, low, length)] = result_base + trie.popcount_below(internal, position)

        # Children share one block in the next bank, in nibble order
        children = {}
        for low, length, route in prefixes:
            if length > first + 3:
                children.setdefault((low >> (60 - 4 * index)) & 0xF, []).append((low, length, route))
        external = sum(1 << value for value in children)
        child_base = 0
        if children:
            stage = index + 2
            child_base = self.allocate(stage, len(children))
            for offset, value in enumerate(sorted(children)):
                self.banks[stage][child_base + offset] = self.node(group, index + 1, children[value])
        return self.geometry.node_word(internal, external, child_base, result_base)

    def path(self, first_node, address):
        """(stage, address) of every extension node a lookup reads below the first node"""
        reads = []
        word = first_node
        for index in range(15):
            internal, external, child_base, _ = self.geometry.split_node(word)
            value = (address >> (60 - 4 * index)) & 0xF
            if not (external >> value) & 1:
                break
            child = child_base + trie.popcount_below(external, value)
            reads.append((index + 2, child))
            word = self.banks[index + 2].get(child, 0)
        return reads


def longest(prefixes, address):
    """Longest of a /64's prefixes that covers the low address bits, or None"""
    best = None
    for low, length, route in prefixes:
        mask = ((1 << (length - 64)) - 1) << (128 - length)
        if address & mask == low and (best is None or length > best[1]):
            best = (low, length, route)
    return best
