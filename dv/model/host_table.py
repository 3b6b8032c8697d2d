"""IPv6 host table placement"""

from dataclasses import dataclass, field

import apl_model as model
import secded

WAYS = 2
SLOTS = 4
STASH_ENTRIES = 8
CHAIN_LIMIT = 8
TABLE_WAYS = (18, 19)
TABLE_STASH = 43

# Host entry fields, as (lowest bit, width)
ENTRY_ROUTE = (0, 17)
ENTRY_ADDRESS = (17, 128)
ENTRY_VRF = (145, 10)
ENTRY_VALID = (155, 1)
ENTRY_BITS = 156
BUCKET_BITS = SLOTS * ENTRY_BITS
BUCKET_LANES = tuple(secded.lane_widths(BUCKET_BITS))
STASH_LANES = tuple(secded.lane_widths(ENTRY_BITS))


@dataclass(frozen=True)
class HostEntry:
    vrf: int
    address: int
    route: tuple

    @property
    def key(self):
        return self.vrf, self.address

    def word(self):
        kind, index = self.route
        word = (index & model.mask(16)) | (kind & 1) << 16
        word |= (self.address & model.mask(128)) << ENTRY_ADDRESS[0]
        word |= (self.vrf & model.mask(10)) << ENTRY_VRF[0]
        return word | 1 << ENTRY_VALID[0]


@dataclass
class Placement:
    """Where an insert goes: a slot, a chain of moves ending in a free slot, or a stash entry.

    A chain lists victim slots from the item's slot to the far end, and free is the slot the last
    victim moves into. reads lists every bucket the search read, as (way, bucket)."""

    slot: tuple = None
    chain: list = field(default_factory=list)
    free: tuple = None
    stash: int = None
    reads: list = field(default_factory=list)
    failures: list = field(default_factory=list)

    @property
    def fits(self):
        return self.slot is not None or self.stash is not None


class HostTable:
    """Two ways of four-slot buckets and a stash, placed by the bounded cuckoo procedure"""

    def __init__(self, buckets):
        self.buckets = buckets
        self.reset()

    def reset(self):
        self.ways = [[[None] * SLOTS for _ in range(self.buckets)] for _ in range(WAYS)]
        self.stash = [None] * STASH_ENTRIES
        self.moves = []

    def homes(self, vrf, address):
        return tuple(model.host_bucket(way, vrf, address, self.buckets) for way in range(WAYS))

    @staticmethod
    def entry(vrf, address, route):
        return HostEntry(vrf, address, route)

    # Search
    def find(self, vrf, address):
        """(way, bucket, slot) or ("stash", index) of a present entry, or None"""
        for way, bucket in enumerate(self.homes(vrf, address)):
            for slot, entry in enumerate(self.ways[way][bucket]):
                if entry is not None and entry.key == (vrf, address):
                    return way, bucket, slot
        for index, entry in enumerate(self.stash):
            if entry is not None and entry.key == (vrf, address):
                return "stash", index
        return None

    def free_slot(self, way, bucket):
        for slot, entry in enumerate(self.ways[way][bucket]):
            if entry is None:
                return slot
        return None

    def plan(self, vrf, address):
        """Placement of a new entry, following the specification's rule placement steps"""
        homes = self.homes(vrf, address)
        placement = Placement(reads=[(0, homes[0]), (1, homes[1])])

        # Take the lowest free slot of h0, then of h1
        for way, bucket in enumerate(homes):
            slot = self.free_slot(way, bucket)
            if slot is not None:
                placement.slot = (way, bucket, slot)
                return placement

        # Search a chain from h0, then from h1
        for way, bucket in enumerate(homes):
            chain, free, reason = self._chain(way, bucket, placement.reads)
            if free is not None:
                placement.slot, placement.chain, placement.free = chain[0], chain, free
                return placement
            placement.failures.append(reason)

        # Fall back to the lowest free stash entry
        for index, entry in enumerate(self.stash):
            if entry is None:
                placement.stash = index
                return placement
        return placement

    def _chain(self, way, bucket, reads):
        chain = []
        for move in range(1, CHAIN_LIMIT + 1):
            victim = (way, bucket, (move - 1) % SLOTS)
            if victim in chain:
                return chain, None, "repeat"
            chain.append(victim)
            entry = self.ways[way][bucket][victim[2]]
            other = 1 - way
            home = self.homes(*entry.key)[other]
            reads.append((other, home))
            slot = self.free_slot(other, home)
            if slot is not None:
                return chain, (other, home, slot), None
            way, bucket = other, home
        return chain, None, "bound"

    # Changes
    def insert(self, vrf, address, route):
        """Place a new entry; returns the placement, which does not fit when the table is full"""
        placement = self.plan(vrf, address)
        entry = self.entry(vrf, address, route)
        if placement.stash is not None:
            self.stash[placement.stash] = entry
            return placement
        if placement.slot is None:
            return placement

        # Move the victims from the free end, then write the item over the first victim
        targets = placement.chain[1:] + [placement.free] if placement.chain else []
        for victim, target in reversed(list(zip(placement.chain, targets))):
            self._put(target, self._get(victim))
        self._put(placement.slot, entry)
        self.moves.append(len(placement.chain))
        return placement

    def replace(self, vrf, address, route):
        location = self.find(vrf, address)
        self._put(location, self.entry(vrf, address, route))

    def delete(self, vrf, address):
        self._put(self.find(vrf, address), None)

    def _get(self, location):
        if location[0] == "stash":
            return self.stash[location[1]]
        way, bucket, slot = location
        return self.ways[way][bucket][slot]

    def _put(self, location, entry):
        if location[0] == "stash":
            self.stash[location[1]] = entry
        else:
            way, bucket, slot = location
            self.ways[way][bucket][slot] = entry

    # Stored words
    def entries(self):
        for way in range(WAYS):
            for bucket in range(self.buckets):
                for entry in self.ways[way][bucket]:
                    if entry is not None:
                        yield entry
        yield from (entry for entry in self.stash if entry is not None)

    def stash_count(self):
        return sum(entry is not None for entry in self.stash)

    def bucket_word(self, way, bucket):
        """(value, care) of a bucket word; only the valid bit of an empty entry is defined"""
        value, care = 0, 0
        for slot, entry in enumerate(self.ways[way][bucket]):
            shift = slot * ENTRY_BITS
            if entry is None:
                care |= 1 << (shift + ENTRY_VALID[0])
            else:
                value |= entry.word() << shift
                care |= model.mask(ENTRY_BITS) << shift
        return value, care

    def stash_word(self, index):
        entry = self.stash[index]
        if entry is None:
            return 0, 1 << ENTRY_VALID[0]
        return entry.word(), model.mask(ENTRY_BITS)

    def lane(self, table, address, lane):
        """(value, care) of one SECDED lane of a way bucket or a stash entry"""
        if table == TABLE_STASH:
            value, care = self.stash_word(address)
            widths = STASH_LANES
        else:
            value, care = self.bucket_word(TABLE_WAYS.index(table), address)
            widths = BUCKET_LANES
        shift = sum(widths[:lane])
        return bits_of(value, shift, widths[lane]), bits_of(care, shift, widths[lane])


def bits_of(value, low, width):
    return (value >> low) & model.mask(width)
