"""Route inserts replayed through buddy models of the allocators and the host table placement"""

from collections import defaultdict

import anchor_table
import host_table
import trie_image as trie
from buddy_model import OK, BuddyModel

NODE_ORDERS = 4
RESULT_ORDERS = 5
RESULTS = "result"
HOSTS = "host"
ANCHORS = "anchor"
HOST_LENGTH = 128
ANCHOR_LENGTH = 64

# The extension continues the walk below /64: its stage k is walk stage k + 14 of a key whose
# first 64 bits the anchor entry matched, and the stage-1 node sits in the anchor entry
EXTENSION_OFFSET = 14
EXTENSION_LAST = 30


def extension_allocator(bank):
    return f"extension {bank}"


def size_class(count):
    return (count - 1).bit_length()


class TrieFill:
    """Tracks the bitmaps of every trie node and reallocates each array whose size an insert
    changes, new block first and old block freed after, as copy-on-write does"""

    def __init__(self, geometry, host_buckets, ext_depth=0, anchor_buckets=1):
        self.geometry = geometry
        self.hosts = host_table.HostTable(host_buckets)
        self.anchors = anchor_table.AnchorTable(anchor_buckets)
        self.allocators = {
            stage: BuddyModel(depth, 0, NODE_ORDERS) for stage, depth in enumerate(geometry.node_depth, 1)
        }
        self.allocators[RESULTS] = BuddyModel(geometry.result_depth, 0, RESULT_ORDERS)
        if ext_depth:
            for bank in range(2, 17):
                self.allocators[extension_allocator(bank)] = BuddyModel(ext_depth, 0, NODE_ORDERS)
        self.internal = defaultdict(set)
        self.children = defaultdict(set)
        self.blocks = {}
        self.long = defaultdict(list)

    def insert(self, vrf, family, prefix, length):
        """Place one new prefix; returns None, or the allocator that refused a block"""
        self.marked = []
        if family == trie.IPV6 and length > ANCHOR_LENGTH:
            changes = self._long_changes(vrf, prefix, length)
            if changes is None:
                return ANCHORS
        else:
            changes = self._changes(vrf, family, trie.walk_key(family, prefix), length)
        granted = []
        for array, count, allocator in changes:
            status, addr, _, _ = self.allocators[allocator].allocate(size_class(count), False, False)
            if status != OK:
                for _, new_addr, new_count, owner in granted:
                    self.allocators[owner].release(new_addr, size_class(new_count))
                self._undo()
                return allocator
            granted.append((array, addr, count, allocator))
        for array, addr, count, allocator in granted:
            old = self.blocks.get(array)
            if old is not None:
                self.allocators[allocator].release(old[0], size_class(old[1]))
            self.blocks[array] = (addr, count)
        if family == trie.IPV6 and length > ANCHOR_LENGTH:
            self.long[(vrf, prefix >> 64)].append((prefix, length))
        return None

    def _long_changes(self, vrf, prefix, length):
        """Arrays of a long prefix: none for the first under its /64, which goes inline in a new
        anchor entry (None when it finds no place), the whole trie for the second, and the path
        for later ones"""
        upper = prefix >> 64
        held = self.long[(vrf, upper)]
        if not held:
            return [] if self.anchors.insert(vrf, upper, None).fits else None
        path = (vrf, "anchor", upper)
        arrays = {}
        for other, other_length in (held if len(held) == 1 else []) + [(prefix, length)]:
            changes = self._changes_from(path, other, other_length, EXTENSION_OFFSET + 1, EXTENSION_LAST)
            for array, count, allocator in changes:
                arrays[array] = (count, allocator)
        return [(array, count, allocator) for array, (count, allocator) in arrays.items()]

    def words_in_use(self, allocator):
        model = self.allocators[allocator]
        free = sum(count << order for order, count in enumerate(model.counts))
        return model.units - free

    def _changes(self, vrf, family, key, length):
        """Arrays that the insert resizes or creates, as (array, entries, allocator)"""
        if length < 2 * trie.STRIDE:
            short = length >= trie.STRIDE
            node = (vrf, family, "short", trie.nibble(key, 0) if short else None)
            level = length - trie.STRIDE if short else length
            self._mark(self.internal[node], trie.internal_position(level, trie.nibble(key, int(short))))
            return [(("results", node), len(self.internal[node]), RESULTS)]
        path = (vrf, family, key >> (trie.KEY_BITS - 8))
        changes = [] if ("root", path) in self.blocks else [(("root", path), 1, 1)]
        return changes + self._changes_from(path, key, length, 1, trie.LAST_STAGE[family])

    def _changes_from(self, path, key, length, stage, last_stage):
        """Arrays that the insert resizes or creates from the stage node on path down"""
        changes = []
        while True:
            first = trie.STRIDE * stage + trie.STRIDE
            value = trie.nibble(key, stage + 1)
            last = stage == last_stage
            if length < first + trie.STRIDE or last:
                if length < first + trie.STRIDE:
                    self._mark(self.internal[path], trie.internal_position(length - first, value))
                else:
                    self._mark(self.children[path], value)
                results = len(self.internal[path]) + (len(self.children[path]) if last else 0)
                return changes + [(("results", path), results, RESULTS)]
            if value not in self.children[path]:
                self._mark(self.children[path], value)
                owner = stage + 1 if stage < EXTENSION_OFFSET else extension_allocator(stage + 1 - EXTENSION_OFFSET)
                changes.append((("children", path), len(self.children[path]), owner))
            path = path + (value,)
            stage += 1

    def _mark(self, bits, value):
        if value not in bits:
            bits.add(value)
            self.marked.append((bits, value))

    def _undo(self):
        for bits, value in self.marked:
            bits.discard(value)

    def replay(self, routes):
        """Insert routes in order until the first refusal; returns (inserted per family, refusal)"""
        inserted = defaultdict(int)
        for vrf, family, prefix, length, index, kind in routes:
            if length == HOST_LENGTH:
                refused = None if self.hosts.insert(vrf, prefix, (kind, index)).fits else HOSTS
            else:
                refused = self.insert(vrf, family, prefix, length)
            if refused is not None:
                return inserted, (vrf, family, prefix, length, refused)
            inserted[family] += 1
        return inserted, None
