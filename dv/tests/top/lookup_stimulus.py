"""Route sets and requests for the top-level lookup tests"""

import random
from dataclasses import dataclass, field

import apl_model as model
from apl_model import IPV4, IPV6, KIND_GROUP, KIND_NEXT_HOP, EcmpGroup, NextHop, Request

# Chains hold one prefix of every length on one address
CHAIN_IPV4 = 0x0A1B2C3D
CHAIN_IPV6 = 0x20010DB8_13579BDF_2468ACE0_11223344
CHAIN_IPV4_HOP = 1
CHAIN_IPV6_HOP = 40

# Next hops with special entries
HOP_DROP = 230
HOP_TRAP = 231
HOP_INVALID = 232
HOP_UNWRITTEN = 240
SPARSE_HOPS = range(110, 170)
MEMBER_HOPS = range(180, 222)

# Routes to the special entries and to the groups, all in VRF 0
SPECIAL_BASE = 0xC6120000
GROUP_BASE = 0xAC100000
GROUP_IPV6 = 0x20010DB8_00EC0000_00000000_00000000


def hop_data(index):
    return 0xC0DE0000 | index


@dataclass
class RouteSet:
    """Routes, next hops and groups of one test, written once to the device and to the model"""

    routes: dict = field(default_factory=dict)
    next_hops: dict = field(default_factory=dict)
    groups: dict = field(default_factory=dict)
    descriptors: dict = field(default_factory=dict)
    special_routes: list = field(default_factory=list)
    group_routes: list = field(default_factory=list)

    def add(self, vrf, family, address, length, kind, index):
        host_bits = model.ADDRESS_BITS[family] - length
        prefix = (address >> host_bits) << host_bits
        self.routes.setdefault((vrf, family), {})[(prefix, length)] = (kind, index)

    def prefixes(self):
        for (vrf, family), routes in self.routes.items():
            for prefix, length in routes:
                yield vrf, family, prefix, length

    def valid_group(self, index):
        """Group whose descriptor is valid with members"""
        valid, members = self.descriptors.get(index, (True, None))
        return index in self.groups and valid and members != 0

    def tables(self, tables):
        """Model tables holding this set"""
        for (vrf, family), routes in self.routes.items():
            for (prefix, length), route in routes.items():
                tables = tables.with_route(vrf, family, prefix, length, route)
        for index, entry in self.next_hops.items():
            tables = tables.with_next_hop(index, entry)
        for index, group in self.groups.items():
            if self.valid_group(index):
                tables = tables.with_group(index, group)
        return tables

    def write(self, loader):
        """Device tables holding this set"""
        loader.load_routes(self.routes)
        loader.clear_side_tables()
        for index, entry in self.next_hops.items():
            loader.write_next_hop(index, entry)
        for index, group in self.groups.items():
            valid, members = self.descriptors.get(index, (True, None))
            loader.write_group(index, group, valid=valid, members=members)


def random_prefixes(rng, family, count, top):
    """Prefixes clustered around a few anchors so that they share nodes"""
    width = model.ADDRESS_BITS[family]
    anchors = [rng.getrandbits(width) for _ in range(3)]
    prefixes = set()
    while len(prefixes) < count:
        length = rng.randint(4, top)
        address = rng.choice(anchors)
        for _ in range(rng.randint(0, 2)):
            address ^= 1 << (width - rng.randint(max(1, length - 6), length))
        prefixes.add((model.prefix_bits(address, family, length) << (width - length), length))
    return sorted(prefixes)


def forward(index):
    return NextHop(1, model.ACTION_FORWARD, hop_data(index))


