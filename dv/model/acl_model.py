"""ACL part of the reference model"""

from dataclasses import dataclass, field, replace

import acl_placement as placement
import apl_model as model
import secded
from acl_placement import Placement, Slot

# Table ids and word widths
TABLE_RULE = 23
TABLE_BUCKET_FIRST = 24
TABLE_SRC_RANGE = 40
TABLE_DST_RANGE = 41
TABLE_OVERFLOW = 42
FLOP_TABLES = (TABLE_SRC_RANGE, TABLE_DST_RANGE, TABLE_OVERFLOW)
RULE_WORD_BITS = 63
SLOT_BITS = 670
BUCKET_WORD_BITS = 4 * SLOT_BITS
RANGE_WORD_BITS = 33
FLAG_ZERO_LANES = 1

AUDIT_OPS = (model.OP_AUDIT_READ, model.OP_AUDIT_WRITE, model.OP_AUDIT_REPAIR)
RULE_OPS = (
    model.OP_RULE_INSERT,
    model.OP_RULE_DELETE,
    model.OP_GROUP_PATTERN,
    model.OP_RANGE_WRITE,
    model.OP_RANGE_SWAP,
)


@dataclass(frozen=True)
class AclState:
    """Slots, rule table and group rule counts of one version"""

    slots: dict = field(default_factory=dict)
    overflow: tuple = None
    locations: dict = field(default_factory=dict)
    actions: dict = field(default_factory=dict)
    counts: tuple = None
    injected: dict = field(default_factory=dict)


def state_of(tables, build):
    state = tables.acl
    if state is None:
        state = AclState(overflow=(None,) * build.acl_overflow, counts=(0,) * build.acl_groups)
    return state


def buckets_of(build):
    return placement.BUCKETS[build.name]


def working_copy(tables, build):
    state = state_of(tables, build)
    return Placement(tables.patterns, buckets_of(build), build.acl_overflow, state.slots, state.overflow)


def owns(command):
    """Commands the ACL part answers: rule, pattern and range commands and audits of ACL tables"""
    if command.opcode in RULE_OPS:
        return True
    return command.opcode in AUDIT_OPS and TABLE_RULE <= command.fields["table"] <= TABLE_OVERFLOW


# Words a lookup reads
def bucket_word_id(group, table, bucket):
    return ("acl_bucket", group, table, bucket)


def table_word_id(table, address):
    """Model word of a table id and address, for the ACL tables that can hold an ECC error"""
    if table == TABLE_RULE:
        return model.word_rule(address)
    group, which = divmod(table - TABLE_BUCKET_FIRST, 2)
    return bucket_word_id(group, which, address)


def bucket_reads(key, tables, build):
    """Every bucket word a lookup with this key reads, one per group and table"""
    buckets = buckets_of(build)
    return [
        bucket_word_id(group, table, placement.home(table, key & pattern, buckets))
        for group, pattern in enumerate(tables.patterns)
        for table in (0, 1)
    ]


def winner(key, tables, build):
    """Lowest priority, then lowest rule ID, among the slots the lookup reads and the overflow array"""
    state = state_of(tables, build)
    if not state.slots and not any(state.overflow):
        return None
    buckets = buckets_of(build)
    candidates = [entry for entry in state.overflow if entry is not None and entry.matches(key)]
    for group, pattern in enumerate(tables.patterns):
        for table in (0, 1):
            bucket = placement.home(table, key & pattern, buckets)
            slots = state.slots.get((group, table, bucket))
            if slots:
                candidates += [entry for entry in slots if entry is not None and entry.matches(key)]
    if not candidates:
        return None
    best = min(candidates, key=lambda entry: (entry.priority, entry.rule_id))
    action = state.actions.get(best.rule_id, model.AclAction())
    return model.Rule(best.rule_id, best.priority, best.value, best.mask, action)


# Commands
def command(build, command, tables):
    """Status and new tables of one rule, pattern, range or ACL audit command"""
    op = command.opcode
    if op == model.OP_RULE_INSERT:
        return rule_insert(build, command.fields, tables)
    if op == model.OP_RULE_DELETE:
        return rule_delete(build, command.fields, tables)
    if op == model.OP_GROUP_PATTERN:
        return group_pattern(build, command.fields, tables)
    if op in (model.OP_RANGE_WRITE, model.OP_RANGE_SWAP):
        return range_command(op, command.fields, tables)
    return audit(build, command, tables)


