"""Bounded cuckoo placement over two tables of four-slot buckets"""

SLOTS = 4
MAX_MOVES = 8


class CuckooTables:
    """Two tables of buckets holding item names, each item with a home bucket per table"""

    def __init__(self, buckets):
        self.buckets = buckets
        self.slots = [[[None] * SLOTS for _ in range(buckets)] for _ in range(2)]
        self.homes = {}
        self.broken = set()

    def place(self, item, homes, table, slot):
        self.homes[item] = homes
        bucket = homes[table]
        assert self.slots[table][bucket][slot] is None
        self.slots[table][bucket][slot] = item

    def fill(self, table, bucket, other_homes):
        """Fill a bucket with new items whose other-table homes are given slot by slot"""
        for slot, other in enumerate(other_homes):
            item = f"t{table}b{bucket}s{slot}"
            homes = [None, None]
            homes[table] = bucket
            homes[1 - table] = other
            self.place(item, tuple(homes), table, slot)

    def contents(self, table, bucket):
        """Used bits and other-table homes, as the client answers a read"""
        used = [item is not None for item in self.slots[table][bucket]]
        other = [self.homes[item][1 - table] if item is not None else 0 for item in self.slots[table][bucket]]
        return used, other

    def free_slot(self, table, bucket):
        for slot, item in enumerate(self.slots[table][bucket]):
            if item is None:
                return slot
        return None


def plan(tables, home0, home1, chain):
    """Outcome ("found", moves, positions), ("fail",) or ("error",)"""
    homes = (home0, home1)

    # Read both homes before deciding
    if (0, home0) in tables.broken or (1, home1) in tables.broken:
        return ("error",)

    # Take the lowest free slot of h0, then of h1
    for table in (0, 1):
        slot = tables.free_slot(table, homes[table])
        if slot is not None:
            return ("found", 0, [(table, homes[table], slot)])
    if not chain:
        return ("fail",)

    # Walk a chain from h0, then from h1
    for start in (0, 1):
        table, bucket = start, homes[start]
        positions = [(table, bucket, 0)]
        for moves in range(1, MAX_MOVES + 1):
            victim = tables.slots[table][bucket][(moves - 1) % SLOTS]
            other_table = 1 - table
            other_bucket = tables.homes[victim][other_table]
            if (other_table, other_bucket) in tables.broken:
                return ("error",)
            slot = tables.free_slot(other_table, other_bucket)
            if slot is not None:
                positions.append((other_table, other_bucket, slot))
                return ("found", moves, positions)
            if moves == MAX_MOVES:
                break
            table, bucket = other_table, other_bucket
            position = (table, bucket, moves % SLOTS)
            if position in positions:
                break
            positions.append(position)
    return ("fail",)


def execute(tables, item, item_homes, positions):
    """Apply a plan from its free end, as the client does"""
    for index in range(len(positions) - 1, 0, -1):
        source = positions[index - 1]
        target = positions[index]
        moved = tables.slots[source[0]][source[1]][source[2]]
        assert tables.homes[moved][target[0]] == target[1], "victim leaves its homes"
        tables.slots[target[0]][target[1]][target[2]] = moved
    first = positions[0]
    assert item_homes[first[0]] == first[1]
    tables.homes[item] = item_homes
    tables.slots[first[0]][first[1]][first[2]] = item
