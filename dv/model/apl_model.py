"""Antipolo-LPM reference model"""

from dataclasses import dataclass, field, replace

# Families, actions and reasons
IPV4, IPV6 = 0, 1
FAMILIES = (IPV4, IPV6)
ADDRESS_BITS = {IPV4: 32, IPV6: 128}
WALK_TOP = {IPV4: 32, IPV6: 64}
MATCH_LENGTHS = {IPV4: range(32, -1, -1), IPV6: range(127, -1, -1)}
HOST_LENGTH = 128
ANCHOR_LENGTH = 64
LONG_LENGTHS = range(65, 128)

# Lookup latency without and with the anchor table and extension stages
BASE_LATENCY = 41
EXTENSION_LATENCY = 44

ACTION_FORWARD, ACTION_DROP, ACTION_TRAP = 0, 1, 2
ACTION_NAMES = ("forward", "drop", "trap", "invalid")
(
    REASON_NEXT_HOP,
    REASON_ECC,
    REASON_ACL_DENY,
    REASON_ACL_TRAP,
    REASON_BAD_VRF,
    REASON_ROUTE_MISS,
    REASON_GROUP_INVALID,
    REASON_NEXT_HOP_INVALID,
) = range(8)
REASON_NAMES = (
    "next hop",
    "ECC",
    "ACL deny",
    "ACL trap",
    "bad VRF",
    "route miss",
    "group invalid",
    "next hop invalid",
)

KIND_NEXT_HOP, KIND_GROUP = 0, 1
ACL_PERMIT, ACL_DENY, ACL_REDIRECT, ACL_TRAP = 0, 1, 2, 3

# Opcodes and statuses
OP_NOP = 0x00
OP_FENCE = 0x01
OP_ROUTE_INSERT = 0x10
OP_ROUTE_REPLACE = 0x11
OP_ROUTE_DELETE = 0x12
OP_NEXT_HOP_WRITE = 0x20
OP_GROUP_CREATE = 0x21
OP_GROUP_DELETE = 0x22
OP_MEMBER_ADD = 0x23
OP_MEMBER_REMOVE = 0x24
OP_MEMBER_SWAP = 0x25
OP_RULE_INSERT = 0x30
OP_RULE_DELETE = 0x31
OP_GROUP_PATTERN = 0x32
OP_RANGE_WRITE = 0x33
OP_RANGE_SWAP = 0x34
OP_AUDIT_READ = 0x40
OP_AUDIT_WRITE = 0x41
OP_AUDIT_REPAIR = 0x42
OPCODES = frozenset(
    (
        OP_NOP,
        OP_FENCE,
        OP_ROUTE_INSERT,
        OP_ROUTE_REPLACE,
        OP_ROUTE_DELETE,
        OP_NEXT_HOP_WRITE,
        OP_GROUP_CREATE,
        OP_GROUP_DELETE,
        OP_MEMBER_ADD,
        OP_MEMBER_REMOVE,
        OP_MEMBER_SWAP,
        OP_RULE_INSERT,
        OP_RULE_DELETE,
        OP_GROUP_PATTERN,
        OP_RANGE_WRITE,
        OP_RANGE_SWAP,
        OP_AUDIT_READ,
        OP_AUDIT_WRITE,
        OP_AUDIT_REPAIR,
    )
)

(
    STATUS_OK,
    STATUS_EXISTS,
    STATUS_NOT_FOUND,
    STATUS_UNSUPPORTED_LENGTH,
    STATUS_TABLE_FULL,
    STATUS_GROUP_NOT_EMPTY,
    STATUS_ECC_ERROR,
    STATUS_BAD_COMMAND,
    STATUS_NOT_REPAIRED,
) = range(9)

# Failures that depend on state the model does not keep (capacity)
DEVICE_DECIDES = frozenset(
    (op, STATUS_TABLE_FULL) for op in (OP_ROUTE_INSERT, OP_GROUP_CREATE, OP_MEMBER_ADD, OP_MEMBER_SWAP)
)