def rule_insert(build, fields, tables):
    action = fields["action"]
    rule_id = fields["rule_id"]
    if (
        rule_id >= build.acl_rules
        or action.action > 3
        or (action.action == model.ACL_REDIRECT and action.redirect >= build.next_hop_depth)
        or action.policer >= model.POLICERS
        or action.counter >= model.COUNTERS
    ):
        return model.STATUS_BAD_COMMAND, None

    # Take ECC_ERROR when the rule table entry or any home bucket of an eligible group is broken
    state = state_of(tables, build)
    work = working_copy(tables, build)
    value = fields["value"] & fields["mask"]
    homes = [
        bucket_word_id(group, table, work.home_of(group, table, value))
        for group in work.eligible(fields["mask"])
        for table in (0, 1)
    ]
    if model.word_rule(rule_id) in tables.broken or any(word in tables.broken for word in homes):
        return model.STATUS_ECC_ERROR, None
    if rule_id in tables.rules:
        return model.STATUS_EXISTS, None

    # Place the rule, moving others on a chain, or refuse it with nothing changed
    item = Slot(rule_id, fields["priority"], value, fields["mask"])
    writes = work.place(item)
    if writes is None:
        return model.STATUS_TABLE_FULL, None

    # Take ECC_ERROR as well when a bucket on the chain is broken, because the plan reads each one
    chain = [bucket_word_id(*location[1:4]) for location, _ in writes if location[0] == "bucket"]
    if any(word in tables.broken for word in chain):
        return model.STATUS_ECC_ERROR, None
    work.apply(writes)
    locations = dict(state.locations)
    for location, entry in writes:
        locations[entry.rule_id] = location
    counts = list(state.counts)
    if writes[-1][0][0] == "bucket":
        counts[writes[-1][0][1]] += 1
    actions = dict(state.actions)
    actions[rule_id] = action
    state = replace(
        state,
        slots=work.slots,
        overflow=tuple(work.overflow),
        locations=locations,
        actions=actions,
        counts=tuple(counts),
    )
    rule = model.Rule(rule_id, fields["priority"], value, fields["mask"], action)
    return model.STATUS_OK, replace(tables.with_rule(rule_id, rule), acl=state)


def stopped_insert(build, fields, tables, moves_written):
    """Tables after an insert whose chain stopped at an uncorrectable word after some moves.

    The moves already written stay and the older copy of the rule moved last is cleared. The rule
    itself is not placed. The tables are those before the insert, without the broken word."""
    state = state_of(tables, build)
    work = working_copy(tables, build)
    value = fields["value"] & fields["mask"]
    writes = work.place(Slot(fields["rule_id"], fields["priority"], value, fields["mask"]))
    if writes is None or moves_written < 1 or moves_written >= len(writes):
        return tables
    work.apply(writes[:moves_written])
    work.write(writes[moves_written][0], None)
    locations = dict(state.locations)
    for location, entry in writes[:moves_written]:
        locations[entry.rule_id] = location
    state = replace(state, slots=work.slots, overflow=tuple(work.overflow), locations=locations)
    return replace(tables, acl=state)


def rule_delete(build, fields, tables):
    rule_id = fields["rule_id"]
    if rule_id >= build.acl_rules:
        return model.STATUS_BAD_COMMAND, None
    state = state_of(tables, build)
    location = state.locations.get(rule_id)
    words = [model.word_rule(rule_id)]
    if location is not None and location[0] == "bucket":
        words.append(bucket_word_id(*location[1:4]))
    if any(word in tables.broken for word in words):
        return model.STATUS_ECC_ERROR, None
    if rule_id not in tables.rules:
        return model.STATUS_NOT_FOUND, None

    # Clear the slot only if it still holds the rule, after an audit write it may hold another
    work = working_copy(tables, build)
    entry = work.entry(location)
    if entry is not None and entry.rule_id == rule_id:
        work.write(location, None)
    locations = dict(state.locations)
    del locations[rule_id]
    counts = list(state.counts)
    if location[0] == "bucket":
        counts[location[1]] -= 1
    state = replace(
        state, slots=work.slots, overflow=tuple(work.overflow), locations=locations, counts=tuple(counts)
    )
    return model.STATUS_OK, replace(tables.with_rule(rule_id, None), acl=state)


