"""Route dictionary, an independent walk of the table image, and block ownership"""

import host_table
import trie_image as trie

from route_bench import (
    ALLOCATORS,
    ANCHOR_BUCKETS,
    EXT_ALLOCATOR,
    EXT_LAST,
    EXTENSION,
    RESULT_ALLOCATOR,
    TABLE_EXT2,
    BankError,
    anchor_home,
    host_prefix,
    mask,
    popcount,
    size_class,
)

SHORT_LEVELS = 4
LONG_MIN, LONG_MAX = 65, 127
# Longest IPv6 prefix this engine places: /64 in the walk, /127 under an anchor
IPV6_LONGEST = LONG_MAX if EXTENSION else trie.MAX_LENGTH[trie.IPV6]


def max_length(family):
    return IPV6_LONGEST if family == trie.IPV6 else trie.MAX_LENGTH[family]


def is_long(family, length):
    return family == trie.IPV6 and LONG_MIN <= length <= LONG_MAX


class AnchorTable(host_table.HostTable):
    """Anchor placement: the host table's cuckoo procedure over the anchor hashes, keyed by /64"""

    def homes(self, vrf, address):
        return tuple(anchor_home(way, vrf, address, self.buckets) for way in range(host_table.WAYS))


class RouteTable:
    """Routes by VRF and family, searched by descending prefix length"""

    def __init__(self):
        self.tables = {}

    def prefixes(self, vrf, family):
        return self.tables.setdefault((vrf, family), {})

    def get(self, vrf, family, prefix, length):
        return self.prefixes(vrf, family).get((prefix, length))

    def put(self, vrf, family, prefix, length, route):
        self.prefixes(vrf, family)[(prefix, length)] = route

    def remove(self, vrf, family, prefix, length):
        del self.prefixes(vrf, family)[(prefix, length)]

    def longest_match(self, vrf, family, address):
        prefixes = self.prefixes(vrf, family)
        for length in range(max_length(family), -1, -1):
            route = prefixes.get((host_prefix(family, address, length), length))
            if route is not None:
                return route
        return None

    def count(self):
        return sum(len(prefixes) for prefixes in self.tables.values())

    def long_prefixes(self, vrf, upper):
        """Long prefixes under one /64, as (prefix, length, route)"""
        return [
            (prefix, length, route)
            for (prefix, length), route in self.prefixes(vrf, trie.IPV6).items()
            if is_long(trie.IPV6, length) and prefix >> 64 == upper
        ]

    def anchors(self):
        """Every /64 that holds a long prefix, as (vrf, upper)"""
        found = set()
        for (vrf, family), prefixes in self.tables.items():
            for prefix, length in prefixes:
                if is_long(family, length):
                    found.add((vrf, prefix >> 64))
        return found

    def items(self):
        for (vrf, family), prefixes in sorted(self.tables.items()):
            for (prefix, length), route in sorted(prefixes.items()):
                yield vrf, family, prefix, length, route


def _longest_internal(internal, value):
    """Result offset of the longest internal match of a nibble, or None"""
    for level in range(SHORT_LEVELS - 1, -1, -1):
        position = (1 << level) - 1 + (value >> (trie.STRIDE - level))
        if internal >> position & 1:
            return popcount(internal & ((1 << position) - 1))
    return None