def build_route_set(build, rng, sparse=24):
    """Chains, sparse routes, next-hop outcomes and ECMP groups for one build"""
    routes = RouteSet()

    # Add chains of every length in VRF 0
    chains = ((IPV4, CHAIN_IPV4, CHAIN_IPV4_HOP, 32), (IPV6, CHAIN_IPV6, CHAIN_IPV6_HOP, 64))
    for family, address, first_hop, top in chains:
        for length in range(top + 1):
            routes.add(0, family, address, length, KIND_NEXT_HOP, first_hop + length)
            routes.next_hops[first_hop + length] = forward(first_hop + length)

    # Add sparse routes in VRF 1, with no default route
    hops = iter(SPARSE_HOPS)
    for family, top, count in ((IPV4, 32, sparse), (IPV6, 64, sparse // 2)):
        for prefix, length in random_prefixes(rng, family, count, top):
            index = next(hops, None)
            if index is None:
                hops = iter(SPARSE_HOPS)
                index = next(hops)
            routes.add(1, family, prefix, length, KIND_NEXT_HOP, index)
    for index in SPARSE_HOPS:
        routes.next_hops[index] = NextHop(1, rng.choice((0, 0, 0, 1, 2)), hop_data(index))

    # Point /24 routes at drop, trap, invalid, unwritten and out-of-range entries
    routes.next_hops[HOP_DROP] = NextHop(1, model.ACTION_DROP, hop_data(HOP_DROP))
    routes.next_hops[HOP_TRAP] = NextHop(1, model.ACTION_TRAP, hop_data(HOP_TRAP))
    routes.next_hops[HOP_INVALID] = NextHop(0, model.ACTION_FORWARD, hop_data(HOP_INVALID))
    specials = [HOP_DROP, HOP_TRAP, HOP_INVALID, HOP_UNWRITTEN]
    if build.next_hop_depth < 0xFFF0:
        specials.append(build.next_hop_depth + 3)
    for position, index in enumerate(specials):
        address = SPECIAL_BASE + (position << 8)
        routes.add(0, IPV4, address, 24, KIND_NEXT_HOP, index)
        routes.special_routes.append((address, index))

    # Build groups: plain, changed by members, invalid, empty, with an invalid member, wide
    members = list(MEMBER_HOPS)
    for index in members:
        routes.next_hops[index] = forward(index)
    changed = EcmpGroup.create(64, members[3:9]).add(members[9]).remove(members[4])
    routes.groups[0] = EcmpGroup.create(64, members[0:3])
    routes.groups[1] = changed.swap(members[6], members[10])
    routes.groups[2] = EcmpGroup.create(64, members[11:13])
    routes.descriptors[2] = (False, None)
    routes.groups[3] = EcmpGroup.create(64, members[13:15])
    routes.descriptors[3] = (True, 0)
    routes.groups[4] = EcmpGroup.create(64, [members[15], HOP_INVALID, members[16]])
    targets = [0, 1, 2, 3, 4, build.ecmp_groups, build.ecmp_groups + 7]
    if build.ecmp_max_buckets == 256:
        routes.groups[5] = EcmpGroup.create(256, members[17:22]).add(members[22]).remove(members[18])
        routes.groups[6] = EcmpGroup.create(256, members[23:40])
        targets += [5, 6]

    # Route one /24 to every group and group index
    for position, index in enumerate(targets):
        address = GROUP_BASE + (position << 8)
        routes.add(0, IPV4, address, 24, KIND_GROUP, index)
        routes.group_routes.append((address, index))
    routes.add(0, IPV6, GROUP_IPV6, 48, KIND_GROUP, 1)
    return routes


def route_address(rng, family, prefix, length):
    """An address inside a prefix, with random host bits"""
    width = model.ADDRESS_BITS[family]
    return prefix | (rng.getrandbits(width - length) if length < width else 0)


def request(rng, vrf, family, address, flow_hash=None):
    """A request with random non-route fields, garbage in the ignored bits"""
    dst = address
    if family == IPV4:
        dst |= rng.getrandbits(96) << 32
    return Request(
        vrf=vrf,
        family=family,
        src_addr=rng.getrandbits(128),
        dst_addr=dst,
        src_port=rng.getrandbits(16),
        dst_port=rng.getrandbits(16),
        protocol=rng.getrandbits(8),
        dscp=rng.getrandbits(6),
        tcp_flags=rng.getrandbits(6),
        ingress_port=rng.getrandbits(1),
        flow_hash=rng.getrandbits(16) if flow_hash is None else flow_hash,
        reserved=rng.getrandbits(384) & model.REQUEST_RESERVED,
    )


class TrafficMix:
    """Random requests, mostly on configured prefixes, some misses and bad VRFs"""

    def __init__(self, build, routes, seed, bad_vrf=0.04):
        self.build = build
        self.rng = random.Random(seed)
        self.prefixes = list(routes.prefixes())
        self.bad_vrf = bad_vrf

    def __call__(self):
        rng = self.rng
        draw = rng.random()
        if draw < self.bad_vrf:
            vrf = rng.choice([self.build.vrf_count, rng.randrange(self.build.vrf_count, 1024), 1023])
            family = rng.getrandbits(1)
            return request(rng, vrf, family, rng.getrandbits(model.ADDRESS_BITS[family]))
        if draw < 0.8:
            vrf, family, prefix, length = rng.choice(self.prefixes)
            return request(rng, vrf, family, route_address(rng, family, prefix, length))
        vrf = rng.randrange(min(2, self.build.vrf_count))
        family = rng.getrandbits(1)
        return request(rng, vrf, family, rng.getrandbits(model.ADDRESS_BITS[family]))
