"""ACL part of the reference model against hand-worked cases"""

import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1] / "model"), str(HERE.parent / "cases")]

import acl_model  # noqa: E402
import acl_placement as placement  # noqa: E402
import acl_rule_set  # noqa: E402
import acl_stimulus as stimulus  # noqa: E402
import apl_model as model  # noqa: E402
from acl_stimulus import PATTERN_HOST, PATTERN_PROTOCOL, field_mask, field_value  # noqa: E402
from apl_model import AclAction, Request  # noqa: E402

HOST_MASK = field_mask("family") | field_mask("dst_addr", 32)


def host_insert(rule_id, dst, priority=5, action=AclAction(), extra_mask=0):
    value = field_value("dst_addr", dst) | field_value("protocol", 6)
    return stimulus.rule_insert(rule_id, priority, value, HOST_MASK | extra_mask, action)


def run(reference, command):
    return reference.execute(command)


def test_crc_tables():
    print("acl model: table-driven CRCs against the bitwise ones")
    rng = random.Random(3)
    for _ in range(50):
        data = rng.getrandbits(320).to_bytes(40, "big")
        assert placement.crc(data, placement.CRC_TABLES[0]) == model.crc32(data)
        assert placement.crc(data, placement.CRC_TABLES[1]) == model.crc32c(data)
    assert placement.home(0, 0, 512) == 0x7243C868 & 511
    assert placement.home(1, 0, 32) == 0x44120565 & 31


def test_zero_patterns_fill_then_full():
    print("acl model: with zero patterns every rule shares one bucket pair per group")
    reference = model.Model("small")
    statuses = [run(reference, host_insert(rule_id, 0x0A000000 + rule_id)) for rule_id in range(26)]
    assert statuses == [model.STATUS_OK] * 24 + [model.STATUS_TABLE_FULL] * 2
    state = reference.tables().acl
    assert state.counts == (8, 8)
    assert all(entry is not None for entry in state.overflow)
    assert state.locations[0] == ("bucket", 0, 0, placement.home(0, 0, 8), 0)
    assert state.locations[16] == ("overflow", 0)

    # Check the failed insert changed nothing, and a pattern change on a full group is refused
    assert reference.tables(24) is reference.tables(25)
    assert run(reference, stimulus.group_pattern(1, PATTERN_HOST)) == model.STATUS_GROUP_NOT_EMPTY
    assert run(reference, stimulus.rule_delete(16)) == model.STATUS_OK
    assert run(reference, host_insert(40, 0x0A000040)) == model.STATUS_OK
    assert reference.tables().acl.locations[40] == ("overflow", 0)


def test_priority_and_actions():
    print("acl model: lowest priority, then lowest rule ID, and the action precedence")
    reference = model.Model("small")
    deny = AclAction(action=model.ACL_DENY, counter=7, counter_valid=1)
    redirect = AclAction(action=model.ACL_REDIRECT, redirect=9, policer=3, policer_valid=1)
    assert run(reference, host_insert(5, 0x0A000001, priority=4, action=deny)) == model.STATUS_OK
    assert run(reference, host_insert(3, 0x0A000001, priority=4, action=redirect)) == model.STATUS_OK
    wide = stimulus.rule_insert(9, 2, 0, field_mask("family"), AclAction(action=model.ACL_TRAP))
    assert run(reference, wide) == model.STATUS_OK
    tables = reference.tables().with_route(0, 0, 0x0A000000, 8, (model.KIND_NEXT_HOP, 1))
    tables = tables.with_next_hop(9, model.NextHop(1, model.ACTION_FORWARD, 0x99))
    reference.publish(tables)

    request = Request(tag=1, vrf=0, dst_addr=0x0A000001, protocol=6)
    result = reference.lookup(request)
    assert (result.reason, result.rule_id) == (model.REASON_ACL_TRAP, 9)
    assert run(reference, stimulus.rule_delete(9)) == model.STATUS_OK
    result = reference.lookup(request)
    seen = (result.reason, result.rule_id, result.next_hop, result.policer_valid)
    assert seen == (model.REASON_NEXT_HOP, 3, 9, 1)
    assert run(reference, stimulus.rule_delete(3)) == model.STATUS_OK
    result = reference.lookup(request)
    seen = (result.action, result.reason, result.counter, result.counter_valid)
    assert seen == (model.ACTION_DROP, model.REASON_ACL_DENY, 7, 1)

    # Check that the stored value is ANDed with the mask
    garbage = host_insert(6, 0x0A000002)
    garbage.fields["value"] |= field_value("dscp", 0x3F)
    assert run(reference, garbage) == model.STATUS_OK
    assert reference.lookup(Request(vrf=0, dst_addr=0x0A000002, protocol=6, dscp=1)).rule_id == 6