class ImageWalker:
    """Reads the bank images the way the specification lays out the trie"""

    def __init__(self, geometry, memory, bench=None):
        self.geometry = geometry
        self.memory = memory
        self.bench = bench

    def word(self, table, address):
        return self.memory[table].get(address, 0)

    def short_a(self, vrf, family):
        return self.word(trie.TABLE_SHORT_A, vrf * 2 + family)

    def short_b(self, vrf, family, first):
        return self.word(trie.TABLE_SHORT_B, (vrf * 2 + family) * 16 + first)

    def root(self, vrf, family, byte):
        return self.word(trie.TABLE_ROOT, (vrf * 2 + family) * 256 + byte)

    def path(self, vrf, family, address):
        """Root word and the nodes below it on an address, as (table, address, word)"""
        geometry = self.geometry
        key = address << (trie.KEY_BITS - trie.ADDRESS_BITS[family])
        root = (trie.TABLE_ROOT, (vrf * 2 + family) * 256 + (key >> (trie.KEY_BITS - 8)))
        words = [root + (self.word(*root),)]
        valid, node = geometry.split_root(words[0][2])
        stage = 1
        while valid:
            table = trie.node_table(stage)
            word = self.word(table, node)
            words.append((table, node, word))
            _, external, child_base, _ = geometry.split_node(word)
            value = key >> (trie.KEY_BITS - 4 * (stage + 2)) & 0xF
            if stage == trie.LAST_STAGE[family] or not external >> value & 1:
                break
            node = child_base + popcount(external & ((1 << value) - 1))
            stage += 1
        return words

    def lookup(self, vrf, family, address):
        """Route word of the longest match, or None; a long prefix beats the walk"""
        if family == trie.IPV6 and EXTENSION and self.bench is not None:
            found = self.long_match(vrf, address)
            if found is not None:
                kind, value = found
                return value if kind == "route" else self.word(trie.TABLE_RESULT, value)
        pointer = self.result_pointer(vrf, family, address)
        return None if pointer is None else self.word(trie.TABLE_RESULT, pointer)

    # Long prefixes

    def anchor_entry(self, vrf, upper):
        """Fields of the anchor entry of a /64, or None"""
        found = self.bench.anchor_find(vrf, upper)
        return None if found is None else self.bench.anchor.fields(found[1])

    def ext_word(self, level, address):
        return self.word(TABLE_EXT2 + level - 2, address)

    def long_match(self, vrf, address):
        """("route", word) of an inline hit, ("pointer", result address) of a trie match, or None"""
        fields = self.anchor_entry(vrf, address >> 64)
        if fields is None:
            return None
        layout = self.bench.anchor
        _, trie_form, _, _, payload = fields
        low = address & mask(64)
        if not trie_form:
            length, prefix_low, route = layout.split_inline(payload)
            shift = 128 - length
            return ("route", route) if low >> shift == prefix_low >> shift else None
        node = payload & mask(self.geometry.width(trie.TABLE_NODE1))
        best = None
        level = 1
        while True:
            internal, external, child_base, result_base = self.geometry.split_node(node)
            value = low >> (64 - 4 * level) & 0xF
            offset = _longest_internal(internal, value)
            if offset is not None:
                best = result_base + offset
            if level == EXT_LAST or not external >> value & 1:
                break
            level += 1
            node = self.ext_word(level, child_base + popcount(external & ((1 << value) - 1)))
        return None if best is None else ("pointer", best)

    def ext_path(self, vrf, address):
        """Extension nodes on an address below the first, as (table, address, word)"""
        fields = self.anchor_entry(vrf, address >> 64)
        if fields is None or not fields[1]:
            return []
        node = fields[4] & mask(self.geometry.width(trie.TABLE_NODE1))
        low = address & mask(64)
        words = []
        for level in range(1, EXT_LAST):
            _, external, child_base, _ = self.geometry.split_node(node)
            value = low >> (64 - 4 * level) & 0xF
            if not external >> value & 1:
                break
            child = child_base + popcount(external & ((1 << value) - 1))
            node = self.ext_word(level + 1, child)
            words.append((TABLE_EXT2 + level - 1, child, node))
        return words

    def ext_blocks(self, found, empty):
        """Arrays of every trie anchor"""
        layout = self.bench.anchor
        for port, words in enumerate(self.bench.anchor_words):
            for index, word in enumerate(words):
                for slot in range(4 if port < 2 else 1):
                    entry = layout.slot(word, slot) if port < 2 else word
                    valid, trie_form, vrf, upper, payload = layout.fields(entry)
                    if valid and trie_form:
                        node = payload & mask(self.geometry.width(trie.TABLE_NODE1))
                        owner = f"anchor {vrf}/{upper:#x}"
                        self._ext_node_blocks(1, node, owner, found, empty)

    def _ext_node_blocks(self, level, word, owner, found, empty):
        internal, external, child_base, result_base = self.geometry.split_node(word)
        owner = f"{owner} > level {level}"
        if not internal and not external:
            empty.append(owner)
        if internal:
            found.append((RESULT_ALLOCATOR, result_base, size_class(popcount(internal)), owner))
        if external:
            if level == EXT_LAST:
                raise BankError(f"{owner}: external bits at the last extension level")
            children = popcount(external)
            found.append((EXT_ALLOCATOR + level - 1, child_base, size_class(children), owner))
            for offset in range(children):
                child = child_base + offset
                self._ext_node_blocks(level + 1, self.ext_word(level + 1, child), f"{owner} {child:#x}",
                                      found, empty)

    def result_pointer(self, vrf, family, address):
        """Result table address of the longest match, or None"""
        geometry = self.geometry
        key = address << (trie.KEY_BITS - trie.ADDRESS_BITS[family])

        def nibble(index):
            return key >> (trie.KEY_BITS - 4 * (index + 1)) & 0xF

        # Short-A on nibble 0, then short-B on nibble 1
        best = None
        internal, result_base = geometry.split_short(self.short_a(vrf, family))
        offset = _longest_internal(internal, nibble(0))
        if offset is not None:
            best = result_base + offset
        internal, result_base = geometry.split_short(self.short_b(vrf, family, nibble(0)))
        offset = _longest_internal(internal, nibble(1))
        if offset is not None:
            best = result_base + offset

        # Node stages below the root word
        valid, address_ = geometry.split_root(self.root(vrf, family, key >> (trie.KEY_BITS - 8)))
        stage = 1
        last_stage = trie.LAST_STAGE[family]
        while valid:
            word = self.word(trie.node_table(stage), address_)
            internal, external, child_base, result_base = geometry.split_node(word)
            value = nibble(stage + 1)
            below = external & ((1 << value) - 1)
            if stage == last_stage and external >> value & 1:
                best = result_base + popcount(internal) + popcount(below)
            else:
                offset = _longest_internal(internal, value)
                if offset is not None:
                    best = result_base + offset
            if stage == last_stage or not external >> value & 1:
                break
            address_ = child_base + popcount(below)
            stage += 1
        return best

    def blocks(self, tables):
        """Every array a lookup can reach from the given VRF tables, as (allocator, base, class, owner)"""
        geometry = self.geometry
        found = []
        empty = []
        for vrf, family in sorted(tables):
            shorts = [("short-A", self.short_a(vrf, family))]
            shorts += [(f"short-B {first}", self.short_b(vrf, family, first)) for first in range(16)]
            for name, word in shorts:
                internal, result_base = geometry.split_short(word)
                if internal:
                    level = size_class(popcount(internal))
                    found.append((RESULT_ALLOCATOR, result_base, level, f"{vrf}/{family} {name}"))
            for byte in range(256):
                valid, child = geometry.split_root(self.root(vrf, family, byte))
                if valid:
                    owner = f"{vrf}/{family} root {byte:#04x}"
                    found.append((0, child, 0, owner))
                    self._node_blocks(family, 1, child, owner, found, empty)
        if EXTENSION and self.bench is not None:
            self.ext_blocks(found, empty)
        return found, empty

    def _node_blocks(self, family, stage, address, owner, found, empty):
        internal, external, child_base, result_base = self.geometry.split_node(
            self.word(trie.node_table(stage), address)
        )
        last = stage == trie.LAST_STAGE[family]
        owner = f"{owner} > stage {stage} node {address:#x}"
        if not internal and not external:
            empty.append(owner)
        results = popcount(internal) + (popcount(external) if last else 0)
        if results:
            found.append((RESULT_ALLOCATOR, result_base, size_class(results), owner))
        if not last and external:
            children = popcount(external)
            found.append((stage, child_base, size_class(children), owner))
            for offset in range(children):
                self._node_blocks(family, stage + 1, child_base + offset, owner, found, empty)


