"""Data-center prefix mix generator"""

import random
import sys
from collections import Counter

IPV4, IPV6 = 0, 1
SEED = 4099
IPV4_COUNT = 8192
IPV6_COUNT = 2048
FULL_IPV4_COUNT = 131072
FULL_IPV6_COUNT = 32768
HOPS = range(1, 25)
GROUPS = (0, 1)
GROUP_SHARE = 0.05

# The mix follows the general shape of a cloud data-center fabric with tenant VRFs. Server
# subnets of /24 carry most IPv4 routes, pods advertise /16 to /23 aggregates over them, and the
# longer routes come from small subnets, point-to-point links, loopbacks and host routes of
# virtual machines and service addresses. IPv6 sites take /48s, racks /56s and subnets /64s under
# per-VRF aggregates, and virtual machines take /128 host routes inside the subnets. Addresses are handed out in runs, as an address plan would, so that
# neighbouring routes share trie nodes the way real ones do. IPv6 point-to-point links take a /127
# each from a /64 of their own, or /127 and /126 links are numbered in order from shared /64s, and
# container and translation prefixes take /80 and /96 inside the subnets.
VRF_SHARES = (0.4, 0.2, 0.2, 0.2)

# Past the four fabric VRFs, the full-size mix gives each further VRF an equal tenant share
TENANT_SHARE = 0.6
IPV4_SHARES = {"subnet": 0.55, "aggregate": 0.18, "small": 0.07, "link": 0.05, "host": 0.14, "short": 0.01}
IPV4_AGGREGATES = {16: 1, 17: 0.5, 18: 1, 19: 1.5, 20: 2.5, 21: 2, 22: 3, 23: 3}
IPV4_SMALL = {25: 3, 26: 3, 27: 2, 28: 1.5, 29: 1}
IPV4_POOLS = (10, 10, 10, 172, 100, 198, 203, 45, 66)
SUBNETS_PER_POD = 160
LINK_OCTETS = range(252, 256)
LOOPBACK_OCTET = 251

IPV6_SHARES = {"site": 0.45, "rack": 0.15, "subnet": 0.30, "aggregate": 0.07, "odd": 0.02, "short": 0.01}
IPV6_AGGREGATES = {32: 1, 36: 1, 40: 2, 44: 2, 46: 1}
IPV6_ODD = (52, 60, 62, 63)
HOST_SHARE = 0.30
SITES_PER_BLOCK = 96

# The long-prefix share of the IPv6 routes below /128, in parts taken from racks and subnets
LONG_SHARE = 0.11
LONG_PARTS = {"link": 6, "shared": 3, "long": 2}
LONG_TAKEN = {"rack": 3, "subnet": 8}
LINK_SITE = 0xFFF0
SHARED_SITE = 0xFFF1
SHARED_LINKS = 64
SHARED_126 = 0.3
LONG_LENGTHS = {80: 1, 96: 1}
LONG_SAME_SUBNET = 0.3


def prefix(address, width, length):
    return address >> (width - length) << (width - length) if length else 0


def quotas(count, shares):
    """Whole counts per class that add up to count, at least one per class"""
    result = {name: max(1, int(count * share)) for name, share in shares.items()}
    result[max(shares, key=shares.get)] += count - sum(result.values())
    return result


def weighted(rng, table):
    return rng.choices(list(table), list(table.values()))[0]