def test_chain_moves_and_bound():
    print("acl model: chains of two moves and a chain that stops at its bound")
    build = model.BUILDS["small"]
    rules, writes = stimulus.chain_setup(11, build, PATTERN_PROTOCOL, 2, 200)
    assert len(writes) == 3
    reference = model.Model("small")
    run(reference, stimulus.group_pattern(0, PATTERN_PROTOCOL))
    run(reference, stimulus.group_pattern(1, stimulus.PATTERN_UNUSED))
    for item in rules:
        assert run(reference, stimulus.slot_rule_command(item, AclAction())) == model.STATUS_OK
    state = reference.tables().acl
    for location, entry in writes:
        assert state.locations[entry.rule_id] == location
    assert state.counts[0] == len(rules)

    # Check that every rule keeps its place after the refused insert
    items = stimulus.bound_setup(1011, build, PATTERN_PROTOCOL, 400)
    reference = model.Model("small")
    run(reference, stimulus.group_pattern(0, PATTERN_PROTOCOL))
    run(reference, stimulus.group_pattern(1, stimulus.PATTERN_UNUSED))
    for item in items[:-1]:
        assert run(reference, stimulus.slot_rule_command(item, AclAction())) == model.STATUS_OK
    before = reference.tables().acl
    assert run(reference, stimulus.slot_rule_command(items[-1], AclAction())) == model.STATUS_TABLE_FULL
    assert reference.tables().acl is before


def test_longest_chain():
    print("acl model: the laid-out rule set whose last insert needs eight moves")
    for name in ("small", "scale16"):
        build = model.BUILDS[name]
        rules, writes = stimulus.longest_chain(build, PATTERN_PROTOCOL)
        assert len(writes) == placement.CHAIN_BOUND + 1
        reference = model.Model(name)
        run(reference, stimulus.group_pattern(0, PATTERN_PROTOCOL))
        for group in range(1, build.acl_groups):
            run(reference, stimulus.group_pattern(group, stimulus.PATTERN_UNUSED))
        for item in rules[:-1]:
            assert run(reference, stimulus.slot_rule_command(item, AclAction())) == model.STATUS_OK

        # Check that every rule of the chain moves one place along and the new rule takes the home
        before = reference.tables().acl
        assert run(reference, stimulus.slot_rule_command(rules[-1], AclAction())) == model.STATUS_OK
        state = reference.tables().acl
        for location, entry in writes:
            assert state.locations[entry.rule_id] == location
        moved = {entry.rule_id for _, entry in writes[:-1]}
        for item in rules[:-1]:
            if item.rule_id not in moved:
                assert state.locations[item.rule_id] == before.locations[item.rule_id]
        print(f"acl model: {name} build, free end {writes[0][0]}, home {writes[-1][0]}")


def test_first_home_chain():
    print("acl model: the laid-out rule set whose last insert needs eight moves from its first home")
    for name in ("small", "scale16"):
        build = model.BUILDS[name]
        rules, removed, writes = stimulus.first_home_chain(build, PATTERN_PROTOCOL)
        reference = model.Model(name)
        run(reference, stimulus.group_pattern(0, PATTERN_PROTOCOL))
        for group in range(1, build.acl_groups):
            run(reference, stimulus.group_pattern(group, stimulus.PATTERN_UNUSED))
        for item in rules[:-1]:
            assert run(reference, stimulus.slot_rule_command(item, AclAction())) == model.STATUS_OK
        vacated = reference.tables().acl.locations[removed.rule_id]
        assert run(reference, stimulus.rule_delete(removed.rule_id)) == model.STATUS_OK

        # Check that the chain starts in table 0, ends in the deleted rule's slot and moves every rule one place
        assert writes[-1][0][2] == 0 and len(writes) == placement.CHAIN_BOUND + 1
        assert writes[0][0] == vacated
        assert run(reference, stimulus.slot_rule_command(rules[-1], AclAction())) == model.STATUS_OK
        state = reference.tables().acl
        for location, entry in writes:
            assert state.locations[entry.rule_id] == location
        print(f"acl model: {name} build, free end {writes[0][0]}, home {writes[-1][0]}")