MAX_GROUP_MEMBERS = 48
RANGE_ENTRIES = 64
POLICERS = 4096
COUNTERS = 16384
BUCKETS_PER_POOL_WORD = 8


@dataclass(frozen=True)
class Build:
    """Build figures that the ports and results depend on"""

    name: str
    vrf_count: int
    next_hop_depth: int
    ecmp_groups: int
    ecmp_max_buckets: int
    acl_groups: int
    acl_rules: int
    acl_overflow: int
    host_buckets: int
    init_depth: int
    ext_depth: int = 0
    anchor_buckets: int = 0
    output_fifo_depth: int = 64
    command_queue: int = 32
    completion_queue: int = 64

    @property
    def lookup_latency(self):
        return EXTENSION_LATENCY if self.ext_depth else BASE_LATENCY


BUILDS = {
    "default": Build("default", 256, 65536, 4096, 256, 8, 8192, 128, 2048, 262144, 4096, 2048),
    "scale16": Build("scale16", 16, 4096, 256, 256, 8, 512, 8, 128, 16384, 256, 128),
    "small": Build("small", 2, 256, 16, 64, 2, 64, 8, 16, 1024, 64, 16),
    "min": Build("min", 1, 256, 16, 64, 2, 64, 8, 16, 768, 0, 0),
    "max": Build("max", 1024, 256, 16, 256, 8, 64, 8, 16, 524288, 64, 16),
}


def mask(width):
    return (1 << width) - 1


def bits(value, low, width):
    return (value >> low) & mask(width)


# Port layouts, as (name, lowest bit, width)
REQUEST_LAYOUT = (
    ("tag", 0, 16),
    ("vrf", 16, 10),
    ("family", 26, 1),
    ("src_addr", 32, 128),
    ("dst_addr", 160, 128),
    ("src_port", 288, 16),
    ("dst_port", 304, 16),
    ("protocol", 320, 8),
    ("dscp", 328, 6),
    ("tcp_flags", 334, 6),
    ("ingress_port", 340, 1),
    ("flow_hash", 344, 16),
)
REQUEST_RESERVED = (mask(5) << 27) | (mask(3) << 341) | (mask(24) << 360)

RESULT_LAYOUT = (
    ("tag", 0, 16),
    ("action", 16, 2),
    ("reason", 18, 4),
    ("acl_hit", 22, 1),
    ("host_hit", 23, 1),
    ("ecmp", 24, 1),
    ("next_hop", 32, 16),
    ("rule_id", 48, 13),
    ("next_hop_data", 64, 32),
    ("policer", 96, 12),
    ("policer_valid", 108, 1),
    ("counter", 109, 14),
    ("counter_valid", 123, 1),
)
RESULT_RESERVED = (mask(7) << 25) | (mask(3) << 61) | (mask(4) << 124)

ACL_KEY_LAYOUT = (
    ("family", 0, 1),
    ("vrf", 1, 10),
    ("src_addr", 11, 128),
    ("dst_addr", 139, 128),
    ("protocol", 267, 8),
    ("dscp", 275, 6),
    ("tcp_flags", 281, 6),
    ("ingress_port", 287, 1),
    ("src_labels", 288, 16),
    ("dst_labels", 304, 16),
)
ACL_KEY_BITS = 320


@dataclass
class Request:
    tag: int = 0
    vrf: int = 0
    family: int = IPV4
    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    protocol: int = 0
    dscp: int = 0
    tcp_flags: int = 0
    ingress_port: int = 0
    flow_hash: int = 0
    reserved: int = 0

    def pack(self):
        word = self.reserved & REQUEST_RESERVED
        for name, low, width in REQUEST_LAYOUT:
            word |= (getattr(self, name) & mask(width)) << low
        return word

    @classmethod
    def unpack(cls, word):
        fields = {name: bits(word, low, width) for name, low, width in REQUEST_LAYOUT}
        return cls(reserved=word & REQUEST_RESERVED, **fields)

    def route_key(self):
        """Destination address as the route key, upper IPv4 bits dropped"""
        return self.dst_addr & mask(ADDRESS_BITS[self.family])

    def describe(self):
        family = "v6" if self.family else "v4"
        width = ADDRESS_BITS[self.family] // 4
        return (
            f"tag {self.tag:#06x} vrf {self.vrf} {family} dst {self.route_key():0{width}x} "
            f"hash {self.flow_hash:#06x}"
        )


