"""Cuckoo chain of eight moves"""

# Bucket contents by name, tables 0 and 1, each slot given by its item's home in the other table.
# The new item's chain from h0 (A) walks A, C, A, C and repeats slot 0 of A after four victims.
# Its chain from h1 (C) walks C, A, C, A, D, B, D, B and finds F free after exactly eight moves.
TABLE0 = {"A": ("C", "C", "C", "D"), "B": ("D", "D", "D", "F")}
TABLE1 = {"C": ("A", "A", "A", "A"), "D": ("B", "B", "B", "B")}
ITEM = ("A", "C")
MOVES = 8
NAMES0 = ("A", "B")
NAMES1 = ("C", "D", "F")


def homes_in_order():
    """Home pairs (h0, h1) by bucket name, in an insert order that needs no move.

    Table 0 is filled first, so that every later item finds its h0 full and takes the lowest free
    slot of its h1. The new item comes last."""
    order = []
    for name, others in TABLE0.items():
        order += [(name, other) for other in others]
    for name, others in TABLE1.items():
        order += [(other, name) for other in others]
    return order + [ITEM]


def pairs():
    """The distinct home pairs that the layout needs"""
    return sorted(set(homes_in_order()))


def assign(homes):
    """Bucket numbers for the names, given the (h0, h1) of each available key.

    homes maps a key to its pair of bucket numbers. Returns the names' buckets and, for each
    needed pair, one key that has it, or None when the keys cannot make the layout."""
    by_home0 = {}
    for key, (home0, home1) in homes.items():
        by_home0.setdefault(home0, {}).setdefault(home1, key)

    # Take A and B in table 0, then C, D and F in table 1, each distinct from the others
    for bucket_a, row_a in sorted(by_home0.items()):
        for bucket_c in sorted(row_a):
            for bucket_d in sorted(set(row_a) - {bucket_c}):
                for bucket_b, row_b in sorted(by_home0.items()):
                    if bucket_b == bucket_a or bucket_d not in row_b:
                        continue
                    free = sorted(set(row_b) - {bucket_c, bucket_d})
                    if not free:
                        continue
                    buckets = {"A": bucket_a, "B": bucket_b, "C": bucket_c, "D": bucket_d, "F": free[0]}
                    rows = {bucket_a: row_a, bucket_b: row_b}
                    keys = {
                        (home0, home1): rows[buckets[home0]][buckets[home1]] for home0, home1 in pairs()
                    }
                    return buckets, keys
    return None


# Eight moves from the first home. The new item's chain from h0 (A) walks A, C, A, C, B, D, B, D
# and finds slot 0 of E free after exactly eight moves. Slot 3 of D holds an item whose h0 is E,
# which it could take only while E was full, so E's first item is deleted after the fill.
FIRST_TABLE0 = {"A": ("C", "C", "C", "C"), "B": ("D", "D", "D", "D"), "E": ("D", "D", "D", "D")}
FIRST_TABLE1 = {"C": ("A", "A", "A", "B"), "D": ("B", "B", "B", "E")}
FIRST_ITEM = ("A", "C")
FIRST_NAMES0 = ("A", "B", "E")
FIRST_NAMES1 = ("C", "D")

# Position in first_home_order() of the item deleted before the new one, the first of E
FIRST_REMOVED = 8


def first_home_order():
    """Home pairs (h0, h1) in insert order for the first-home layout, the new item last"""
    order = []
    for name, others in FIRST_TABLE0.items():
        order += [(name, other) for other in others]
    for name, others in FIRST_TABLE1.items():
        order += [(other, name) for other in others]
    return order + [FIRST_ITEM]


def first_home_assign(homes):
    """Bucket numbers for the first-home names and one key per needed pair, or None"""
    by_pair = {}
    for key, pair in homes.items():
        by_pair.setdefault(pair, key)
    needed = sorted(set(first_home_order()))
    tables0 = sorted({home0 for home0, _ in by_pair})
    tables1 = sorted({home1 for _, home1 in by_pair})

    # Try every choice of distinct buckets, table 0 names first
    def search(buckets, names):
        if not names:
            return buckets
        name = names[0]
        choices = tables0 if name in FIRST_NAMES0 else tables1
        for bucket in choices:
            same_table = [other for other in buckets if (other in FIRST_NAMES0) == (name in FIRST_NAMES0)]
            if any(buckets[other] == bucket for other in same_table):
                continue
            trial = {**buckets, name: bucket}
            known = [(trial[h0], trial[h1]) for h0, h1 in needed if h0 in trial and h1 in trial]
            if all(pair in by_pair for pair in known):
                found = search(trial, names[1:])
                if found is not None:
                    return found
        return None

    buckets = search({}, list(FIRST_NAMES0 + FIRST_NAMES1))
    if buckets is None:
        return None
    return buckets, {(h0, h1): by_pair[(buckets[h0], buckets[h1])] for h0, h1 in needed}
