"""Rules, commands and lookups for the ACL tests"""

import random
from dataclasses import replace

import acl_model
import acl_rule_set
import cuckoo_chain
import acl_placement as placement
import apl_model as model
import route_commands as commands
import route_stimulus
from apl_model import IPV4, AclAction
from lookup_stimulus import request

KEY_FIELDS = {name: (low, width) for name, low, width in model.ACL_KEY_LAYOUT}
ACL_USE_REGISTERS = {"ACL_RULES_USED": 0x0E4, "ACL_OVERFLOW_USED": 0x0E8}

ACL_OP_NAMES = {
    model.OP_RULE_INSERT: "rule insert",
    model.OP_RULE_DELETE: "rule delete",
    model.OP_GROUP_PATTERN: "group pattern",
    model.OP_RANGE_WRITE: "range write",
    model.OP_RANGE_SWAP: "range swap",
    model.OP_AUDIT_READ: "audit read",
    model.OP_AUDIT_WRITE: "audit write",
    model.OP_AUDIT_REPAIR: "audit repair",
}
ACTION_TEXT = ("permit", "deny", "redirect", "trap")


def field_mask(name, width=None):
    """Mask of the low width bits of one key field"""
    low, full = KEY_FIELDS[name]
    return model.mask(full if width is None else width) << low


def field_value(name, value):
    low, width = KEY_FIELDS[name]
    return (value & model.mask(width)) << low


# Group patterns of the tests
PATTERN_HOST = field_mask("family") | field_mask("dst_addr", 32)
PATTERN_SERVICE = field_mask("protocol") | field_mask("dst_labels")
PATTERN_PROTOCOL = field_mask("protocol")
PATTERN_UNUSED = field_mask("dscp")


# Commands
def rule_insert(rule_id, priority, value, mask, action):
    fields = {"rule_id": rule_id, "priority": priority, "value": value, "mask": mask, "action": action}
    return model.Command(model.OP_RULE_INSERT, fields)


def rule_delete(rule_id):
    return model.Command(model.OP_RULE_DELETE, {"rule_id": rule_id})


def group_pattern(group, pattern):
    return model.Command(model.OP_GROUP_PATTERN, {"group": group, "pattern": pattern})


def range_write(field, entry, boundary, labels, valid=1):
    fields = {"field": field, "entry": entry, "valid": valid, "boundary": boundary, "labels": labels}
    return model.Command(model.OP_RANGE_WRITE, fields)


def range_swap(field):
    return model.Command(model.OP_RANGE_SWAP, {"field": field})


def audit(opcode, table, address, lane=0, data=0, zero_lanes=False):
    fields = {"table": table, "address": address, "lane": lane, "data": data}
    return model.Command(opcode, fields, flags=acl_model.FLAG_ZERO_LANES if zero_lanes else 0)


def action_text(action):
    text = ACTION_TEXT[action.action] if action.action < 4 else f"action {action.action}"
    if action.action == model.ACL_REDIRECT:
        text += f" {action.redirect}"
    if action.policer_valid:
        text += f" policer {action.policer}"
    if action.counter_valid:
        text += f" counter {action.counter}"
    return text


def describe(command):
    """One command as a reader would write it, ACL commands included"""
    fields = command.fields
    name = ACL_OP_NAMES.get(command.opcode)
    if name is None:
        return route_describe(command)
    if command.opcode == model.OP_RULE_INSERT:
        return (
            f"{name} {fields['rule_id']} priority {fields['priority']} {action_text(fields['action'])} "
            f"value {fields['value']:#x} mask {fields['mask']:#x}"
        )
    if command.opcode == model.OP_RULE_DELETE:
        return f"{name} {fields['rule_id']}"
    if command.opcode == model.OP_GROUP_PATTERN:
        return f"{name} {fields['group']} {fields['pattern']:#x}"
    if command.opcode == model.OP_RANGE_WRITE:
        return (
            f"{name} field {fields['field']} entry {fields['entry']} valid {fields['valid']} "
            f"boundary {fields['boundary']} labels {fields['labels']:#06x}"
        )
    if command.opcode == model.OP_RANGE_SWAP:
        return f"{name} field {fields['field']}"
    zero = " ZERO_LANES" if command.flags & acl_model.FLAG_ZERO_LANES else ""
    return f"{name} table {fields['table']} address {fields['address']} lane {fields['lane']}{zero}"


# The command runner names failing commands through this module function, so extend it here
route_describe = commands.describe
commands.describe = describe
for opcode, text in ACL_OP_NAMES.items():
    commands.OP_NAMES.setdefault(opcode, text)