@dataclass
class Result:
    tag: int = 0
    action: int = ACTION_FORWARD
    reason: int = REASON_NEXT_HOP
    acl_hit: int = 0
    host_hit: int = 0
    ecmp: int = 0
    next_hop: int = 0
    rule_id: int = 0
    next_hop_data: int = 0
    policer: int = 0
    policer_valid: int = 0
    counter: int = 0
    counter_valid: int = 0

    def pack(self):
        word = 0
        for name, low, width in RESULT_LAYOUT:
            word |= (int(getattr(self, name)) & mask(width)) << low
        return word

    @classmethod
    def unpack(cls, word):
        return cls(**{name: bits(word, low, width) for name, low, width in RESULT_LAYOUT})

    def describe(self):
        action = ACTION_NAMES[self.action]
        reason = REASON_NAMES[self.reason] if self.reason < len(REASON_NAMES) else str(self.reason)
        text = f"{action}/{reason} nh {self.next_hop} data {self.next_hop_data:#010x}"
        flags = [name for name in ("acl_hit", "host_hit", "ecmp") if getattr(self, name)]
        if self.acl_hit:
            text += f" rule {self.rule_id}"
        if self.policer_valid:
            text += f" policer {self.policer}"
        if self.counter_valid:
            text += f" counter {self.counter}"
        return text + (f" [{' '.join(flags)}]" if flags else "")


# Hashes
def _crc(data, polynomial):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ polynomial) if crc & 0x80000000 else crc << 1
            crc &= 0xFFFFFFFF
    return crc


def crc32(data):
    return _crc(data, 0x04C11DB7)


def crc32c(data):
    return _crc(data, 0x1EDC6F41)


def host_bucket(way, vrf, address, buckets):
    """Bucket of a /128 host route in one way of the host table"""
    data = ((vrf & mask(10)) << 128 | address).to_bytes(18, "big")
    return (crc32c(data) if way else crc32(data)) & (buckets - 1)


def anchor_bucket(way, vrf, upper, buckets):
    """Bucket of the anchor entry of a /64 (address bits 127:64) in one way of the anchor table"""
    data = ((vrf & mask(10)) << 64 | (upper & mask(64))).to_bytes(10, "big")
    return (crc32c(data) if way else crc32(data)) & (buckets - 1)


def acl_bucket(table, key, pattern, buckets):
    """Bucket of a masked ACL key in one bucket table of a group"""
    data = (key & pattern).to_bytes(40, "big")
    return (crc32c(data) if table else crc32(data)) & (buckets - 1)


# Table contents
@dataclass(frozen=True)
class NextHop:
    valid: int = 0
    action: int = ACTION_FORWARD
    data: int = 0


@dataclass(frozen=True)
class AclAction:
    action: int = ACL_PERMIT
    redirect: int = 0
    policer: int = 0
    policer_valid: int = 0
    counter: int = 0
    counter_valid: int = 0


@dataclass(frozen=True)
class Rule:
    rule_id: int
    priority: int
    value: int
    mask: int
    action: AclAction

    def matches(self, key):
        return key & self.mask == self.value & self.mask


@dataclass(frozen=True)
class RangeEntry:
    valid: int = 0
    boundary: int = 0
    labels: int = 0


EMPTY_RANGE = (RangeEntry(),) * RANGE_ENTRIES


def range_labels(entries, port):
    """Labels of the highest-numbered valid entry whose boundary is at most the port"""
    for entry in reversed(entries):
        if entry.valid and entry.boundary <= port:
            return entry.labels
    return 0