def ipv4_routes(rng, count):
    """IPv4 prefixes of one VRF as {(prefix, length)}"""
    share = quotas(count, IPV4_SHARES)
    routes = set()

    def add(address, length):
        routes.add((prefix(address, 32, length), length))

    # Place /24 subnets in runs inside /16 pods
    pods = []
    while len(pods) < max(1, share["subnet"] // SUBNETS_PER_POD + 1):
        base = rng.choice(IPV4_POOLS) << 24 | rng.randrange(256) << 16
        if base not in pods:
            pods.append(base)
    subnets = []
    used = set()
    while len(subnets) < share["subnet"]:
        pod = rng.choice(pods)
        start = rng.randrange(LOOPBACK_OCTET)
        for octet in range(start, min(LOOPBACK_OCTET, start + rng.randint(4, 24))):
            if (pod, octet) not in used and len(subnets) < share["subnet"]:
                used.add((pod, octet))
                subnets.append(pod | octet << 8)
    for address in subnets:
        routes.add((address, 24))

    # Add aggregates that cover placed subnets
    target = len(routes) + share["aggregate"]
    while len(routes) < target:
        add(rng.choice(subnets), weighted(rng, IPV4_AGGREGATES))

    # Carve smaller subnets, mostly out of unplaced /24s of the pods
    target = len(routes) + share["small"]
    while len(routes) < target:
        pod = rng.choice(pods)
        base = rng.choice(subnets) if rng.random() < 0.3 else pod | rng.randrange(LOOPBACK_OCTET) << 8
        add(base | rng.randrange(256), weighted(rng, IPV4_SMALL))

    # Number point-to-point links in order from the link block of each pod
    target = len(routes) + share["link"]
    links = 0
    while len(routes) < target:
        pod = pods[links % len(pods)]
        position = links // len(pods)
        octet = LINK_OCTETS[position // 128 % len(LINK_OCTETS)]
        length = 31 if rng.random() < 0.7 else 30
        add(pod | octet << 8 | (position % 128) * 2, length)
        links += 1

    # Add loopbacks in order, and host routes scattered over the subnets
    target = len(routes) + share["host"]
    loopbacks = 0
    while len(routes) < target:
        if rng.random() < 0.4:
            pod = pods[loopbacks % len(pods)]
            add(pod | LOOPBACK_OCTET << 8 | loopbacks // len(pods) % 256, 32)
            loopbacks += 1
        else:
            add(rng.choice(subnets) | rng.randrange(256), 32)

    # Add the default route and a few summaries
    target = len(routes) + share["short"]
    add(0, 0)
    while len(routes) < target:
        add(rng.choice(IPV4_POOLS) << 24 | rng.getrandbits(24), rng.randint(8, 15))
    return routes


def ipv6_shares(long_share):
    """Class shares of the IPv6 routes below /128, with the long classes when long_share is not 0"""
    shares = dict(IPV6_SHARES)
    parts = sum(LONG_PARTS.values())
    if long_share:
        for name, part in LONG_TAKEN.items():
            shares[name] -= long_share * part / parts
        for name, part in LONG_PARTS.items():
            shares[name] = long_share * part / parts
    return shares


def ipv6_routes(rng, count, block, hosts, long_share=LONG_SHARE):
    """IPv6 prefixes of one VRF under its own /32 blocks as {(prefix, length)}, hosts of them /128"""
    share = quotas(count - hosts, ipv6_shares(long_share))
    routes = set()

    def add(address, length):
        before = len(routes)
        routes.add((prefix(address, 128, length), length))
        return len(routes) > before

    # Number sites in runs inside each /32
    blocks = [block + index for index in range(max(1, share["site"] // SITES_PER_BLOCK + 1))]
    sites = []
    while len(sites) < share["site"]:
        base = rng.choice(blocks) << 96
        start = rng.randrange(0x1000)
        for number in range(start, start + rng.randint(4, 32)):
            address = base | number << 80
            if (address, 48) not in routes and len(sites) < share["site"]:
                routes.add((address, 48))
                sites.append(address)

    # Give racks a /56 and subnets a /64, mostly inside the sites
    target = len(routes) + share["rack"]
    racks = []
    while len(routes) < target:
        address = rng.choice(sites) | rng.randrange(16) << 72
        if add(address, 56):
            racks.append(address)
    target = len(routes) + share["subnet"]
    while len(routes) < target:
        parent = rng.choice(racks) if racks and rng.random() < 0.6 else rng.choice(sites)
        add(parent | rng.randrange(256) << 64, 64)

    # Give virtual machines host routes inside the subnets
    subnets = sorted(address for address, length in routes if length == 64)
    target = len(routes) + hosts
    while len(routes) < target:
        add(rng.choice(subnets) | rng.getrandbits(64), 128)

    # Add aggregates over the sites, odd lengths, the default and short summaries
    target = len(routes) + share["aggregate"]
    while len(routes) < target:
        add(rng.choice(sites), weighted(rng, IPV6_AGGREGATES))
    target = len(routes) + share["odd"]
    while len(routes) < target:
        add(rng.choice(sites) | rng.getrandbits(16) << 64, rng.choice(IPV6_ODD))
    target = len(routes) + share["short"]
    add(0, 0)
    while len(routes) < target:
        add(rng.choice(blocks) << 96 ^ rng.getrandbits(32) << 96, rng.randint(3, 31))
    if long_share:
        long_routes(rng, routes, share, blocks[0] << 96, subnets)
    return routes


def long_routes(rng, routes, share, block, subnets):
    """Add the link, shared-link and /80 and /96 classes to one VRF's IPv6 routes"""

    def add(address, length):
        before = len(routes)
        routes.add((prefix(address, 128, length), length))
        return len(routes) > before

    # Number links in order, one /127 from each /64 of the link site
    for number in range(share["link"]):
        add(block | LINK_SITE << 80 | number << 64, 127)

    # Number /127 and /126 links in order from shared /64s, a /126 on a boundary of four
    offset = 0
    for number in range(share["shared"]):
        subnet = block | SHARED_SITE << 80 | number // SHARED_LINKS << 64
        if number % SHARED_LINKS == 0:
            offset = 0
        length = 126 if rng.random() < SHARED_126 else 127
        if length == 126:
            offset += offset % 4
        add(subnet | offset, length)
        offset += 1 << (128 - length)

    # Carve /80 and /96 prefixes out of the subnets, some of them next to another one
    parents = []
    target = len(routes) + share["long"]
    while len(routes) < target:
        parent = rng.choice(parents) if parents and rng.random() < LONG_SAME_SUBNET else rng.choice(subnets)
        length = weighted(rng, LONG_LENGTHS)
        if add(parent | rng.getrandbits(length - 64) << (128 - length), length):
            parents.append(parent)


def vrf_shares(vrfs):
    """Route shares of the VRFs that hold routes"""
    if vrfs <= len(VRF_SHARES):
        return VRF_SHARES[:vrfs]
    tenant = TENANT_SHARE / (vrfs - len(VRF_SHARES))
    return tuple(share * (1 - TENANT_SHARE) for share in VRF_SHARES) + (tenant,) * (vrfs - len(VRF_SHARES))


def split(count, vrfs):
    shares = vrf_shares(vrfs)
    counts = [int(count * share / sum(shares)) for share in shares]
    counts[0] += count - sum(counts)
    return counts


def generate(
    vrf_count,
    ipv4_count=IPV4_COUNT,
    ipv6_count=IPV6_COUNT,
    seed=SEED,
    host_share=HOST_SHARE,
    spread=False,
    groups=GROUPS,
    long_share=LONG_SHARE,
):
    """Routes as (vrf, family, prefix, length, index, kind), shuffled as a control plane would send them.

    The routes go to the first four VRFs, or to every VRF of the build when spread is set, as in the
    full-size mix. Routes of kind 1 point at one of groups. A host share of 0 gives the mix without /128 routes that the trie-only capacity
    runs used, and a long share of 0 the mix without IPv6 prefixes of 65 to 127 bits of release 1.0."""
    rng = random.Random(seed)
    vrfs = vrf_count if spread else min(vrf_count, len(VRF_SHARES))
    entries = []
    for vrf, count in enumerate(split(ipv4_count, vrfs)):
        entries += [(vrf, IPV4, address, length) for address, length in sorted(ipv4_routes(rng, count))]
    for vrf, count in enumerate(split(ipv6_count, vrfs)):
        block = 0x2001_0DB8 + 0x100 * vrf if vrf % 2 == 0 else 0xFD00_0000 | rng.getrandbits(20) << 4
        prefixes = sorted(ipv6_routes(rng, count, block, int(count * host_share), long_share))
        entries += [(vrf, IPV6, address, length) for address, length in prefixes]
    rng.shuffle(entries)
    routes = []
    for vrf, family, address, length in entries:
        if rng.random() < GROUP_SHARE:
            routes.append((vrf, family, address, length, rng.choice(groups), 1))
        else:
            routes.append((vrf, family, address, length, rng.choice(HOPS), 0))
    return routes


def summary(routes):
    lines = []
    for family, name in ((IPV4, "IPv4"), (IPV6, "IPv6")):
        lengths = Counter(route[3] for route in routes if route[1] == family)
        vrfs = Counter(route[0] for route in routes if route[1] == family)
        total = sum(lengths.values())
        histogram = " ".join(f"/{length}:{count}" for length, count in sorted(lengths.items()))
        lines.append(f"{name}: {total} prefixes, by VRF {dict(sorted(vrfs.items()))}")
        lines.append(f"  {histogram}")
    return lines


def full_size(vrf_count=256, group_count=4096):
    """The mix at the counts of the default build, over every VRF and ECMP group"""
    return generate(vrf_count, FULL_IPV4_COUNT, FULL_IPV6_COUNT, spread=True, groups=range(group_count))


if __name__ == "__main__":
    if sys.argv[1:2] == ["full"]:
        print("\n".join(summary(full_size())))
    else:
        vrf_count = int(sys.argv[1]) if len(sys.argv) > 1 else 16
        print("\n".join(summary(generate(vrf_count))))
