"""Data-center ACL rule set"""

import random
import sys
from collections import Counter

SEED = 5113
RULE_COUNT = 512
TENANTS = 24
FULL_RULE_COUNT = 8192
FULL_TENANTS = 384

# Key fields as (lowest bit, width)
FAMILY = (0, 1)
VRF = (1, 10)
SRC = (11, 128)
DST = (139, 128)
PROTOCOL = (267, 8)
DSCP = (275, 6)
TCP_FLAGS = (281, 6)
DST_LABELS = (304, 16)
KEY_BITS = 320

# Destination port regions of the range table: (boundary, label bit)
PORT_REGIONS = ((22, 0), (53, 1), (80, 2), (443, 3), (3306, 4), (5432, 5), (6379, 6), (8080, 7), (9092, 8))
PROTOCOLS = (6, 6, 6, 17, 1)


def field(position, width=None):
    low, full = position
    return ((1 << (full if width is None else width)) - 1) << low


def put(position, value):
    low, width = position
    return (value & ((1 << width) - 1)) << low


# Group patterns, the way a security-group compiler would pick them: tenant host, tenant subnet
# pairs, service ports on a subnet, and coarser protocol and VRF tuples
PATTERNS = (
    field(FAMILY) | field(VRF) | field(DST, 32),
    field(FAMILY) | field(SRC, 24) | field(DST, 24),
    field(FAMILY) | field(DST, 24) | field(PROTOCOL) | field(DST_LABELS),
    field(FAMILY) | field(SRC, 32) | field(DST, 32),
    field(FAMILY) | field(VRF) | field(DST, 16) | field(PROTOCOL),
    field(FAMILY) | field(VRF) | field(SRC, 24),
    field(FAMILY) | field(PROTOCOL) | field(DST_LABELS),
    field(FAMILY) | field(VRF) | field(DST, 20),
)

# Rule shapes: (weight, mask); most cover two or three patterns, a few cover none
SHAPES = (
    (30, PATTERNS[0] | field(PROTOCOL) | field(DST_LABELS)),
    (14, PATTERNS[0]),
    (16, PATTERNS[1] | field(PROTOCOL)),
    (12, PATTERNS[2] | field(VRF)),
    (8, PATTERNS[3] | field(VRF) | field(PROTOCOL)),
    (8, PATTERNS[4] | field(SRC, 16)),
    (6, PATTERNS[5] | field(DST, 24)),
    (4, PATTERNS[6]),
    (1, field(DSCP) | field(FAMILY)),
    (1, field(TCP_FLAGS, 3)),
)


def generate(vrf_count=16, seed=SEED, count=RULE_COUNT, tenant_count=TENANTS):
    """Rules as (rule_id, priority, value, mask, action) with value already ANDed with mask.

    Tenants own a few /24 server subnets in one VRF. Rules allow or deny service ports between
    their hosts and subnets, so many rules share a subnet and a few ports. The full-size set keeps
    the rules per tenant of the 512-rule set by growing the tenants with the rules."""
    rng = random.Random(seed)
    tenants = []
    for _ in range(tenant_count):
        vrf = rng.randrange(vrf_count)
        subnets = [0x0A000000 | rng.randrange(1 << 16) << 8 for _ in range(rng.randint(2, 5))]
        tenants.append((vrf, subnets))
    rules = []
    seen = set()
    while len(rules) < count:
        vrf, subnets = rng.choice(tenants)
        source = rng.choice(subnets) | rng.randrange(1, 255)
        destination = rng.choice(subnets) | rng.randrange(1, 255)
        boundary, label = rng.choice(PORT_REGIONS)
        key = put(VRF, vrf) | put(SRC, source) | put(DST, destination)
        key |= put(PROTOCOL, rng.choice(PROTOCOLS)) | put(DST_LABELS, 1 << label)
        key |= put(DSCP, rng.randrange(64)) | put(TCP_FLAGS, rng.randrange(64))
        mask = rng.choices([shape for _, shape in SHAPES], [weight for weight, _ in SHAPES])[0]
        if (key & mask, mask) in seen:
            continue
        seen.add((key & mask, mask))
        action = rng.choices((0, 1, 2, 3), (6, 3, 1, 1))[0]
        rules.append((len(rules), rng.randrange(64), key & mask, mask, action))
    return rules


def summary(rules):
    shapes = Counter(mask for _, _, _, mask, _ in rules)
    covered = Counter(
        sum(1 for pattern in PATTERNS if mask & pattern == pattern) for _, _, _, mask, _ in rules
    )
    lines = [f"{len(rules)} rules in {len(shapes)} mask shapes"]
    lines.append("patterns covered per rule: " + ", ".join(f"{k}: {v}" for k, v in sorted(covered.items())))
    return lines


def full_size(vrf_count=256):
    """The 8K-rule set of the default build"""
    return generate(vrf_count, count=FULL_RULE_COUNT, tenant_count=FULL_TENANTS)


if __name__ == "__main__":
    if sys.argv[1:2] == ["full"]:
        rules = full_size()
    else:
        rules = generate(int(sys.argv[1]) if len(sys.argv) > 1 else 16)
    for line in summary(rules):
        print(line)