class AclRunner(commands.CommandRunner):
    """Command runner that also checks audit read data against the model"""

    def __init__(self, test, window=8):
        super().__init__(test, window)
        self.audit_reads = []

    def _complete(self, completion, response, counted):
        ticket = self.open[0] if self.open else None
        if ticket is not None and ticket.command.opcode == model.OP_AUDIT_READ:
            ticket.data, ticket.ecc = completion.data, completion.ecc
            self._check_audit(ticket, completion)
            completion = replace(completion, data=0, ecc=0)
        super()._complete(completion, response, counted)

    def _check_audit(self, ticket, completion):
        fields = ticket.command.fields
        build = self.model.build
        if acl_model.table_geometry(build, fields["table"]) is None or completion.status:
            return
        data, care, ecc = acl_model.audit_expected(
            build, self.model.tables(), fields["table"], fields["address"], fields["lane"]
        )
        seen = completion.data
        if (seen ^ data) & care or completion.ecc != ecc or seen >> care.bit_length():
            self.fail(
                f"{describe(ticket.command)} (seq {ticket.seq})",
                f"data {data:#x} under mask {care:#x}, ecc {ecc}",
                f"data {seen:#x}, ecc {completion.ecc}",
            )
        self.audit_reads.append(ticket)


# Flows and rules
def flow(rng, vrf, dst, protocol=None, dst_port=None):
    """An IPv4 request with random fields and a chosen destination"""
    result = request(rng, vrf, IPV4, dst)
    if protocol is not None:
        result.protocol = protocol
    if dst_port is not None:
        result.dst_port = dst_port
    return result


def random_action(rng, build, redirects):
    kind = rng.choices(range(4), (4, 3, 2, 1))[0]
    return AclAction(
        action=kind,
        redirect=rng.choice(redirects) if kind == model.ACL_REDIRECT else 0,
        policer=rng.randrange(model.POLICERS),
        policer_valid=rng.getrandbits(1),
        counter=rng.randrange(model.COUNTERS),
        counter_valid=rng.getrandbits(1),
    )


class RuleSet:
    """Rules made from flows, so that lookups can be aimed at them"""

    def __init__(self, rng, build, redirects, vrfs=(0, 1), networks=(0x0A000000, 0xC0A80000, 0x64400000)):
        self.rng = rng
        self.build = build
        self.redirects = list(redirects)
        self.vrfs = vrfs
        self.networks = networks
        self.flows = {}
        self.masks = {}

    def host_rule(self, rule_id, priority=None):
        """A rule on one destination host, eligible for the host pattern"""
        rng = self.rng
        dst = rng.choice(self.networks) | rng.getrandbits(16)
        target = flow(rng, rng.choice(self.vrfs), dst)
        mask = PATTERN_HOST | (field_mask("vrf") if rng.random() < 0.5 else 0)
        if rng.random() < 0.3:
            mask |= field_mask("src_addr", 32)
        return self._rule(rule_id, target, mask, priority)

    def service_rule(self, rule_id, labels, priority=None):
        """A rule on protocol and destination port labels, eligible for the service pattern"""
        rng = self.rng
        target = flow(rng, rng.choice(self.vrfs), rng.choice(self.networks) | rng.getrandbits(16))
        target.protocol = rng.choice((6, 17))
        port, label_mask = rng.choice(labels)
        target.dst_port = port
        value_extra = field_value("dst_labels", label_mask)
        mask = PATTERN_SERVICE
        return self._rule(rule_id, target, mask, priority, value_extra)

    def wide_rule(self, rule_id, priority=None):
        """A rule on DSCP or TCP flags only, which fits no group"""
        rng = self.rng
        target = flow(rng, rng.choice(self.vrfs), rng.choice(self.networks) | rng.getrandbits(16))
        mask = field_mask("dscp") if rng.random() < 0.5 else field_mask("tcp_flags", 2)
        return self._rule(rule_id, target, mask, priority)

    def _rule(self, rule_id, target, mask, priority, extra=0):
        rng = self.rng
        key = flow_key(target) | extra
        priority = rng.randrange(16) if priority is None else priority
        action = random_action(rng, self.build, self.redirects)
        self.flows[rule_id] = target
        self.masks[rule_id] = mask
        value = key & mask | rng.getrandbits(320) & ~mask & model.mask(320)
        return rule_insert(rule_id, priority, value, mask, action)

    def aimed(self, rule_id):
        """A request that the rule matches, with new random fields outside the mask"""
        rng = self.rng
        copy = replace(self.flows[rule_id], src_port=rng.getrandbits(16), flow_hash=rng.getrandbits(16))
        if not self.masks.get(rule_id, ~0) & field_mask("vrf") and rng.random() < 0.05:
            copy.vrf = rng.randrange(self.build.vrf_count, 1024)
        return copy


