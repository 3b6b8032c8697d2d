"""Trie arrays of a route set"""

from collections import Counter, defaultdict

import apl_model as model

STRIDE = 4
RESULTS = 14
NODE_TOP_CLASS = 4
RESULT_TOP_CLASS = 5
NODE_REGION = 16
RESULT_REGION = 32

# Extension banks 2 to 16 are allocators 17 to 31
EXTENSION_BASE = 17
EXTENSION_ALLOCATORS = range(EXTENSION_BASE, EXTENSION_BASE + len(model.EXTENSION_STAGES))


def size_class(count):
    return (count - 1).bit_length()


def route_stage(family, length):
    """Stage of the node that holds a prefix of 8 bits or more"""
    return min((length - 8) // STRIDE + 1, model.LAST_STAGE[family])


def top_class(allocator):
    return RESULT_TOP_CLASS if allocator == RESULTS else NODE_TOP_CLASS


def extension_allocator(stage):
    return EXTENSION_BASE + stage - 2


def is_long(route):
    _, family, _, length = route
    return family == model.IPV6 and length in model.LONG_LENGTHS


def anchor_key(route):
    vrf, _, bits, length = route
    return vrf, bits >> (length - model.ANCHOR_LENGTH)


def extension_node(bits, length, stage):
    """First bits of a long prefix that name its extension node at stage"""
    return bits >> (length - model.extension_depth(stage))


def long_arrays(prefixes):
    """(allocator, size class) of every array of one /64's extension trie; none while it is inline.

    The anchor entry holds the stage-1 node, so its child array goes to extension bank 2, and every
    node with results has a result array in the result table."""
    arrays = Counter()
    if len(prefixes) < 2:
        return arrays
    ends = Counter()
    children = defaultdict(set)
    for bits, length in prefixes:
        owner = model.extension_stage(length)
        ends[(owner, extension_node(bits, length, owner))] += 1
        for stage in range(1, owner):
            children[(stage, extension_node(bits, length, stage))].add(extension_node(bits, length, stage + 1))
    for count in ends.values():
        arrays[(RESULTS, size_class(count))] += 1
    for (stage, _), below in children.items():
        arrays[(extension_allocator(stage + 1), size_class(len(below)))] += 1
    return arrays


def long_needs(prefixes, bits, length):
    """(allocator, size class) of every block an insert of a long prefix takes under its /64.

    The first prefix of a /64 goes inline and the second builds the whole trie. Later ones copy the
    result array of their node and add a child to the first node that is new on their path."""
    if not prefixes:
        return []
    if len(prefixes) == 1:
        return sorted(long_arrays(set(prefixes) | {(bits, length)}).elements())
    owner = model.extension_stage(length)

    def below(stage, node):
        """Prefixes under an extension node, and the distinct children they reach"""
        depth = model.extension_depth(stage)
        under = [(other, size) for other, size in prefixes if size >= depth and other >> (size - depth) == node]
        children = {extension_node(other, size, stage + 1) for other, size in under if model.extension_stage(size) > stage}
        return under, children

    result = []
    for stage in range(2, owner + 1):
        under, _ = below(stage, extension_node(bits, length, stage))
        if not under:
            _, siblings = below(stage - 1, extension_node(bits, length, stage - 1))
            result.append((extension_allocator(stage), size_class(len(siblings) + 1)))
    node = extension_node(bits, length, owner)
    ends = sum(
        1
        for other, size in prefixes
        if model.extension_stage(size) == owner and extension_node(other, size, owner) == node
    )
    result.append((RESULTS, size_class(ends + 1)))
    return result


class TrieShape:
    """Nodes of the route tries and the array sizes of each node and result allocator.

    A stage-s node is named by the first 4s + 4 bits of its prefixes. Node bank 1 holds one node
    per root word, node bank s + 1 the child array of each stage-s node, and the result table one
    array per node with results (short-A and short-B included)."""

    def __init__(self):
        self.below = Counter()
        self.children = Counter()
        self.ends = Counter()
        self.arrays = {allocator: Counter() for allocator in [*range(RESULTS + 1), *EXTENSION_ALLOCATORS]}
        self.routes = set()
        self.synced = {}
        self.long_sets = defaultdict(set)

    # Nodes of one route
    @staticmethod
    def path(vrf, family, bits, length):
        """Nodes from stage 1 to the route's own node"""
        stages = range(1, route_stage(family, length) + 1)
        return [(vrf, family, stage, bits >> (length - STRIDE * stage - 4)) for stage in stages]

    @classmethod
    def owner(cls, vrf, family, bits, length):
        """Node whose result array holds the route"""
        if length < STRIDE:
            return (vrf, family, "short_a")
        if length < 2 * STRIDE:
            return (vrf, family, "short_b", bits >> (length - STRIDE))
        return cls.path(vrf, family, bits, length)[-1]

    # Array bookkeeping
    def _resize(self, allocator, old, new):
        if old:
            self.arrays[allocator][size_class(old)] -= 1
        if new:
            self.arrays[allocator][size_class(new)] += 1

    def _count(self, route, step):
        vrf, family, bits, length = route
        if length >= 2 * STRIDE:
            path = self.path(vrf, family, bits, length)
            for number, node in enumerate(path):
                self.below[node] += step
                created = step > 0 and self.below[node] == 1
                dropped = step < 0 and self.below[node] == 0
                if not created and not dropped:
                    continue

                # Add or drop the node in its array
                if number == 0:
                    self._resize(0, int(step < 0), int(step > 0))
                else:
                    parent = path[number - 1]
                    stage = parent[2]
                    self.children[parent] += step
                    self._resize(stage, self.children[parent] - step, self.children[parent])
        node = self.owner(*route)
        self.ends[node] += step
        self._resize(RESULTS, self.ends[node] - step, self.ends[node])

    def _count_long(self, route, step):
        """Swap the arrays of the route's /64 for those it has with the route added or removed"""
        key = anchor_key(route)
        prefixes = self.long_sets[key]
        for (allocator, size), count in long_arrays(prefixes).items():
            self.arrays[allocator][size] -= count
        if step > 0:
            prefixes.add(route[2:])
        else:
            prefixes.discard(route[2:])
        for (allocator, size), count in long_arrays(prefixes).items():
            self.arrays[allocator][size] += count
        if not prefixes:
            del self.long_sets[key]

    def add(self, route):
        if route not in self.routes:
            self.routes.add(route)
            if is_long(route):
                self._count_long(route, 1)
            else:
                self._count(route, 1)

    def remove(self, route):
        if route in self.routes:
            self.routes.discard(route)
            if is_long(route):
                self._count_long(route, -1)
            else:
                self._count(route, -1)

    # Model versions
    def sync(self, routes):
        """Follow the trie routes of a model version, comparing only the dictionaries that changed"""
        old = self.synced
        for key in set(old) | set(routes):
            before, after = old.get(key, {}), routes.get(key, {})
            if before is after:
                continue
            vrf, family = key
            for length in set(before) | set(after):
                first, second = before.get(length, {}), after.get(length, {})
                if first is second:
                    continue
                for bits in set(first) - set(second):
                    self.remove((vrf, family, bits, length))
                for bits in set(second) - set(first):
                    self.add((vrf, family, bits, length))
        self.synced = routes

    # Allocations of an insert
    def needs(self, route):
        """(allocator, size class) of every block an insert of the route takes, on this route set"""
        if is_long(route):
            return long_needs(self.long_sets.get(anchor_key(route), set()), route[2], route[3])
        vrf, family, bits, length = route
        owner = self.owner(*route)
        result = []
        if length >= 2 * STRIDE:
            path = self.path(vrf, family, bits, length)
            for number, node in enumerate(path):
                if self.below[node]:
                    continue
                if number == 0:
                    result.append((0, 0))
                else:
                    parent = path[number - 1]
                    result.append((parent[2], size_class(self.children[parent] + 1)))
        result.append((RESULTS, size_class(self.ends[owner] + 1)))
        return result

    def largest_needs(self, route):
        """Largest size class that an insert of the route can take in each allocator, on any subset
        of this route set"""
        if is_long(route):
            prefixes = self.long_sets.get(anchor_key(route), set()) | {route[2:]}
            largest = {}
            for allocator, size in long_arrays(prefixes):
                largest[allocator] = max(largest.get(allocator, 0), size)
            return sorted(largest.items())
        vrf, family, bits, length = route
        owner = self.owner(*route)
        result = []
        if length >= 2 * STRIDE:
            path = self.path(vrf, family, bits, length)
            result.append((0, 0))
            for parent in path[:-1]:
                result.append((parent[2], min(size_class(self.children[parent] + 1), NODE_TOP_CLASS)))
        result.append((RESULTS, min(size_class(self.ends[owner] + 1), RESULT_TOP_CLASS)))
        return result

    def could_refuse(self, allocator, wanted, depth):
        """True when the arrays could leave no free block of the class outside the reserve.

        A refusal needs every aligned block of the wanted class to hold part of an array, in all
        but one region of the largest class, because the buddy rule merges any free aligned block
        into one free block at least that large."""
        region = RESULT_REGION if allocator == RESULTS else NODE_REGION
        covered = sum(count * max(1, (1 << block) >> wanted) for block, count in self.arrays[allocator].items())
        return covered >= (depth // region - 1) * (region >> wanted)


def route_key(vrf, family, prefix, length):
    """(vrf, family, prefix bits, length) of a trie route as the model keys it"""
    width = model.ADDRESS_BITS[family]
    return vrf, family, model.prefix_bits(prefix & model.mask(width), family, length), length
