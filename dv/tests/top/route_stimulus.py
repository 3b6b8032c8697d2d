"""Prefixes, next hops and lookup traffic for the route tests"""

import random

import apl_model as model
import route_commands as commands
from apl_model import IPV4, IPV6, KIND_GROUP, KIND_NEXT_HOP
from lookup_stimulus import request
from route_commands import delete, insert, replace

# Next hops written at the start of every route test
FORWARD_HOPS = range(1, 25)
DROP_HOP = 41
TRAP_HOP = 42
INVALID_HOP = 43
UNWRITTEN_HOP = 44
FRESH_HOPS = range(100, 200)
GROUP_MEMBERS = ((1, 2, 3), (4, 5, 6, 7, 8))
ABSENT_GROUP = 2
VRF_FIELD_VALUES = 1024

# Cluster anchors per family, so that prefixes share nodes
ANCHORS = {
    IPV4: (0x0A140000, 0xC0A81E00, 0x64400000),
    IPV6: (0x20010DB8_0A000000 << 64, 0x20010DB8_0B0C0000 << 64, 0xFD001234_56780000 << 64),
}

# Weighted length ranges of the random prefixes
LENGTHS = {
    IPV4: ((range(0, 8), 1), (range(8, 24), 4), (range(24, 25), 2), (range(25, 33), 3)),
    IPV6: ((range(0, 8), 1), (range(8, 48), 3), (range(48, 49), 1), (range(49, 65), 5)),
}
LONG_LENGTHS = ((range(127, 128), 8), (range(126, 127), 3), (range(96, 97), 3), (range(80, 81), 3), (range(65, 126), 3))

# Long prefixes share a few /64s per IPv6 anchor and VRF, or take a /64 of their own
SHARED_SUBNETS = 4
OWN_SUBNET_SHARE = 0.3


def top_bits(family, address, length):
    """Address with every bit past length cleared"""
    width = model.ADDRESS_BITS[family]
    return model.prefix_bits(address, family, length) << (width - length) if length else 0


def inside(rng, family, prefix, length):
    width = model.ADDRESS_BITS[family]
    return prefix | (rng.getrandbits(width - length) if length < width else 0)


def setup_commands():
    """Next hops of every kind and two ECMP groups"""
    result = [commands.next_hop(index) for index in FORWARD_HOPS]
    result += [
        commands.next_hop(DROP_HOP, action=model.ACTION_DROP),
        commands.next_hop(TRAP_HOP, action=model.ACTION_TRAP),
        commands.next_hop(INVALID_HOP, valid=0),
    ]
    for group, members in enumerate(GROUP_MEMBERS):
        result.append(commands.group_create(group, members))
    return result


def route_index(rng):
    """Next-hop or group index for an insert or replace, most often a forwarding hop"""
    draw = rng.random()
    if draw < 0.75:
        return rng.choice(FORWARD_HOPS), model.KIND_NEXT_HOP
    if draw < 0.85:
        return rng.choice((DROP_HOP, TRAP_HOP, INVALID_HOP, UNWRITTEN_HOP)), model.KIND_NEXT_HOP
    return rng.choice((0, 1, 0, 1, ABSENT_GROUP)), model.KIND_GROUP


def family_tree(vrf_count):
    """Nested and sibling prefixes that share stage nodes"""
    base4 = ANCHORS[IPV4][0]
    tree4 = [
        (base4, 16),
        (base4, 20),
        (base4 | 0x0400, 22),
        (base4 | 0x0500, 24),
        (base4 | 0x0600, 24),
        (base4 | 0x0700, 24),
        (base4 | 0x0580, 25),
        (base4 | 0x0581, 32),
        (base4 | 0x0582, 32),
        (base4 | 0x0583, 32),
        (base4 | 0x0500, 28),
        (base4 | 0x0510, 28),
        (base4 | 0x0640, 26),
        (base4 | 0x010000, 16),
    ]
    base6 = ANCHORS[IPV6][1]
    tree6 = [
        (base6, 40),
        (base6, 44),
        (base6, 48),
        (base6 | 1 << 76, 52),
        (base6 | 2 << 72, 56),
        (base6 | 3 << 72, 56),
        (base6 | 2 << 72 | 1 << 64, 64),
        (base6 | 2 << 72 | 2 << 64, 64),
        (base6 | 2 << 72 | 0x12 << 64, 64),
        (base6 | 2 << 72 | 3 << 68, 60),
        (base6 ^ 1 << 88, 40),
    ]
    routes = [(0, IPV4, top_bits(IPV4, prefix, length), length) for prefix, length in tree4]
    routes += [(0, IPV6, top_bits(IPV6, prefix, length), length) for prefix, length in tree6]

    # Repeat the IPv4 tree in another VRF, which no delete in VRF 0 may touch
    if vrf_count > 1:
        routes += [(1, IPV4, top_bits(IPV4, prefix, length), length) for prefix, length in tree4]
    return routes