def group_pattern(build, fields, tables):
    group = fields["group"]
    if group >= build.acl_groups:
        return model.STATUS_BAD_COMMAND, None
    if state_of(tables, build).counts[group]:
        return model.STATUS_GROUP_NOT_EMPTY, None
    patterns = list(tables.patterns)
    patterns[group] = fields["pattern"] & model.mask(model.ACL_KEY_BITS)
    return model.STATUS_OK, replace(tables, patterns=tuple(patterns))


def range_command(op, fields, tables):
    if fields["field"] > 1:
        return model.STATUS_BAD_COMMAND, None
    which = fields["field"]
    if op == model.OP_RANGE_WRITE:
        if fields["entry"] >= model.RANGE_ENTRIES:
            return model.STATUS_BAD_COMMAND, None
        shadow = list(tables.shadows[which])
        shadow[fields["entry"]] = model.RangeEntry(fields["valid"] & 1, fields["boundary"], fields["labels"])
        shadows = list(tables.shadows)
        shadows[which] = tuple(shadow)
        return model.STATUS_OK, replace(tables, shadows=tuple(shadows))
    ranges = list(tables.ranges)
    ranges[which] = tables.shadows[which]
    return model.STATUS_OK, replace(tables, ranges=tuple(ranges))


# Words as the banks hold them
def location_code(location):
    if location is None:
        return 0
    if location[0] == "overflow":
        return 1 << 15 | location[1]
    _, group, table, bucket, slot = location
    return group << 12 | table << 11 | bucket << 2 | slot


def location_of(code):
    if code >> 15 & 1:
        return ("overflow", code & 0x7F)
    return ("bucket", code >> 12 & 7, code >> 11 & 1, code >> 2 & 0x1FF, code & 3)


def action_code(action):
    return (
        action.action
        | action.redirect << 2
        | action.policer << 18
        | action.policer_valid << 30
        | action.counter << 31
        | action.counter_valid << 45
    )


def action_of(code):
    return model.AclAction(
        action=code & 3,
        redirect=code >> 2 & 0xFFFF,
        policer=code >> 18 & 0xFFF,
        policer_valid=code >> 30 & 1,
        counter=code >> 31 & 0x3FFF,
        counter_valid=code >> 45 & 1,
    )


def slot_code(entry):
    if entry is None:
        return 0
    return entry.value | entry.mask << 320 | entry.priority << 640 | entry.rule_id << 656 | 1 << 669


def slot_of(code):
    if not code >> 669 & 1:
        return None
    mask = code >> 320 & model.mask(320)
    return Slot(code >> 656 & 0x1FFF, code >> 640 & 0xFFFF, code & model.mask(320), mask)


def range_code(entry):
    return entry.labels | entry.boundary << 16 | entry.valid << 32


def table_geometry(build, table):
    """(depth, word bits) of an ACL table in this build, or None when the build lacks it"""
    if table == TABLE_RULE:
        return build.acl_rules, RULE_WORD_BITS
    if table in (TABLE_SRC_RANGE, TABLE_DST_RANGE):
        return model.RANGE_ENTRIES, RANGE_WORD_BITS
    if table == TABLE_OVERFLOW:
        return build.acl_overflow, SLOT_BITS
    if TABLE_BUCKET_FIRST <= table < TABLE_BUCKET_FIRST + 2 * build.acl_groups:
        return buckets_of(build), BUCKET_WORD_BITS
    return None


def word(build, tables, table, address):
    """Stored data of one word, without check bits, and the bits of it that the model fixes"""
    state = state_of(tables, build)
    if table == TABLE_RULE:
        location = state.locations.get(address)
        code = action_code(state.actions.get(address, model.AclAction()))
        if address in tables.rules:
            return code | location_code(location) << 46 | 1 << 62, model.mask(RULE_WORD_BITS)

        # A deleted entry keeps its action bits, and its location is not specified
        return code, model.mask(46) | 1 << 62
    if table in (TABLE_SRC_RANGE, TABLE_DST_RANGE):
        return range_code(tables.ranges[table - TABLE_SRC_RANGE][address]), model.mask(RANGE_WORD_BITS)
    if table == TABLE_OVERFLOW:
        return slot_code(state.overflow[address]), model.mask(SLOT_BITS)
    group, which = divmod(table - TABLE_BUCKET_FIRST, 2)
    slots = state.slots.get((group, which, address), (None,) * placement.SLOTS)
    code = 0
    for slot, entry in enumerate(slots):
        code |= slot_code(entry) << (SLOT_BITS * slot)
    return code, model.mask(BUCKET_WORD_BITS)