@dataclass(frozen=True)
class EcmpGroup:
    """Resilient bucket map of one group: bucket b holds buckets[b]"""

    buckets: tuple

    @property
    def wide(self):
        return len(self.buckets) == 256

    def members(self):
        return sorted(set(self.buckets))

    def counts(self):
        counts = {}
        for member in self.buckets:
            counts[member] = counts.get(member, 0) + 1
        return counts

    @classmethod
    def create(cls, size, members):
        return cls(tuple(members[bucket % len(members)] for bucket in range(size)))

    def add(self, member):
        buckets = list(self.buckets)
        counts = self.counts()
        for _ in range(len(buckets) // (len(counts) + 1)):
            donor = min(counts, key=lambda index: (-counts[index], index))
            bucket = max(b for b, holder in enumerate(buckets) if holder == donor)
            buckets[bucket] = member
            counts[donor] -= 1
        return EcmpGroup(tuple(buckets))

    def remove(self, member):
        buckets = list(self.buckets)
        counts = self.counts()
        del counts[member]
        for bucket, holder in enumerate(self.buckets):
            if holder == member:
                taker = min(counts, key=lambda index: (counts[index], index))
                buckets[bucket] = taker
                counts[taker] += 1
        return EcmpGroup(tuple(buckets))

    def swap(self, old, new):
        return EcmpGroup(tuple(new if holder == old else holder for holder in self.buckets))

    def bucket_of(self, flow_hash):
        return flow_hash & (len(self.buckets) - 1)


def prefix_bits(address, family, length):
    """Top length bits of an address"""
    return address >> (ADDRESS_BITS[family] - length) if length else 0


@dataclass(frozen=True)
class Tables:
    """One version of every table a lookup can see; never changed once published"""

    routes: dict = field(default_factory=dict)
    hosts: dict = field(default_factory=dict)
    next_hops: dict = field(default_factory=dict)
    groups: dict = field(default_factory=dict)
    rules: dict = field(default_factory=dict)
    patterns: tuple = ()
    ranges: tuple = (EMPTY_RANGE, EMPTY_RANGE)
    shadows: tuple = (EMPTY_RANGE, EMPTY_RANGE)
    broken: frozenset = frozenset()
    acl: object = None

    # Routes, keyed (vrf, family) -> {length: {prefix bits: (kind, index)}}
    def route(self, vrf, family, address, length):
        if family == IPV6 and length == HOST_LENGTH:
            return self.hosts.get((vrf, address))
        return self.routes.get((vrf, family), {}).get(length, {}).get(
            prefix_bits(address, family, length)
        )

    def with_route(self, vrf, family, address, length, route):
        """Copy with one route set, or removed when route is None"""
        if family == IPV6 and length == HOST_LENGTH:
            hosts = dict(self.hosts)
            _assign(hosts, (vrf, address), route)
            return replace(self, hosts=hosts)
        per_vrf = dict(self.routes.get((vrf, family), {}))
        per_length = dict(per_vrf.get(length, {}))
        _assign(per_length, prefix_bits(address, family, length), route)
        _assign(per_vrf, length, per_length or None)
        routes = dict(self.routes)
        _assign(routes, (vrf, family), per_vrf or None)
        return replace(self, routes=routes)

    def longest_match(self, vrf, family, key):
        """(length, route) of the longest prefix below /128 that covers key, or None"""
        per_vrf = self.routes.get((vrf, family), {})
        for length in MATCH_LENGTHS[family]:
            route = per_vrf.get(length, {}).get(prefix_bits(key, family, length))
            if route is not None:
                return length, route
        return None

    def has_longer(self, vrf, family, key, length, top=None):
        """True when a prefix of length to top bits starts with key's first length bits.

        top defaults to the longest walk prefix, so that long IPv6 prefixes count only when asked for."""
        top = WALK_TOP[family] if top is None else top
        first = prefix_bits(key, family, length)
        for longer, prefixes in self.routes.get((vrf, family), {}).items():
            if length <= longer <= top:
                shift = longer - length
                if any(prefix >> shift == first for prefix in prefixes):
                    return True
        return False

    def long_prefixes(self, vrf, upper):
        """Long prefixes under one /64 as (prefix bits, length)"""
        per_vrf = self.routes.get((vrf, IPV6), {})
        found = []
        for length in LONG_LENGTHS:
            shift = length - ANCHOR_LENGTH
            found += [(bits, length) for bits in per_vrf.get(length, ()) if bits >> shift == upper]
        return found

    def next_hop(self, index):
        return self.next_hops.get(index, NextHop())

    def with_next_hop(self, index, entry):
        next_hops = dict(self.next_hops)
        _assign(next_hops, index, entry if entry.valid or entry.action or entry.data else None)
        return replace(self, next_hops=next_hops)

    def with_group(self, index, group):
        groups = dict(self.groups)
        _assign(groups, index, group)
        return replace(self, groups=groups)

    def with_rule(self, rule_id, rule):
        rules = dict(self.rules)
        _assign(rules, rule_id, rule)
        return replace(self, rules=rules)

    def with_broken(self, word, broken=True):
        return replace(self, broken=self.broken | {word} if broken else self.broken - {word})


def _assign(table, key, value):
    if value is None:
        table.pop(key, None)
    else:
        table[key] = value


@dataclass(frozen=True)
class Registers:
    """Register values outside the versions; the reset values are the defaults"""

    miss_action: int = ACTION_DROP
    miss_data: int = 0
    acl_default: AclAction = AclAction()

    @classmethod
    def from_words(cls, miss_action, miss_data, default_action, default_index):
        return cls(
            miss_action=miss_action & 3,
            miss_data=miss_data & mask(32),
            acl_default=AclAction(
                action=default_action & 3,
                policer_valid=(default_action >> 2) & 1,
                counter_valid=(default_action >> 3) & 1,
                redirect=(default_action >> 16) & mask(16),
                policer=default_index & mask(12),
                counter=(default_index >> 16) & mask(14),
            ),
        )


# Words a lookup reads, named by what they hold
def word_root(vrf, family, byte):
    return ("root", vrf, family, byte)


def word_short_a(vrf, family):
    return ("short_a", vrf, family)


def word_short_b(vrf, family, first_nibble):
    return ("short_b", vrf, family, first_nibble)


def word_node(vrf, family, stage, path):
    """Stage-s node on the first 4s + 4 bits of the walk key"""
    return ("node", vrf, family, stage, path)


def word_result(vrf, family, prefix, length):
    return ("result", vrf, family, prefix, length)


def word_host(way, bucket):
    return ("host", way, bucket)


def word_anchor(way, bucket):
    return ("anchor", way, bucket)


def word_extension(vrf, stage, path):
    """Extension stage node on the first 64 + 4(stage - 1) bits of the key"""
    return ("extension", vrf, stage, path)


def extension_stage(length):
    """Extension stage whose node holds a long prefix, 1 for the anchor's own node"""
    return (length - ANCHOR_LENGTH) // 4 + 1


def extension_depth(stage):
    """Prefix bits that name an extension stage node"""
    return ANCHOR_LENGTH + 4 * (stage - 1)


EXTENSION_STAGES = range(2, 17)


def word_group(index):
    return ("group", index)


def word_bucket(index, pool_word):
    """Eight consecutive buckets of a group share one pool word"""
    return ("bucket", index, pool_word)


def word_next_hop(index):
    return ("next_hop", index)


def word_rule(rule_id):
    return ("rule", rule_id)


LAST_STAGE = {IPV4: 6, IPV6: 14}


class Model:
    """Versioned reference model: version k is the state after the k-th completion"""

    def __init__(self, build):
        self.build = build if isinstance(build, Build) else BUILDS[build]
        self.versions = [Tables(patterns=(0,) * self.build.acl_groups)]

    # Versions
    @property
    def version(self):
        return len(self.versions) - 1

    def tables(self, version=None):
        return self.versions[self.version if version is None else version]

    def publish(self, tables):
        """Append a version, as a completed command does"""
        self.versions.append(tables)
        return self.version

    def reset(self):
        """Init sweep: every table empty, versions restart at 0"""
        self.versions = [Tables(patterns=(0,) * self.build.acl_groups)]

    # Commands
    def execute(self, command, device_status=None):
        """Apply one completed command and return the status the model expects.

        Where the status depends on capacity or rule placement, which the model does not keep,
        the device status is taken over. Broken words make ECC_ERROR acceptable too."""
        status, tables = self._apply(command, self.tables())
        follows = (command.opcode, device_status) in DEVICE_DECIDES or (
            device_status == STATUS_ECC_ERROR and self.tables().broken
        )
        if status == STATUS_OK and follows:
            status, tables = device_status, None
        self.publish(tables if status == STATUS_OK and tables is not None else self.tables())
        return status

    def _apply(self, command, tables):
        build = self.build
        op = command.opcode
        fields = command.fields
        if op not in OPCODES:
            return STATUS_BAD_COMMAND, None
        if op in (OP_NOP, OP_FENCE):
            return STATUS_OK, None
        if op in (OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE):
            return self._route_command(command, tables)
        if op == OP_NEXT_HOP_WRITE:
            if fields["index"] >= build.next_hop_depth or fields["action"] > 2:
                return STATUS_BAD_COMMAND, None
            entry = NextHop(fields["valid"] & 1, fields["action"], fields["data"])
            return STATUS_OK, tables.with_next_hop(fields["index"], entry)
        if op in (OP_GROUP_CREATE, OP_GROUP_DELETE, OP_MEMBER_ADD, OP_MEMBER_REMOVE, OP_MEMBER_SWAP):
            return self._group_command(command, tables)
        if acl_model.owns(command):
            return acl_model.command(build, command, tables)
        return self._audit_status(command), None

    def _route_command(self, command, tables):
        build = self.build
        op = command.opcode
        fields = command.fields
        vrf, family, length = fields["vrf"], fields["family"] & 1, fields["length"]
        top = 32 if family == IPV4 else 128
        if vrf >= build.vrf_count or length > top:
            return STATUS_BAD_COMMAND, None
        kind, index = fields.get("kind", 0) & 1, fields.get("index", 0)
        if op != OP_ROUTE_DELETE:
            limit = build.ecmp_groups if kind == KIND_GROUP else build.next_hop_depth
            if index >= limit:
                return STATUS_BAD_COMMAND, None
        if family == IPV6 and length in LONG_LENGTHS and not build.ext_depth:
            return STATUS_UNSUPPORTED_LENGTH, None
        address = fields["prefix"] & mask(ADDRESS_BITS[family])
        if length < ADDRESS_BITS[family]:
            address &= ~mask(ADDRESS_BITS[family] - length)
        present = tables.route(vrf, family, address, length) is not None
        if op == OP_ROUTE_INSERT and present:
            return STATUS_EXISTS, None
        if op != OP_ROUTE_INSERT and not present:
            return STATUS_NOT_FOUND, None
        route = None if op == OP_ROUTE_DELETE else (kind, index)
        return STATUS_OK, tables.with_route(vrf, family, address, length, route)

    def _group_command(self, command, tables):
        build = self.build
        op = command.opcode
        fields = command.fields
        index = fields["group"]
        if index >= build.ecmp_groups:
            return STATUS_BAD_COMMAND, None
        group = tables.groups.get(index)
        if op == OP_GROUP_CREATE:
            wide = fields["wide"] & 1
            size = 256 if wide else 64
            members = list(fields["members"])
            if (
                (wide and build.ecmp_max_buckets == 64)
                or not 1 <= len(members) <= min(MAX_GROUP_MEMBERS, size)
                or any(member >= build.next_hop_depth for member in members)
                or len(set(members)) != len(members)
            ):
                return STATUS_BAD_COMMAND, None
            if group is not None:
                return STATUS_EXISTS, None
            return STATUS_OK, tables.with_group(index, EcmpGroup.create(size, members))
        if op == OP_GROUP_DELETE:
            if group is None:
                return STATUS_NOT_FOUND, None
            return STATUS_OK, tables.with_group(index, None)
        if op == OP_MEMBER_SWAP:
            old, new = fields["old_member"], fields["new_member"]
            if max(old, new) >= build.next_hop_depth:
                return STATUS_BAD_COMMAND, None
            if group is None or old not in group.buckets:
                return STATUS_NOT_FOUND, None
            if new in group.buckets:
                return STATUS_EXISTS, None
            return STATUS_OK, tables.with_group(index, group.swap(old, new))
        member = fields["member"]
        if member >= build.next_hop_depth:
            return STATUS_BAD_COMMAND, None
        if op == OP_MEMBER_ADD:
            if group is None:
                return STATUS_NOT_FOUND, None
            if member in group.buckets:
                return STATUS_EXISTS, None
            if len(group.members()) >= len(group.buckets):
                return STATUS_TABLE_FULL, None
            return STATUS_OK, tables.with_group(index, group.add(member))
        if group is None or member not in group.buckets:
            return STATUS_NOT_FOUND, None
        if len(group.members()) == 1:
            return STATUS_BAD_COMMAND, None
        return STATUS_OK, tables.with_group(index, group.remove(member))

    @staticmethod
    def _audit_status(command):
        # Audits change no version, and their status depends on stored words the model does not keep
        return None

    # Lookups
    def acl_key(self, request, tables):
        values = {
            "family": request.family,
            "vrf": request.vrf,
            "src_addr": request.src_addr & mask(ADDRESS_BITS[request.family]),
            "dst_addr": request.dst_addr & mask(ADDRESS_BITS[request.family]),
            "protocol": request.protocol,
            "dscp": request.dscp,
            "tcp_flags": request.tcp_flags,
            "ingress_port": request.ingress_port,
            "src_labels": range_labels(tables.ranges[0], request.src_port),
            "dst_labels": range_labels(tables.ranges[1], request.dst_port),
        }
        key = 0
        for name, low, width in ACL_KEY_LAYOUT:
            key |= (values[name] & mask(width)) << low
        return key

    def acl_winner(self, request, tables):
        """Matching rule with the lowest priority, then the lowest rule ID"""
        return acl_model.winner(self.acl_key(request, tables), tables, self.build)

    def walk_reads(self, request, tables):
        """Route words the walk reads, in walk order, ending at the first uncorrectable one"""
        vrf, family = request.vrf, request.family
        key = request.route_key()
        width = ADDRESS_BITS[family]
        first = key >> (width - 4) if width >= 4 else 0
        reads = [
            word_root(vrf, family, key >> (width - 8)),
            word_short_a(vrf, family),
            word_short_b(vrf, family, first),
        ]
        if any(word in tables.broken for word in reads):
            return reads
        stage = 1
        while stage <= LAST_STAGE[family]:
            length = 4 * stage + 4
            if not tables.has_longer(vrf, family, key, length):
                break
            word = word_node(vrf, family, stage, prefix_bits(key, family, length))
            reads.append(word)
            if word in tables.broken:
                break
            stage += 1
        return reads

    def long_reads(self, request, tables):
        """Anchor and extension words an IPv6 lookup reads, ending at the first uncorrectable one.

        Only uncorrectable words change a result, so nothing is listed while no word is broken."""
        build = self.build
        if not build.ext_depth or not tables.broken:
            return []
        vrf, key = request.vrf, request.route_key()
        upper = key >> ANCHOR_LENGTH
        reads = [word_anchor(way, anchor_bucket(way, vrf, upper, build.anchor_buckets)) for way in (0, 1)]
        if any(word in tables.broken for word in reads) or len(tables.long_prefixes(vrf, upper)) < 2:
            return reads
        for stage in EXTENSION_STAGES:
            depth = extension_depth(stage)
            if not tables.has_longer(vrf, IPV6, key, depth, top=LONG_LENGTHS[-1]):
                break
            word = word_extension(vrf, stage, prefix_bits(key, IPV6, depth))
            reads.append(word)
            if word in tables.broken:
                break
        return reads

    def lookup(self, request, version=None, registers=None):
        """Expected result of one request at one version"""
        build = self.build
        tables = self.tables(version)
        registers = registers or Registers()
        vrf, family = request.vrf, request.family
        bad_vrf = vrf >= build.vrf_count
        reads = []

        # Find the route, host table first, then the longest walk match
        route = None
        host_hit = False
        if not bad_vrf:
            key = request.route_key()
            reads += self.walk_reads(request, tables)
            if family == IPV6:
                reads += [
                    word_host(way, host_bucket(way, vrf, key, build.host_buckets))
                    for way in (0, 1)
                ]
                reads += self.long_reads(request, tables)
                host_route = tables.hosts.get((vrf, key))
                if host_route is not None:
                    route, host_hit = host_route, True
            if route is None:
                match = tables.longest_match(vrf, family, key)
                if match is not None:
                    length, route = match
                    # An inline anchor holds its route, so only a walk or trie match reads the result table
                    inline = (
                        length > ANCHOR_LENGTH
                        and tables.broken
                        and len(tables.long_prefixes(vrf, key >> ANCHOR_LENGTH)) == 1
                    )
                    if not inline:
                        reads.append(word_result(vrf, family, prefix_bits(key, family, length), length))

        # Apply the winning rule or the default action
        winner = self.acl_winner(request, tables)
        reads += acl_model.bucket_reads(self.acl_key(request, tables), tables, build)
        if winner is not None:
            reads.append(word_rule(winner.rule_id))
        applied = winner.action if winner is not None else registers.acl_default
        redirect = applied.action == ACL_REDIRECT

        # Read group and bucket, which happens before the ACL action is known
        ecmp = route is not None and route[0] == KIND_GROUP
        group_invalid = False
        selected = None
        if ecmp:
            index = route[1]
            group = tables.groups.get(index) if index < build.ecmp_groups else None
            if index < build.ecmp_groups:
                reads.append(word_group(index))
            if group is None:
                group_invalid = True
            else:
                bucket = group.bucket_of(request.flow_hash)
                reads.append(word_bucket(index, bucket // BUCKETS_PER_POOL_WORD))
                selected = group.buckets[bucket]
        elif route is not None:
            selected = route[1]

        # Select the next-hop index
        if redirect:
            selected, group_invalid = applied.redirect, False
        if bad_vrf:
            selected = None
        in_range = selected is not None and selected < build.next_hop_depth
        if in_range:
            reads.append(word_next_hop(selected))
        entry = tables.next_hop(selected) if in_range else NextHop()

        result = Result(tag=request.tag)
        if any(word in tables.broken for word in reads):
            result.action, result.reason = ACTION_TRAP, REASON_ECC
            return result

        # Report the fields that every outcome but ECC carries
        result.host_hit = int(host_hit)
        result.ecmp = int(ecmp)
        if winner is not None:
            result.acl_hit, result.rule_id = 1, winner.rule_id
        result.policer, result.policer_valid = applied.policer, applied.policer_valid
        result.counter, result.counter_valid = applied.counter, applied.counter_valid

        # Pick the first outcome that applies
        miss = None
        if applied.action == ACL_DENY:
            result.action, result.reason = ACTION_DROP, REASON_ACL_DENY
        elif applied.action == ACL_TRAP:
            result.action, result.reason = ACTION_TRAP, REASON_ACL_TRAP
        elif bad_vrf:
            miss = REASON_BAD_VRF
        elif route is None and not redirect:
            miss = REASON_ROUTE_MISS
        elif group_invalid:
            miss = REASON_GROUP_INVALID
        elif not in_range or not entry.valid:
            miss = REASON_NEXT_HOP_INVALID
            result.next_hop = selected
        else:
            result.action, result.reason = entry.action, REASON_NEXT_HOP
            result.next_hop, result.next_hop_data = selected, entry.data
        if miss is not None:
            result.action, result.reason = registers.miss_action, miss
            result.next_hop_data = registers.miss_data
        return result


@dataclass
class Command:
    """One command descriptor, with the fields its opcode uses"""

    opcode: int
    fields: dict = field(default_factory=dict)
    flags: int = 0


# The ACL part imports this module, so it comes last
import acl_model  # noqa: E402