def flow_key(target):
    """ACL key of a request without its range labels"""
    values = {
        "family": target.family,
        "vrf": target.vrf,
        "src_addr": target.src_addr & model.mask(model.ADDRESS_BITS[target.family]),
        "dst_addr": target.dst_addr & model.mask(model.ADDRESS_BITS[target.family]),
        "protocol": target.protocol,
        "dscp": target.dscp,
        "tcp_flags": target.tcp_flags,
        "ingress_port": target.ingress_port,
    }
    key = 0
    for name, value in values.items():
        key |= field_value(name, value)
    return key


class AclTraffic:
    """Lookups aimed at live rules, at hot rules and at random flows"""

    def __init__(self, rules, seed, routes=None):
        self.rules = rules
        self.rng = random.Random(seed)
        self.live = []
        self.hot = []
        self.hot_share = 0.6
        self.routes = routes

    def __call__(self):
        rng = self.rng
        draw = rng.random()
        if self.hot and draw < self.hot_share:
            return self.rules.aimed(rng.choice(self.hot))
        if self.live and draw < max(0.85, self.hot_share + 0.03):
            return self.rules.aimed(rng.choice(self.live))
        if self.routes is not None:
            return self.routes()
        network = rng.choice(self.rules.networks)
        return flow(rng, rng.choice(self.rules.vrfs), network | rng.getrandbits(16))


# Placement searches
def chain_setup(seed, build, pattern, moves, limit):
    """Host rules, in insert order, whose last insert needs a chain of exactly this many moves.

    Only group 0 is eligible (the other groups get PATTERN_UNUSED). Returns the rule commands and
    the planned writes of the last insert, or None when no seed up to limit gives such a chain."""
    patterns = (pattern,) + (PATTERN_UNUSED,) * (build.acl_groups - 1)
    for attempt in range(limit):
        rng = random.Random(seed + attempt)
        work = placement.Placement(patterns, placement.BUCKETS[build.name], build.acl_overflow)
        protocols = rng.sample(range(256), 4)
        rules = []
        for rule_id in range(build.acl_rules):
            value = field_value("family", 0) | field_value("dst_addr", 0x0A000000 | rng.getrandbits(20))
            value |= field_value("protocol", rng.choice(protocols))
            mask = pattern | field_mask("dst_addr", 32) | field_mask("family")
            item = placement.Slot(rule_id, rng.randrange(8), value & mask, mask)
            writes = work.place(item)
            if writes is None:
                break
            rules.append(item)
            if moves in work.chain_ends and len(writes) == moves + 1:
                return rules, writes
            work.apply(writes)
    return None


def bound_setup(seed, build, pattern, limit):
    """Rules whose last insert fails, with one of its chains stopped by the bound of 8 moves"""
    patterns = (pattern,) + (PATTERN_UNUSED,) * (build.acl_groups - 1)
    for attempt in range(limit):
        rng = random.Random(seed + attempt)
        work = placement.Placement(patterns, placement.BUCKETS[build.name], build.acl_overflow)
        protocols = rng.sample(range(256), 4)
        rules = []
        for rule_id in range(build.acl_rules):
            value = field_value("dst_addr", 0x0A000000 | rng.getrandbits(20))
            value |= field_value("protocol", rng.choice(protocols))
            mask = pattern | field_mask("dst_addr", 32) | field_mask("family")
            item = placement.Slot(rule_id, rng.randrange(8), value & mask, mask)
            writes = work.place(item)
            rules.append(item)
            if writes is None:
                if "bound" in work.chain_ends:
                    return rules
                break
            work.apply(writes)
    return None