def lane_list(width):
    """Lane widths of a table word, the lanes of a bucket aligned to its slots"""
    if width == BUCKET_WORD_BITS:
        return secded.lane_widths(SLOT_BITS) * placement.SLOTS
    return secded.lane_widths(width)


def lane_span(width, lane):
    widths = lane_list(width)
    return sum(widths[:lane]), widths[lane]


def audit_expected(build, tables, table, address, lane):
    """Expected (data, care mask, ecc status) of an audit read, lane data at bit 0"""
    data, care = word(build, tables, table, address)
    _, width = table_geometry(build, table)
    low, bits = lane_span(width, lane)
    data = data >> low & model.mask(bits)
    care = care >> low & model.mask(bits)
    lanes = state_of(tables, build).injected.get((table, address), {})
    if lane in lanes:
        return data ^ lanes[lane], care, 2
    return data, care, 0


def inject(build, tables, table, address, lane, flips=0b11):
    """Tables with a double-bit error in one lane of a rule table or bucket word"""
    state = state_of(tables, build)
    injected = dict(state.injected)
    lanes = dict(injected.get((table, address), {}))
    lanes[lane] = flips
    injected[(table, address)] = lanes
    tables = tables.with_broken(table_word_id(table, address))
    return replace(tables, acl=replace(state, injected=injected))


def audit(build, command, tables):
    fields = command.fields
    table, address, lane = fields["table"], fields["address"], fields["lane"]
    geometry = table_geometry(build, table)
    if geometry is None:
        return model.STATUS_BAD_COMMAND, None
    depth, width = geometry
    if address >= depth or lane >= len(lane_list(width)):
        return model.STATUS_BAD_COMMAND, None
    if command.opcode == model.OP_AUDIT_READ:
        return model.STATUS_OK, None
    if table in FLOP_TABLES:
        return model.STATUS_BAD_COMMAND, None

    # Check the other lanes, then the repair condition
    state = state_of(tables, build)
    broken_lanes = state.injected.get((table, address), {})
    zero = command.flags & FLAG_ZERO_LANES
    if not zero and any(other != lane for other in broken_lanes):
        return model.STATUS_ECC_ERROR, None
    if command.opcode == model.OP_AUDIT_REPAIR and not broken_lanes:
        return model.STATUS_NOT_REPAIRED, None

    # Build the new word from the corrected old one
    old, _ = word(build, tables, table, address)
    low, bits = lane_span(width, lane)
    new = 0 if zero else old & ~(model.mask(bits) << low)
    new |= (fields.get("data", 0) & model.mask(bits)) << low
    injected = dict(state.injected)
    injected.pop((table, address), None)
    tables = tables.with_broken(table_word_id(table, address), broken=False)
    state = replace(state, injected=injected)
    if table == TABLE_RULE:
        return model.STATUS_OK, rule_word_written(tables, state, address, new)
    return model.STATUS_OK, bucket_word_written(build, tables, state, table, address, new)


def rule_word_written(tables, state, rule_id, code):
    """A raw rule table entry: group counts are not adjusted"""
    actions = dict(state.actions)
    actions[rule_id] = action_of(code & model.mask(46))
    locations = dict(state.locations)
    if code >> 62 & 1:
        locations[rule_id] = location_of(code >> 46 & 0xFFFF)
        rule = tables.rules.get(rule_id) or model.Rule(rule_id, 0, 0, 0, actions[rule_id])
        tables = tables.with_rule(rule_id, rule)
    else:
        locations.pop(rule_id, None)
        tables = tables.with_rule(rule_id, None)
    return replace(tables, acl=replace(state, actions=actions, locations=locations))


def bucket_word_written(build, tables, state, table, address, code):
    """A raw bucket word: the rules it no longer holds stay in the rule table"""
    group, which = divmod(table - TABLE_BUCKET_FIRST, 2)
    work = Placement(tables.patterns, buckets_of(build), build.acl_overflow, state.slots, state.overflow)
    for slot in range(placement.SLOTS):
        work.write(("bucket", group, which, address, slot), slot_of(code >> (SLOT_BITS * slot)))
    return replace(tables, acl=replace(state, slots=work.slots))