def test_audit_clear_and_lost_rule():
    print("acl model: an audit write clears a bucket, the delete of a lost rule spares the new one")
    build = model.BUILDS["small"]
    reference = model.Model("small")
    for rule_id in range(3):
        run(reference, host_insert(rule_id, 0x0A000000 + rule_id))
    table = acl_model.TABLE_BUCKET_FIRST
    bucket = placement.home(0, 0, 8)
    tables = acl_model.inject(build, reference.tables(), table, bucket, 3)
    reference.publish(tables)
    assert reference.lookup(Request(vrf=1, dst_addr=0x0B000000)).reason == model.REASON_ECC
    data, _, ecc = acl_model.audit_expected(build, reference.tables(), table, bucket, 3)
    assert ecc == 2
    assert run(reference, stimulus.rule_delete(1)) == model.STATUS_ECC_ERROR
    write = stimulus.audit(model.OP_AUDIT_WRITE, table, bucket, lane=0)
    assert run(reference, write) == model.STATUS_ECC_ERROR
    clear = stimulus.audit(model.OP_AUDIT_WRITE, table, bucket, zero_lanes=True)
    assert run(reference, clear) == model.STATUS_OK
    assert reference.lookup(Request(vrf=0, dst_addr=0x0A000000, protocol=6)).acl_hit == 0

    # Reuse slot 0, then delete the lost rules 0 and 1: rule 7 stays
    assert run(reference, host_insert(7, 0x0A000007)) == model.STATUS_OK
    assert reference.tables().acl.locations[7] == ("bucket", 0, 0, bucket, 0)
    assert run(reference, stimulus.rule_delete(0)) == model.STATUS_OK
    assert run(reference, stimulus.rule_delete(1)) == model.STATUS_OK
    assert reference.lookup(Request(vrf=0, dst_addr=0x0A000007, protocol=6)).rule_id == 7
    assert reference.tables().acl.counts[0] == 2
    repair = stimulus.audit(model.OP_AUDIT_REPAIR, table, bucket)
    assert run(reference, repair) == model.STATUS_NOT_REPAIRED


def test_rule_word_layout():
    print("acl model: rule table and slot words")
    build = model.BUILDS["small"]
    reference = model.Model("small")
    action = AclAction(
        action=2, redirect=0xAB, policer=0xABC, policer_valid=1, counter=0x2345, counter_valid=1
    )
    run(reference, host_insert(4, 0x0A000004, action=action))
    data, care, _ = acl_model.audit_expected(build, reference.tables(), acl_model.TABLE_RULE, 4, 0)
    assert care == model.mask(63)
    assert data & 3 == 2 and data >> 2 & 0xFFFF == 0xAB and data >> 18 & 0xFFF == 0xABC
    assert data >> 31 & 0x3FFF == 0x2345 and data >> 45 & 1 and data >> 62 & 1
    bucket = placement.home(0, 0, 8)
    assert data >> 46 & 0xFFFF == bucket << 2
    lane, _, _ = acl_model.audit_expected(build, reference.tables(), acl_model.TABLE_BUCKET_FIRST, bucket, 5)
    low, width = acl_model.lane_span(acl_model.BUCKET_WORD_BITS, 5)
    assert (low, width) == (559, 111)
    assert lane >> 81 & 0xFFFF == 5 and lane >> 97 & 0x1FFF == 4 and lane >> 110 & 1
    run(reference, stimulus.rule_delete(4))
    data, care, _ = acl_model.audit_expected(build, reference.tables(), acl_model.TABLE_RULE, 4, 0)
    assert not data >> 62 & 1 and data & 3 == 2 and care == model.mask(46) | 1 << 62


def test_ranges():
    print("acl model: shadow writes change nothing until the swap")
    reference = model.Model("small")
    run(reference, stimulus.range_write(1, 0, 443, 0x2))
    request = Request(vrf=0, dst_port=500)
    key_labels = reference.acl_key(request, reference.tables()) >> 304
    assert key_labels == 0
    run(reference, stimulus.range_swap(1))
    assert reference.acl_key(request, reference.tables()) >> 304 == 0x2
    assert reference.acl_key(Request(vrf=0, dst_port=442), reference.tables()) >> 304 == 0
    assert run(reference, stimulus.range_swap(2)) == model.STATUS_BAD_COMMAND
    assert run(reference, stimulus.range_write(0, 64, 0, 0)) == model.STATUS_BAD_COMMAND


def test_rule_set_placement():
    print("acl model: the generated rule set on the 1/16-scale geometry")
    rules = acl_rule_set.generate(16)
    assert rules == acl_rule_set.generate(16)
    for line in acl_rule_set.summary(rules):
        print(f"rule set: {line}")
    work = placement.Placement(acl_rule_set.PATTERNS, placement.BUCKETS["scale16"], 8)
    refused = 0
    for rule_id, priority, value, mask, _ in rules:
        writes = work.place(placement.Slot(rule_id, priority, value, mask))
        if writes is None:
            refused += 1
        else:
            work.apply(writes)
    placed = len(rules) - refused - work.in_overflow()
    print(f"rule set: {placed} of {len(rules)} in groups by the placement procedure")
    assert placed >= 0.9 * len(rules)
