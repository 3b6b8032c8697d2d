"""ACL rule placement"""

from dataclasses import dataclass

SLOTS = 4
CHAIN_BOUND = 8
KEY_BYTES = 40
BUCKETS = {"default": 512, "scale16": 32, "small": 8, "min": 8, "max": 8}

CRC32_POLYNOMIAL = 0x04C11DB7
CRC32C_POLYNOMIAL = 0x1EDC6F41


def _crc_table(polynomial):
    table = []
    for byte in range(256):
        crc = byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ polynomial) if crc & 0x80000000 else crc << 1
            crc &= 0xFFFFFFFF
        table.append(crc)
    return table


CRC_TABLES = (_crc_table(CRC32_POLYNOMIAL), _crc_table(CRC32C_POLYNOMIAL))


def crc(data, table):
    """MSB-first CRC with all-ones start, no reflection and no final XOR"""
    value = 0xFFFFFFFF
    for byte in data:
        value = ((value << 8) & 0xFFFFFFFF) ^ table[((value >> 24) ^ byte) & 0xFF]
    return value


_hash_cache = {}


def home(table, masked_key, buckets):
    """Bucket of a key already ANDed with the group pattern: CRC-32 for table 0, CRC-32C for 1"""
    cached = _hash_cache.get((table, masked_key))
    if cached is None:
        if len(_hash_cache) > 200000:
            _hash_cache.clear()
        cached = crc(masked_key.to_bytes(KEY_BYTES, "big"), CRC_TABLES[table])
        _hash_cache[(table, masked_key)] = cached
    return cached & (buckets - 1)


@dataclass(frozen=True)
class Slot:
    """One occupied slot: the stored value is already ANDed with the mask"""

    rule_id: int
    priority: int
    value: int
    mask: int

    def matches(self, key):
        return key & self.mask == self.value


class Placement:
    """Working copy of every slot of the groups and the overflow array.

    A location is ("bucket", group, table, bucket, slot) or ("overflow", index)."""

    def __init__(self, patterns, buckets, overflow_entries, slots=None, overflow=None):
        self.patterns = tuple(patterns)
        self.buckets = buckets
        self.slots = dict(slots or {})
        self.overflow = list(overflow or (None,) * overflow_entries)
        self.chain_ends = []

    # Buckets
    def bucket(self, group, table, bucket):
        return self.slots.get((group, table, bucket), (None,) * SLOTS)

    def entry(self, location):
        if location[0] == "overflow":
            return self.overflow[location[1]]
        return self.bucket(*location[1:4])[location[4]]

    def write(self, location, entry):
        if location[0] == "overflow":
            self.overflow[location[1]] = entry
            return
        key = location[1:4]
        slots = list(self.bucket(*key))
        slots[location[4]] = entry
        if any(slots):
            self.slots[key] = tuple(slots)
        else:
            self.slots.pop(key, None)

    def home_of(self, group, table, value):
        return home(table, value & self.patterns[group], self.buckets)

    def free_slot(self, group, table, bucket):
        slots = self.bucket(group, table, bucket)
        return next((slot for slot in range(SLOTS) if slots[slot] is None), None)

    def eligible(self, mask):
        """Groups whose pattern the rule mask covers, in group order"""
        return [group for group, pattern in enumerate(self.patterns) if mask & pattern == pattern]

    # Placement procedure
    def place(self, item):
        """Writes, in issue order, that place the item; None when it fits nowhere.

        Each write is (location, entry). Moves come first, from the free end, and the item's own
        write is last."""
        groups = self.eligible(item.mask)
        self.chain_ends = []
        for group in groups:
            for table in (0, 1):
                bucket = self.home_of(group, table, item.value)
                slot = self.free_slot(group, table, bucket)
                if slot is not None:
                    return [(("bucket", group, table, bucket, slot), item)]
        for group in groups:
            for table in (0, 1):
                writes = self.chain(group, table, item)
                if writes is not None:
                    return writes
        index = next((index for index, entry in enumerate(self.overflow) if entry is None), None)
        if index is None:
            return None
        return [(("overflow", index), item)]

    def chain(self, group, table, item):
        """Bounded cuckoo chain from the item's home bucket in one table.

        How each chain ended is kept in chain_ends: a move count, "repeat" or "bound"."""
        current = (group, table, self.home_of(group, table, item.value))
        used = []
        victims = []
        for move in range(1, CHAIN_BOUND + 1):
            location = ("bucket", *current, (move - 1) % SLOTS)
            victim = self.entry(location)
            if location in used or victim is None:
                self.chain_ends.append("repeat")
                return None
            used.append(location)
            victims.append(victim)
            other = 1 - current[1]
            target = (group, other, self.home_of(group, other, victim.value))
            free = self.free_slot(*target)
            if free is not None:
                writes = [(("bucket", *target, free), victims[-1])]
                for index in range(len(used) - 2, -1, -1):
                    writes.append((used[index + 1], victims[index]))
                writes.append((used[0], item))
                self.chain_ends.append(move)
                return writes
            current = target
        self.chain_ends.append("bound")
        return None

    def apply(self, writes):
        for location, entry in writes:
            self.write(location, entry)

    def locate(self, rule_id):
        """Every location that holds the rule ID"""
        found = []
        for (group, table, bucket), slots in self.slots.items():
            for slot, entry in enumerate(slots):
                if entry is not None and entry.rule_id == rule_id:
                    found.append(("bucket", group, table, bucket, slot))
        for index, entry in enumerate(self.overflow):
            if entry is not None and entry.rule_id == rule_id:
                found.append(("overflow", index))
        return found

    def in_overflow(self):
        return sum(1 for entry in self.overflow if entry is not None)
