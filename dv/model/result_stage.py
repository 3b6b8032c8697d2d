"""Result stage reference model: route word, ECMP bucket, next hop and outcome precedence"""

from dataclasses import dataclass, field

# Result actions and reasons
ACTION_FORWARD, ACTION_DROP, ACTION_TRAP = 0, 1, 2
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
REASON_NAMES = [
    "next hop",
    "ECC",
    "ACL deny",
    "ACL trap",
    "bad VRF",
    "route miss",
    "group invalid",
    "next hop invalid",
]

# Route kinds and ACL actions
ROUTE_NEXT_HOP, ROUTE_GROUP = 0, 1
ACL_PERMIT, ACL_DENY, ACL_REDIRECT, ACL_TRAP = 0, 1, 2, 3

# Tables the result stage reads
TABLE_RESULT, TABLE_GROUP, TABLE_BUCKET, TABLE_NEXT_HOP = 17, 20, 21, 22

BUCKETS_PER_WORD = 8


@dataclass(frozen=True)
class Sizes:
    next_hop_depth: int
    ecmp_groups: int


@dataclass
class Group:
    bucket_base: int = 0
    members: int = 0
    wide: bool = False
    valid: bool = False


@dataclass
class NextHop:
    data: int = 0
    action: int = ACTION_FORWARD
    valid: bool = False


@dataclass
class Walk:
    tag: int = 0
    epoch: int = 0
    bad_vrf: bool = False
    flow_hash: int = 0
    route_hit: bool = False
    result_ptr: int = 0
    ecc_error: bool = False


@dataclass
class Host:
    hit: bool = False
    kind: int = ROUTE_NEXT_HOP
    index: int = 0
    ecc_error: bool = False


@dataclass
class Ext:
    """Long-prefix match: an inline route, or a pointer into the result table"""

    inline_hit: bool = False
    kind: int = ROUTE_NEXT_HOP
    index: int = 0
    trie_hit: bool = False
    result_ptr: int = 0
    ecc_error: bool = False


@dataclass
class Acl:
    hit: bool = False
    rule_id: int = 0
    action: int = ACL_PERMIT
    redirect: int = 0
    policer_valid: bool = False
    policer: int = 0
    counter_valid: bool = False
    counter: int = 0
    ecc_error: bool = False


@dataclass
class Result:
    tag: int = 0
    action: int = ACTION_FORWARD
    reason: int = REASON_NEXT_HOP
    acl_hit: bool = False
    host_hit: bool = False
    ecmp: bool = False
    next_hop: int = 0
    rule_id: int = 0
    next_hop_data: int = 0
    policer: int = 0
    policer_valid: bool = False
    counter: int = 0
    counter_valid: bool = False

    @classmethod
    def unpack(cls, bits):
        def field_of(low, width):
            return (bits >> low) & ((1 << width) - 1)

        return cls(
            tag=field_of(0, 16),
            action=field_of(16, 2),
            reason=field_of(18, 4),
            acl_hit=bool(field_of(22, 1)),
            host_hit=bool(field_of(23, 1)),
            ecmp=bool(field_of(24, 1)),
            next_hop=field_of(32, 16),
            rule_id=field_of(48, 13),
            next_hop_data=field_of(64, 32),
            policer=field_of(96, 12),
            policer_valid=bool(field_of(108, 1)),
            counter=field_of(109, 14),
            counter_valid=bool(field_of(123, 1)),
        )

    @staticmethod
    def reserved_bits(bits):
        """Reserved fields of a packed result, which must read as zero"""
        return bits & ((0x7F << 25) | (0x7 << 61) | (0xF << 124))


@dataclass
class Tables:
    """Contents of the four tables, with the words that hold a double-bit error"""

    sizes: Sizes
    routes: dict = field(default_factory=dict)
    groups: dict = field(default_factory=dict)
    pool: dict = field(default_factory=dict)
    next_hops: dict = field(default_factory=dict)
    broken: set = field(default_factory=set)

    def route(self, address):
        return self.routes.get(address, (ROUTE_NEXT_HOP, 0))

    def group(self, index):
        return self.groups.get(index, Group())

    def bucket_word(self, address):
        return self.pool.get(address, [0] * BUCKETS_PER_WORD)

    def next_hop(self, index):
        return self.next_hops.get(index, NextHop())

    def store(self, table, address, value):
        """Set one entry: (kind, index), Group, list of bucket next hops or NextHop"""
        contents = {
            TABLE_RESULT: self.routes,
            TABLE_GROUP: self.groups,
            TABLE_BUCKET: self.pool,
            TABLE_NEXT_HOP: self.next_hops,
        }
        contents[table][address] = value

    def word(self, table, address):
        """Bank word of one entry, zero where nothing was stored"""
        entry = {
            TABLE_RESULT: self.route,
            TABLE_GROUP: self.group,
            TABLE_BUCKET: self.bucket_word,
            TABLE_NEXT_HOP: self.next_hop,
        }[table](address)
        return encode(table, entry)