def split_pairs(buddies, reachable, waiting):
    """Split each block whose halves hold arrays of their own

    A trie built from two prefixes takes one block of two nodes where both prefixes have a node
    in a bank, and each half is its own array, freed on its own."""
    changed = True
    while changed:
        changed = False
        for allocator in range(ALLOCATORS):
            owned = buddies[allocator].owned
            for base, level in list(owned.items()):
                key = (allocator, base)
                if level == 0 or (key in reachable and reachable[key][0] == level) or waiting.get(key) == level:
                    continue
                upper = base + (1 << (level - 1))
                halves = [(allocator, base), (allocator, upper)]
                if all((half in reachable and reachable[half][0] == level - 1) or waiting.get(half) == level - 1
                       for half in halves):
                    owned[base] = level - 1
                    owned[upper] = level - 1
                    changed = True


def check_ownership(walker, buddies, deferred, tables):
    """Reachable arrays are owned, never overlap, and with the deferred frees make up every owned block"""
    found, empty = walker.blocks(tables)
    if empty:
        raise BankError(f"empty node left in the trie: {empty[0]}")
    reachable = {}
    for allocator, base, level, owner in found:
        if base % (1 << level):
            raise BankError(f"{owner}: block {base:#x} class {level} of allocator {allocator} is not aligned")
        if (allocator, base) in reachable:
            raise BankError(f"{owner}: block {base:#x} of allocator {allocator} is reached twice")
        reachable[(allocator, base)] = (level, owner)
    waiting = {}
    for _, allocator, base, level in deferred:
        if (allocator, base) in waiting:
            raise BankError(f"block {base:#x} of allocator {allocator} is deferred twice")
        waiting[(allocator, base)] = level
    split_pairs(buddies, reachable, waiting)
    for allocator in range(ALLOCATORS):
        owned = buddies[allocator].owned
        for base, level in owned.items():
            key = (allocator, base)
            if key in reachable:
                if reachable[key][0] != level:
                    raise BankError(
                        f"{reachable[key][1]}: array of class {reachable[key][0]} in a block of class {level}"
                    )
                if key in waiting:
                    raise BankError(f"{reachable[key][1]}: block {base:#x} reachable and in deferred free")
            elif waiting.get(key) != level:
                raise BankError(f"allocator {allocator}: block {base:#x} class {level} leaked")
    for (allocator, base), (level, owner) in reachable.items():
        if buddies[allocator].owned.get(base) != level:
            raise BankError(f"{owner}: reachable block {base:#x} of allocator {allocator} is free")
    return len(found)