class PrefixPool:
    """Random prefixes clustered around a few anchors per VRF and family"""

    def __init__(self, rng, vrfs, families=(IPV4, IPV6), lengths=None):
        self.rng = rng
        self.vrfs = vrfs
        self.families = families
        self.lengths = lengths or LENGTHS

    def length(self, family):
        ranges = self.lengths[family]
        choice = self.rng.choices([span for span, _ in ranges], [weight for _, weight in ranges])[0]
        return self.rng.choice(choice)

    def prefix(self, vrf=None, family=None, length=None):
        rng = self.rng
        vrf = rng.choice(self.vrfs) if vrf is None else vrf
        family = rng.choice(self.families) if family is None else family
        length = self.length(family) if length is None else length
        width = model.ADDRESS_BITS[family]
        address = rng.choice(ANCHORS[family]) ^ (vrf << (width - 12))
        for _ in range(rng.randint(0, 3)):
            if length:
                address ^= 1 << (width - rng.randint(max(1, length - 5), length))
        return vrf, family, top_bits(family, address, length), length

    def long_prefix(self, vrf=None):
        """An IPv6 prefix of 65 to 127 bits, mostly in a /64 that other long prefixes share"""
        rng = self.rng
        vrf = rng.choice(self.vrfs) if vrf is None else vrf
        choice = rng.choices([span for span, _ in LONG_LENGTHS], [weight for _, weight in LONG_LENGTHS])[0]
        length = rng.choice(choice)
        upper = (rng.choice(ANCHORS[IPV6]) ^ (vrf << 116)) >> 64
        if rng.random() < OWN_SUBNET_SHARE:
            upper ^= rng.getrandbits(16)
        else:
            upper |= rng.randrange(SHARED_SUBNETS)
        low = rng.getrandbits(8) << 56 | rng.getrandbits(12) if rng.random() < 0.5 else rng.getrandbits(64)
        return vrf, IPV6, top_bits(IPV6, upper << 64 | low, length), length


class RouteTraffic:
    """Lookups aimed at the prefixes a test works on, with misses and bad VRFs mixed in"""

    def __init__(self, build, seed, bad_vrf=0.03):
        self.build = build
        self.rng = random.Random(seed)
        self.targets = []
        self.known = set()
        self.hot = []
        self.hot_share = 0.45
        self.bad_vrf = bad_vrf
        self.families = (IPV4, IPV6)

    def aim(self, vrf, family, prefix, length):
        key = (vrf, family, prefix, length)
        if key not in self.known:
            self.known.add(key)
            self.targets.append(key)

    def heat(self, targets):
        """Send a large share of the lookups to these prefixes until the next call"""
        self.hot = list(targets)
        for target in targets:
            self.aim(*target)

    def __call__(self):
        rng = self.rng
        draw = rng.random()
        if draw < self.bad_vrf and self.build.vrf_count < VRF_FIELD_VALUES:
            vrf = rng.randrange(self.build.vrf_count, VRF_FIELD_VALUES)
            family = rng.choice(self.families)
            return request(rng, vrf, family, rng.getrandbits(model.ADDRESS_BITS[family]))
        if self.hot and draw < self.hot_share:
            vrf, family, prefix, length = rng.choice(self.hot)
            return request(rng, vrf, family, inside(rng, family, prefix, length))
        if self.targets and draw < 0.85:
            vrf, family, prefix, length = rng.choice(self.targets)
            address = inside(rng, family, prefix, length)
            if length and rng.random() < 0.15:
                address ^= 1 << (model.ADDRESS_BITS[family] - length)
            return request(rng, vrf, family, address)
        vrf = rng.randrange(self.build.vrf_count)
        family = rng.choice(self.families)
        return request(rng, vrf, family, rng.getrandbits(model.ADDRESS_BITS[family]))