def chain_layout(build, pattern, assign, order, base):
    """Placement model and host rules of a cuckoo chain layout, all but the last placed in order.

    Only group 0 is eligible, and its pattern must select the protocol, whose value alone places a
    rule, so the rules share one protocol per home pair and differ in their destination host.
    Returns None when the placement model does not give the layout."""
    patterns = (pattern,) + (PATTERN_UNUSED,) * (build.acl_groups - 1)
    work = placement.Placement(patterns, placement.BUCKETS[build.name], build.acl_overflow)

    # Find a protocol for each home pair of the layout
    homes = {}
    for protocol in range(256):
        value = field_value("protocol", protocol)
        homes[protocol] = (work.home_of(0, 0, value), work.home_of(0, 1, value))
    assigned = assign(homes)
    if assigned is None:
        return None
    _, protocols = assigned

    # Place the rules in layout order, none of them moving another
    mask = pattern | field_mask("dst_addr", 32) | field_mask("family")
    rules = []
    for rule_id, pair in enumerate(order()):
        value = field_value("dst_addr", base + rule_id) | field_value("protocol", protocols[pair])
        rules.append(placement.Slot(rule_id, rule_id % 8, value & mask, mask))
    for item in rules[:-1]:
        writes = work.place(item)
        if writes is None or len(writes) > 1:
            return None
        work.apply(writes)
    return work, rules


def longest_chain(build, pattern):
    """Host rules, in insert order, whose last insert needs a chain of the bound's eight moves from
    its second home, with the planned writes of that insert, or None"""
    layout = chain_layout(build, pattern, cuckoo_chain.assign, cuckoo_chain.homes_in_order, 0x0A000100)
    if layout is None:
        return None
    work, rules = layout
    writes = work.place(rules[-1])
    if work.chain_ends != ["repeat", cuckoo_chain.MOVES] or len(writes) != cuckoo_chain.MOVES + 1:
        return None
    return rules, writes


def first_home_chain(build, pattern):
    """Host rules in insert order, the rule deleted before the last insert, and the planned writes
    of that insert, which needs eight moves from its first home, or None"""
    layout = chain_layout(
        build, pattern, cuckoo_chain.first_home_assign, cuckoo_chain.first_home_order, 0x0A000200
    )
    if layout is None:
        return None
    work, rules = layout

    # Delete the first rule of E, then plan the last insert
    removed = rules[cuckoo_chain.FIRST_REMOVED]
    for location in work.locate(removed.rule_id):
        work.write(location, None)
    writes = work.place(rules[-1])
    if work.chain_ends != [cuckoo_chain.MOVES] or len(writes) != cuckoo_chain.MOVES + 1:
        return None
    return rules, removed, writes


def rule_flow(rng, value):
    """A request whose key equals the rule value in every field the request carries"""
    fields = {name: value >> low & model.mask(width) for name, (low, width) in KEY_FIELDS.items()}
    target = flow(rng, fields["vrf"], fields["dst_addr"])
    target.src_addr = fields["src_addr"]
    target.protocol = fields["protocol"]
    target.dscp = fields["dscp"]
    target.tcp_flags = fields["tcp_flags"]
    labels = fields["dst_labels"]
    regions = [boundary for boundary, label in acl_rule_set.PORT_REGIONS if labels == 1 << label]
    if regions:
        target.dst_port = regions[0]
    return target


def generated_rule_insert(rule):
    """Insert of one rule of a generated set, a redirect going to a forwarding next hop"""
    rule_id, priority, value, mask, action = rule
    hops = route_stimulus.FORWARD_HOPS
    redirect = hops[rule_id % len(hops)] if action == model.ACL_REDIRECT else 0
    return rule_insert(rule_id, priority, value, mask, AclAction(action=action, redirect=redirect))


def port_region_setup():
    """Destination port regions of the generated rule sets, written and swapped in"""
    writes = []
    for entry, (boundary, label) in enumerate(acl_rule_set.PORT_REGIONS):
        writes.append(range_write(1, 2 * entry, boundary, 1 << label))
        writes.append(range_write(1, 2 * entry + 1, boundary + 1, 0))
    return writes + [range_swap(1)]


def expected_use_counts(tables, build):
    """ACL use counts of a model version, which has no rule ID pending after a fence"""
    overflow = acl_model.state_of(tables, build).overflow
    return {
        "ACL_RULES_USED": len(tables.rules),
        "ACL_OVERFLOW_USED": sum(1 for entry in overflow if entry is not None),
    }


def slot_rule_command(item, action):
    return rule_insert(item.rule_id, item.priority, item.value, item.mask, action)


def slot_request(rng, item):
    """A request that exactly this host rule matches"""
    low, width = KEY_FIELDS["dst_addr"]
    dst = item.value >> low & model.mask(32)
    target = flow(rng, 0, dst)
    target.vrf = rng.randrange(2)
    target.protocol = item.value >> KEY_FIELDS["protocol"][0] & 0xFF
    return target
