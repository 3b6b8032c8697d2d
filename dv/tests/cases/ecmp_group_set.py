"""ECMP group set"""

import random
import sys
from collections import Counter

SEED = 6151
GROUP_COUNT = 4096
NEXT_HOP_COUNT = 65536
MAX_MEMBERS = 48

# Fabric groups spread over many uplinks take 256 buckets, and tenant and service groups with a
# few members take 64. Member counts are weights by count.
WIDE_SHARE = 0.5
NARROW_MEMBERS = {2: 4, 3: 2, 4: 4, 6: 1, 8: 2}
WIDE_MEMBERS = {4: 1, 8: 3, 16: 3, 24: 1, 32: 2, 48: 1}


def weighted(rng, table):
    return rng.choices(list(table), list(table.values()))[0]


def generate(group_count=GROUP_COUNT, next_hops=NEXT_HOP_COUNT, seed=SEED):
    """Groups as (group, wide, members), members being distinct next-hop indices.

    The members of a group come from one run of next hops, as the uplinks of a leaf would."""
    rng = random.Random(seed)
    groups = []
    for group in range(group_count):
        wide = int(rng.random() < WIDE_SHARE)
        count = weighted(rng, WIDE_MEMBERS if wide else NARROW_MEMBERS)
        base = rng.randrange(next_hops - 2 * MAX_MEMBERS)
        members = rng.sample(range(base, base + 2 * MAX_MEMBERS), count)
        groups.append((group, wide, members))
    return groups


def summary(groups):
    sizes = Counter(256 if wide else 64 for _, wide, _ in groups)
    members = Counter(len(members) for _, _, members in groups)
    return [
        f"{len(groups)} groups, {sizes[256]} of 256 buckets and {sizes[64]} of 64",
        "members per group: " + ", ".join(f"{count}: {number}" for count, number in sorted(members.items())),
    ]


if __name__ == "__main__":
    count = int(sys.argv[1]) if len(sys.argv) > 1 else GROUP_COUNT
    print("\n".join(summary(generate(count))))