def route_word(kind, index):
    """Result table word {kind, index}"""
    return kind << 16 | index


def group_word(group):
    """Group descriptor word {bucket_base, members, wide, valid}"""
    return group.bucket_base << 11 | group.members << 2 | int(group.wide) << 1 | int(group.valid)


def bucket_word(next_hops):
    """Bucket pool word, lane 0 in the low 16 bits"""
    word = 0
    for lane, index in enumerate(next_hops):
        word |= index << (16 * lane)
    return word


def next_hop_word(entry):
    """Next-hop word {data, action, valid}"""
    return entry.data << 3 | entry.action << 1 | int(entry.valid)


def encode(table, value):
    """Bank word of an entry of one of the four tables"""
    if table == TABLE_RESULT:
        return route_word(*value)
    if table == TABLE_GROUP:
        return group_word(value)
    if table == TABLE_BUCKET:
        return bucket_word(value)
    return next_hop_word(value)


def resolve(walk, host, acl, tables, miss_action, miss_data, reads=None, ext=None):
    """Expected result of one lookup; appends each (table, address) it reads to reads"""
    sizes = tables.sizes
    reads = [] if reads is None else reads
    ext = ext or Ext()

    def read(table, address):
        reads.append((table, address))
        return (table, address) not in tables.broken

    ecc = walk.ecc_error or host.ecc_error or ext.ecc_error
    route = None
    route_miss = group_invalid = next_hop_invalid = False
    host_hit = ecmp = False
    next_hop = None

    # Route word from the host table, the long-prefix extension or the result table
    pointer = ext.result_ptr if ext.trie_hit else walk.result_ptr
    if walk.bad_vrf or ecc:
        pass
    elif host.hit:
        host_hit = True
        route = (host.kind, host.index)
    elif ext.inline_hit:
        route = (ext.kind, ext.index)
    elif ext.trie_hit or walk.route_hit:
        if read(TABLE_RESULT, pointer):
            route = tables.route(pointer)
        else:
            ecc = True
    else:
        route_miss = True

    # Group descriptor and bucket
    if route is not None:
        kind, index = route
        if kind == ROUTE_NEXT_HOP:
            next_hop = index
        else:
            ecmp = True
            if index >= sizes.ecmp_groups:
                group_invalid = True
            elif not read(TABLE_GROUP, index):
                ecc = True
            else:
                group = tables.group(index)
                if not group.valid or group.members == 0:
                    group_invalid = True
                else:
                    bucket = walk.flow_hash & (0xFF if group.wide else 0x3F)
                    address = group.bucket_base + bucket // BUCKETS_PER_WORD
                    if read(TABLE_BUCKET, address):
                        next_hop = tables.bucket_word(address)[bucket % BUCKETS_PER_WORD]
                    else:
                        ecc = True

    # ACL action (the default action on a miss), with a redirect replacing the route's next hop
    ecc = ecc or acl.ecc_error
    acl_clean = not acl.ecc_error
    acl_hit = acl.hit and acl_clean
    acl_final = acl_clean and acl.action in (ACL_DENY, ACL_TRAP)
    if acl_clean and acl.action == ACL_REDIRECT:
        next_hop = acl.redirect
        route_miss = group_invalid = False

    # Next-hop entry
    entry = NextHop()
    if next_hop is not None and not walk.bad_vrf:
        if next_hop >= sizes.next_hop_depth:
            next_hop_invalid = True
        elif not ecc and not acl_final:
            if read(TABLE_NEXT_HOP, next_hop):
                entry = tables.next_hop(next_hop)
                next_hop_invalid = not entry.valid
            else:
                ecc = True

    result = Result(tag=walk.tag, host_hit=host_hit, ecmp=ecmp)
    if acl_hit:
        result.acl_hit = True
        result.rule_id = acl.rule_id
    if acl_clean:
        result.policer_valid = acl.policer_valid
        result.policer = acl.policer
        result.counter_valid = acl.counter_valid
        result.counter = acl.counter

    # Precedence
    if ecc:
        result = Result(tag=walk.tag)
        result.action, result.reason = ACTION_TRAP, REASON_ECC
    elif acl.action == ACL_DENY:
        result.action, result.reason = ACTION_DROP, REASON_ACL_DENY
    elif acl.action == ACL_TRAP:
        result.action, result.reason = ACTION_TRAP, REASON_ACL_TRAP
    elif walk.bad_vrf or route_miss or group_invalid or next_hop_invalid:
        if walk.bad_vrf:
            result.reason = REASON_BAD_VRF
        elif route_miss:
            result.reason = REASON_ROUTE_MISS
        elif group_invalid:
            result.reason = REASON_GROUP_INVALID
        else:
            result.reason = REASON_NEXT_HOP_INVALID
            result.next_hop = next_hop
        result.action = miss_action
        result.next_hop_data = miss_data
    else:
        result.action, result.reason = entry.action, REASON_NEXT_HOP
        result.next_hop = next_hop
        result.next_hop_data = entry.data
    return result