class Churn:
    """Random route commands: inserts, replaces and deletes, with bad ones and long prefixes mixed in.

    A build without the extension answers the long prefixes with UNSUPPORTED_LENGTH."""

    def __init__(self, rng, build, traffic, live_target):
        self.rng = rng
        self.build = build
        self.traffic = traffic
        self.live_target = live_target
        self.pool = PrefixPool(rng, list(range(min(build.vrf_count, 8))))
        self.shadow = set()

    def __call__(self):
        rng = self.rng
        build = self.build
        live_target = self.live_target
        present = sorted(self.shadow)
        weights = {
            "insert": 30 if len(present) < live_target else 8,
            "insert_present": 5,
            "replace": 14,
            "replace_absent": 4,
            "delete": 14 if len(present) < live_target else 34,
            "delete_absent": 4,
            "bad": 9,
            "long": 4,
            "host": 2,
        }
        if not present:
            for name in ("insert_present", "replace", "delete"):
                weights[name] = 0
        kind = rng.choices(list(weights), list(weights.values()))[0]
        index, route_kind = route_index(rng)

        if kind in ("insert", "replace_absent", "delete_absent"):
            target = self.pool.prefix()
            while target in self.shadow:
                target = self.pool.prefix()
            self.traffic.aim(*target)
            if kind == "insert":
                self.shadow.add(target)
                return self.disguise(insert(*target, index, route_kind))
            if kind == "replace_absent":
                return replace(*target, index, route_kind)
            return delete(*target)
        if kind in ("insert_present", "replace", "delete"):
            target = rng.choice(present)
            if kind == "insert_present":
                return insert(*target, index, route_kind)
            if kind == "replace":
                return self.disguise(replace(*target, index, route_kind))
            self.shadow.discard(target)
            return self.disguise(delete(*target))
        if kind == "long" and build.ext_depth:
            target = self.pool.long_prefix()
            self.traffic.aim(*target)
            if target in self.shadow:
                return insert(*target, index, route_kind)
            self.shadow.add(target)
            return self.disguise(insert(*target, index, route_kind))
        if kind == "long":
            vrf = rng.randrange(build.vrf_count)
            opcode = rng.choice(commands.ROUTE_OPS)
            length = rng.randint(65, 127)
            return commands.route(opcode, vrf, IPV6, rng.getrandbits(128), length, index, route_kind)
        if kind == "host":
            vrf = rng.randrange(build.vrf_count)
            address = rng.choice(ANCHORS[IPV6]) | rng.getrandbits(64)
            self.traffic.aim(vrf, IPV6, address, 128)
            opcode = rng.choice((model.OP_ROUTE_INSERT, model.OP_ROUTE_DELETE))
            return commands.route(opcode, vrf, IPV6, address, 128, index, route_kind)
        return self.bad_command(index, route_kind)

    def bad_command(self, index, route_kind):
        """A route command that names a VRF, length or index out of range"""
        rng = self.rng
        build = self.build
        vrf, family, prefix, length = self.pool.prefix()
        opcode = rng.choice(commands.ROUTE_OPS)
        fault = rng.choice(("vrf", "length", "index", "group"))
        if fault == "vrf":
            vrf = rng.choice((build.vrf_count, build.vrf_count + 1, 0x3FF, 0xFFFF))
        elif fault == "length":
            length = rng.choice((33, 34, 64, 255)) if family == IPV4 else rng.choice((129, 200, 255))
        elif fault == "index":
            opcode = rng.choice((model.OP_ROUTE_INSERT, model.OP_ROUTE_REPLACE))
            index, route_kind = rng.choice((build.next_hop_depth, 0xFFFF)), KIND_NEXT_HOP
        else:
            opcode = rng.choice((model.OP_ROUTE_INSERT, model.OP_ROUTE_REPLACE))
            index, route_kind = rng.choice((build.ecmp_groups, 0xFFFF)), KIND_GROUP
        return commands.route(opcode, vrf, family, prefix, length, index, route_kind)

    def disguise(self, command):
        """Set bits the descriptor ignores: upper family and kind bits, prefix bits past the length"""
        rng = self.rng
        if rng.random() > 0.2:
            return command
        fields = command.fields
        width = model.ADDRESS_BITS[fields["family"] & 1]
        if fields["length"] < width:
            fields["prefix"] |= rng.getrandbits(width - fields["length"])
        fields["family"] |= rng.choice((0, 2, 0xFE))
        if "kind" in fields:
            fields["kind"] |= rng.choice((0, 2, 0xFE))
        if command.opcode == model.OP_ROUTE_DELETE:
            fields["index"], fields["kind"] = rng.getrandbits(16), rng.getrandbits(8)
        return command
