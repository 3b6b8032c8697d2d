"""ACL update engine against the placement reference, with lookups on 83% of bank cycles"""

import copy
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(HERE), str(REPO / "dv"), str(REPO / "dv" / "model"), str(REPO / "dv" / "env")]

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
from acl_engine_bench import (  # noqa: E402
    SLOTS,
    TABLE_BUCKET0,
    TABLE_DST_RANGE,
    TABLE_OVERFLOW,
    TABLE_RULE,
    TABLE_SRC_RANGE,
    AclBench,
)

Command = model.Command
AclAction = model.AclAction
ZERO_LANES = 1
CHANGE_TARGET_CYCLES = 18000
UNUSED_KEY_BIT = 1 << 319
MAX_MOVES = 8
LANES_PER_SLOT = 6
RULE_BANK = 0


def rule(rule_id, value=0, mask=0, priority=100, action=None):
    return model.Rule(rule_id, priority, value, mask, action or AclAction(model.ACL_DENY))


def insert_command(entry):
    return Command(
        model.OP_RULE_INSERT,
        {
            "rule_id": entry.rule_id,
            "priority": entry.priority,
            "action": entry.action,
            "value": entry.value,
            "mask": entry.mask,
        },
    )


def delete_command(rule_id):
    return Command(model.OP_RULE_DELETE, {"rule_id": rule_id})


def pattern_command(group, pattern):
    return Command(model.OP_GROUP_PATTERN, {"group": group, "pattern": pattern})


def audit_command(opcode, table, address, lane=0, data=0, flags=0):
    fields = {"table": table, "lane": lane, "address": address, "data": data}
    return Command(opcode, fields, flags)


async def expect(bench, command, status, what):
    completion, cycles = await bench.run(command)
    assert completion.status == status, f"{what}: status {completion.status}, expected {status}"
    assert completion.opcode == command.opcode
    return completion, cycles


async def insert(bench, entry, what=None):
    """Insert and check the status and the tables against the reference"""
    expected = bench.placement.insert(entry)
    completion, cycles = await bench.run(insert_command(entry))
    if expected == "wait":
        expected = bench.placement.insert(entry)
    assert completion.status == expected, (
        f"{what or 'insert'} of rule {entry.rule_id}: status {completion.status}, expected {expected}"
    )
    await bench.settle()
    bench.check_tables()
    return completion, cycles


async def delete(bench, rule_id, what=None):
    expected = bench.placement.delete(rule_id)
    completion, cycles = await bench.run(delete_command(rule_id))
    assert completion.status == expected, (
        f"{what or 'delete'} of rule {rule_id}: status {completion.status}, expected {expected}"
    )
    await bench.settle()
    bench.check_tables()
    return completion, cycles


async def set_pattern(bench, group, pattern):
    expected = bench.placement.pattern(group, pattern)
    await expect(bench, pattern_command(group, pattern), expected, f"pattern of group {group}")

    # Check the write, which lands in the cycle after the commit grant
    await FallingEdge(bench.dut.clk)
    await FallingEdge(bench.dut.clk)
    if expected == model.STATUS_OK:
        assert bench.patterns_written.get(group) == pattern, "pattern not written"


async def check_counts(bench):
    await FallingEdge(bench.dut.clk)
    used = int(bench.dut.rules_used.value)
    overflow = int(bench.dut.overflow_used.value)
    assert used == bench.placement.rules_used(), f"rules used {used}, expected {bench.placement.rules_used()}"
    assert overflow == bench.placement.overflow_used(), (
        f"overflow used {overflow}, expected {bench.placement.overflow_used()}"
    )


async def delete_all(bench):
    for rule_id in sorted(bench.placement.present):
        await delete(bench, rule_id)
    await bench.drain_releases()
    await check_counts(bench)
    assert int(bench.dut.rules_used.value) == 0 and int(bench.dut.overflow_used.value) == 0
    bench.log("every rule deleted, use counts back at zero")


async def inject_double(bench, table, address, lane=0):
    dut = bench.dut
    dut.inject_table.value = table
    dut.inject_addr.value = address
    dut.inject_lane.value = lane
    dut.inject_flip_count.value = 2
    dut.inject_valid.value = 1
    while True:
        await FallingEdge(dut.clk)
        if dut.inject_done.value == 1:
            break
    assert dut.inject_skipped.value == 0, "injection skipped"

    # Drop the request in the cycle after done
    await FallingEdge(dut.clk)
    dut.inject_valid.value = 0
    await FallingEdge(dut.clk)


async def start(dut, seed=1):
    bench = AclBench(dut, seed=seed)
    await bench.start()
    return bench


def spread_rules(rng, count, first_id, pattern_bits=0xFF):
    """Rules that all cover a low-bit pattern, with random values in it"""
    return [rule(first_id + n, rng.getrandbits(16) & pattern_bits, pattern_bits) for n in range(count)]


@cocotb.test()
async def acl_bad_commands(dut):
    bench = await start(dut)
    build = bench.placement.build
    cases = [
        (insert_command(rule(build.acl_rules)), "rule ID at the rule count"),
        (insert_command(rule(1, action=AclAction(4))), "action above 3"),
        (insert_command(rule(1, action=AclAction(model.ACL_REDIRECT, redirect=build.next_hop_depth))), "redirect"),
        (insert_command(rule(1, action=AclAction(policer=4096))), "policer"),
        (insert_command(rule(1, action=AclAction(counter=16384))), "counter"),
        (delete_command(build.acl_rules), "delete rule ID"),
        (pattern_command(bench.groups, 0), "pattern group"),
        (Command(model.OP_RANGE_WRITE, {"field": 2, "entry": 0, "valid": 1, "boundary": 0, "labels": 0}), "range field"),
        (Command(model.OP_RANGE_WRITE, {"field": 0, "entry": 64, "valid": 1, "boundary": 0, "labels": 0}), "range entry"),
        (Command(model.OP_RANGE_SWAP, {"field": 2}), "swap field"),
        (audit_command(model.OP_AUDIT_READ, 22, 0), "table of another engine"),
        (audit_command(model.OP_AUDIT_READ, TABLE_BUCKET0 + 2 * bench.groups, 0), "absent bucket table"),
        (audit_command(model.OP_AUDIT_READ, TABLE_BUCKET0, bench.placement.buckets), "bucket address"),
        (audit_command(model.OP_AUDIT_READ, TABLE_BUCKET0, 0, lane=24), "bucket lane"),
        (audit_command(model.OP_AUDIT_READ, TABLE_RULE, 0, lane=1), "rule lane"),
        (audit_command(model.OP_AUDIT_READ, TABLE_OVERFLOW, 0, lane=6), "overflow lane"),
        (audit_command(model.OP_AUDIT_WRITE, TABLE_SRC_RANGE, 0), "audit write of a range table"),
        (audit_command(model.OP_AUDIT_REPAIR, TABLE_OVERFLOW, 0), "audit repair of the overflow array"),
    ]
    for command, what in cases:
        await expect(bench, command, model.STATUS_BAD_COMMAND, what)
    await bench.settle()
    bench.check_tables()
    bench.log(f"{len(cases)} malformed commands complete with BAD_COMMAND and change nothing")


@cocotb.test()
async def acl_statuses(dut):
    bench = await start(dut, seed=2)

    # Insert, then EXISTS, NOT_FOUND and GROUP_NOT_EMPTY
    await insert(bench, rule(3, 0x11, 0xFF))
    await insert(bench, rule(3, 0x22, 0xFF), "second insert")
    await delete(bench, 9, "delete of an absent rule")
    await set_pattern(bench, 0, 0)
    await check_counts(bench)

    # Delete twice while the first delete is still in deferred free
    bench.release_hold = True
    await delete(bench, 3)
    await delete(bench, 3, "delete of a pending rule")
    bench.release_hold = False
    await bench.drain_releases()

    # Find a clean word NOT_REPAIRED
    await expect(bench, audit_command(model.OP_AUDIT_REPAIR, TABLE_BUCKET0, 0), model.STATUS_NOT_REPAIRED, "repair")
    await check_counts(bench)
    bench.log("OK, EXISTS, NOT_FOUND, NOT_REPAIRED match the reference")


@cocotb.test()
async def acl_free_slots_overflow_full(dut):
    bench = await start(dut, seed=3)
    placement = bench.placement

    # With zero patterns every rule has the same two homes in each group
    per_group = 8
    total = per_group * bench.groups + placement.build.acl_overflow
    for rule_id in range(total):
        await insert(bench, rule(rule_id, rule_id, 0xFFFF))
        location = placement.locations[rule_id]
        if rule_id < 4:
            assert location[:3] == ("group", 0, 0) and location[4] == rule_id, f"rule {rule_id} at {location}"
        elif rule_id < 8:
            assert location[:3] == ("group", 0, 1), f"rule {rule_id} at {location}"
        elif rule_id < per_group * bench.groups:
            assert location[:2] == ("group", 1), f"rule {rule_id} at {location}"
        else:
            assert location == ("overflow", rule_id - per_group * bench.groups), f"rule {rule_id} at {location}"
    await check_counts(bench)
    bench.log(f"h0, h1, second group and {placement.build.acl_overflow} overflow entries filled in order")

    # Fail every chain and find the overflow full, changing nothing
    writes = bench.move_writes
    await insert(bench, rule(total, 0x5A, 0xFFFF), "insert into full tables")
    assert bench.move_writes == writes, "a failed insert wrote a bank"
    assert "repeat" in placement.chain_ends
    await check_counts(bench)
    bench.log(f"TABLE_FULL after chains ended by {sorted(set(placement.chain_ends))}, nothing written")
    await delete_all(bench)


@cocotb.test()
async def acl_two_move_chain(dut):
    bench = await start(dut, seed=4)
    rng = random.Random(44)

    # Fill with rules that place in group 0 until the next one needs exactly two moves
    chain_rule, positions, _, _ = await fill_until_chain(
        bench, rng, lambda positions: len(positions) == 3, tries=2000
    )

    # Hold the bank of the first new copy busy while the moves run
    group, table = positions[2][0], positions[2][1]
    bench.force_busy(1 + 2 * group + table, 400)
    writes = bench.move_writes
    _, cycles = await insert(bench, chain_rule, "two-move chain")
    assert bench.move_writes - writes == 2, f"{bench.move_writes - writes} move writes"
    bench.log(f"two-move chain through {positions} done in {cycles} cycles, every rule visible throughout")
    await delete_all(bench)


@cocotb.test()
async def acl_move_read_error(dut):
    bench = await start(dut, seed=11)
    rng = random.Random(111)
    placement = bench.placement

    # Fill until the next rule needs a chain
    chain_rule, positions, _, _ = await fill_until_chain(
        bench, rng, lambda positions: len(positions) >= 2, tries=2000
    )

    # Once the plan is made, hold the free end's bank and break the first source bucket
    moves = len(positions) - 1
    free_end = positions[moves]
    source = positions[moves - 1]
    seq = bench.submit(insert_command(chain_rule))
    while dut.u_engine.u_plan.done.value != 1:
        await FallingEdge(dut.clk)
    bench.force_busy(1 + 2 * free_end[0] + free_end[1], 200)
    await inject_double(bench, TABLE_BUCKET0 + 2 * source[0] + source[1], source[2])
    completion, _ = await bench.wait(seq)
    assert completion.status == model.STATUS_ECC_ERROR, f"status {completion.status}, expected ECC_ERROR"

    # Find every placement as it was
    placement.broken.add((source[0], source[1], source[2]))
    await bench.settle()
    bench.check_tables()
    bench.log(f"an uncorrectable source bucket found by the mover after a {moves}-move plan changes nothing")


async def fill_until_chain(bench, rng, shape, tries=4000):
    """Fill group 0 until the next rule's chain has a shape that gives a value, and return the
    rule, its chain, the rules in the chain's slots and that value"""
    placement = bench.placement

    # Keep group 1 out of the way with a pattern bit no rule masks
    await set_pattern(bench, 0, 0xFF)
    await set_pattern(bench, 1, UNUSED_KEY_BIT)
    next_id = 0
    for _ in range(tries):
        candidate = rule(next_id, rng.getrandbits(8), 0xFF)
        trial = copy.deepcopy(placement)
        trial.insert(candidate)
        found = trial.last_moves and shape(trial.last_positions)
        if found:
            slots = placement.tables[0].slots
            victims = [slots[table][bucket][slot] for _, table, bucket, slot in trial.last_positions]
            return candidate, trial.last_positions, victims, found
        if trial.last_moves is not None:
            await insert(bench, candidate)
            next_id += 1
    raise AssertionError("no chain of the wanted shape found")


def bucket_of(position):
    return position[1], position[2]


def breakable(positions, moves_written):
    """Whether the source read after the given moves can be broken with no later write over it"""
    moves = len(positions) - 1
    if not 0 < moves_written < moves:
        return False
    broken = bucket_of(positions[moves - moves_written - 1])
    return broken not in {bucket_of(position) for position in positions[moves - moves_written + 1 :]}


def after(moves_written, moves=None):
    """Chains that can be broken after the given number of moves, optionally of one length"""

    def shape(positions):
        fits = breakable(positions, moves_written) and moves in (None, len(positions) - 1)
        return moves_written if fits else None

    return shape


def at_repeated_bucket(positions):
    """Moves to write before the break, so that the emptied bucket was written earlier in the chain"""
    moves = len(positions) - 1
    for left in range(1, moves - 2):
        if bucket_of(positions[left]) == bucket_of(positions[left + 2]) and breakable(positions, moves - left):
            return moves - left
    return None


async def chain_planned(dut):
    """Wait for the plan that found the chain, after the free-slot search of every group"""
    plan = dut.u_engine.u_plan
    while not (plan.done.value == 1 and plan.plan_found.value == 1):
        await FallingEdge(dut.clk)


async def break_chain(dut, bench, seed, shape):
    """Insert a rule whose chain meets an uncorrectable bucket after some moves are written"""
    rng = random.Random(seed)
    placement = bench.placement
    chain_rule, positions, victims, moves_written = await fill_until_chain(bench, rng, shape)
    moves = len(positions) - 1
    broken = positions[moves - moves_written - 1]
    left = moves - moves_written
    bench.log(f"chain {positions} moving rules {victims[:-1]}, bucket {broken[:3]} to break")

    # Hold the other table busy while the injection lands, so that no move is written before it
    seq = bench.submit(insert_command(chain_rule))
    await chain_planned(dut)
    bench.force_busy(1 + 2 * broken[0] + 1 - broken[1], 200)
    await inject_double(bench, TABLE_BUCKET0 + 2 * broken[0] + broken[1], broken[2])
    completion, _ = await bench.wait(seq)
    expected = placement.insert_interrupted(chain_rule, moves_written)
    assert completion.status == expected, f"status {completion.status}, expected ECC_ERROR"
    placement.broken.add(broken[:3])
    await bench.settle()
    bench.check_tables()
    assert chain_rule.rule_id not in placement.locations, "the failed rule was placed"
    bench.log(f"{moves}-move chain stopped after {moves_written} moves, slot {positions[left]} emptied")

    # Delete the rule whose old copy was emptied and find it in no slot
    await delete(bench, victims[left], "delete of the last moved rule")
    bench.log(f"rule {victims[left]} deleted from its one slot")


@cocotb.test()
async def acl_move_error_after_one_move(dut):
    bench = await start(dut, seed=12)
    await break_chain(dut, bench, 121, after(1))


@cocotb.test()
async def acl_move_error_after_two_moves(dut):
    bench = await start(dut, seed=13)

    # Break the first victim's bucket, whose read also gives the word the new rule is staged in
    await break_chain(dut, bench, 131, after(2, moves=3))


@cocotb.test()
async def acl_move_error_repeated_bucket(dut):
    bench = await start(dut, seed=14)
    await break_chain(dut, bench, 141, at_repeated_bucket)


@cocotb.test()
async def acl_move_write_error(dut):
    bench = await start(dut, seed=16)
    rng = random.Random(161)
    placement = bench.placement
    chain_rule, positions, victims, _ = await fill_until_chain(bench, rng, lambda positions: len(positions) >= 2)
    moves = len(positions) - 1
    group, table, bucket, slot = positions[moves]
    other_slot = (slot + 1) % SLOTS
    bench.log(f"chain {positions} moving rules {victims[:-1]}, slot {other_slot} of the free end's bucket to break")

    # Hold the first source's bank until the free end has been read, then break another slot of
    # the free end's word, so that only the acknowledgement of the first move's write finds it
    seq = bench.submit(insert_command(chain_rule))
    await chain_planned(dut)
    bench.force_busy(1 + 2 * group + 1 - table, 200)
    while dut.u_engine.u_mover.target_loaded.value != 1:
        await FallingEdge(dut.clk)
    await inject_double(bench, TABLE_BUCKET0 + 2 * group + table, bucket, LANES_PER_SLOT * other_slot)
    completion, _ = await bench.wait(seq)
    assert completion.status == model.STATUS_ECC_ERROR, f"status {completion.status}, expected ECC_ERROR"

    # Find every rule where it was and the free slot empty again
    placement.broken.add((group, table, bucket))
    await bench.settle()
    bench.check_tables()
    assert chain_rule.rule_id not in placement.locations, "the failed rule was placed"
    bench.log(f"{moves}-move chain stopped at its first write, rule {victims[moves - 1]} left in its old slot")


@cocotb.test()
async def acl_move_relocation_error(dut):
    bench = await start(dut, seed=15)
    rng = random.Random(151)
    placement = bench.placement
    chain_rule, positions, victims, _ = await fill_until_chain(bench, rng, lambda positions: len(positions) >= 3)
    moves = len(positions) - 1
    first_moved = victims[moves - 1]

    # Break the rule table entry of the first rule to move while the free end's bank is held
    seq = bench.submit(insert_command(chain_rule))
    await chain_planned(dut)
    bench.force_busy(1 + 2 * positions[moves][0] + positions[moves][1], 200)
    await inject_double(bench, TABLE_RULE, first_moved)
    completion, _ = await bench.wait(seq)

    # Find every move done, the first victim's old slot emptied and the broken entry left alone
    placement.broken_entries.add(first_moved)
    expected = placement.insert_interrupted(chain_rule, moves)
    assert completion.status == expected, f"status {completion.status}, expected ECC_ERROR"
    await bench.settle()
    bench.check_tables()
    assert chain_rule.rule_id not in placement.locations, "the failed rule was placed"
    bench.log(f"{moves}-move chain with rule {first_moved}'s entry broken left slot {positions[0]} empty")

    # Delete the first victim, then find ECC_ERROR on the rule with the broken entry
    await delete(bench, victims[0], "delete of the first victim")
    await delete(bench, first_moved, "delete of the rule with a broken entry")
    bench.log(f"rule {victims[0]} deleted from its one slot, rule {first_moved} kept for audit")


@cocotb.test()
async def acl_chain_bound(dut):
    bench = await start(dut, seed=5)
    rng = random.Random(7)
    placement = bench.placement
    await set_pattern(bench, 0, 0xFFFF)
    await set_pattern(bench, 1, UNUSED_KEY_BIT)

    # Fill one group until chains fail at their bound and rules go to the overflow array
    bound_failures = 0
    for rule_id in range(placement.build.acl_rules):
        await insert(bench, rule(rule_id, rng.getrandbits(16), 0xFFFF))
        if "bound" in placement.chain_ends and placement.locations.get(rule_id, ("group",))[0] == "overflow":
            bound_failures += 1
    assert bound_failures, "no chain failed at its bound"
    await check_counts(bench)
    bench.log(f"{bound_failures} inserts failed a chain at its bound and kept every placement intact")
    await delete_all(bench)


@cocotb.test()
async def acl_relocations_queued(dut):
    bench = await start(dut, seed=16)
    rng = random.Random(5)
    placement = bench.placement
    chain_rule, positions, victims, moves = await fill_until_chain(
        bench, rng, lambda positions: MAX_MOVES if len(positions) - 1 == MAX_MOVES else None
    )

    # Hold the rule table so that every relocation of the chain queues up
    bench.log(f"{moves}-move chain {positions}, rule table held while the moves are written")
    seq = bench.submit(insert_command(chain_rule))
    await chain_planned(dut)
    bench.force_busy(RULE_BANK, 3000)
    writes = bench.move_writes
    while bench.move_writes - writes < moves:
        await FallingEdge(dut.clk)
        assert bench.forced_busy[RULE_BANK] > bench.cycle, "the moves outlasted the held rule table"
    bench.log(f"all {moves} moves written in cycle {bench.cycle} while the rule table was held")

    # Release the rule table and check every placement and entry
    bench.forced_busy[RULE_BANK] = bench.cycle
    completion, _ = await bench.wait(seq)
    expected = placement.insert(chain_rule)
    assert completion.status == expected, f"status {completion.status}, expected {expected}"
    await bench.settle()
    bench.check_tables()
    bench.log(f"rule {chain_rule.rule_id} placed after {moves} queued relocations, every entry as expected")
    await delete_all(bench)


@cocotb.test()
async def acl_delete_reinsert(dut):
    bench = await start(dut, seed=6)
    first = rule(5, 0x40, 0xFF, action=AclAction(model.ACL_PERMIT))
    second = rule(5, 0x40, 0xFF, action=AclAction(model.ACL_TRAP, counter=7, counter_valid=1))
    await insert(bench, first)

    # Issue the delete and the insert back to back, so the insert waits for the release
    delete_status = bench.placement.delete(5)
    delete_seq = bench.submit(delete_command(5))
    _, cycles = await insert(bench, second, "re-insert")
    completion, _ = await bench.wait(delete_seq)
    assert completion.status == delete_status
    word = bench.words[(0, 5)]
    assert word & 0x3 == model.ACL_TRAP and word >> 31 & 0x3FFF == 7, f"rule word {word:#x}"
    bench.log(f"re-insert waited for the release and completed {cycles} cycles after issue")
    await delete_all(bench)


@cocotb.test()
async def acl_audit_repair(dut):
    bench = await start(dut, seed=7)
    placement = bench.placement
    for rule_id in range(4):
        await insert(bench, rule(rule_id, rule_id, 0xFFFF))
    home = placement.locations[0][3]

    # Corrupt the bucket and find ECC_ERROR on an insert that reads it
    await inject_double(bench, TABLE_BUCKET0, home)
    placement.broken.add((0, 0, home))
    completion, _ = await bench.run(audit_command(model.OP_AUDIT_READ, TABLE_BUCKET0, home, lane=0))
    assert completion.status == model.STATUS_OK and completion.ecc == 2, "audit read of the broken lane"
    completion, _ = await bench.run(audit_command(model.OP_AUDIT_READ, TABLE_BUCKET0, home, lane=3))
    assert completion.status == model.STATUS_OK and completion.ecc == 0, "audit read of a clean lane"
    await insert(bench, rule(10, 10, 0xFFFF), "insert reading a broken bucket")

    # Refuse to keep a broken lane that an audit write of another lane would preserve
    await expect(
        bench,
        audit_command(model.OP_AUDIT_WRITE, TABLE_BUCKET0, home, lane=3),
        model.STATUS_ECC_ERROR,
        "audit write beside a broken lane",
    )

    # Clear the bucket, delete a lost rule and reuse its slot
    await expect(
        bench,
        audit_command(model.OP_AUDIT_WRITE, TABLE_BUCKET0, home, flags=ZERO_LANES),
        model.STATUS_OK,
        "audit write",
    )
    placement.clear_bucket(0, 0, home)
    await bench.settle()
    bench.check_tables()
    await insert(bench, rule(11, 11, 0xFFFF), "insert into the cleared bucket")
    assert placement.locations[11] == ("group", 0, 0, home, 0), f"rule 11 at {placement.locations[11]}"

    # Delete the lost rule whose slot rule 11 now holds, leaving rule 11 in place
    await delete(bench, 0, "delete of a lost rule")
    assert bench.slot_ids(1, bench.words[(1, home)]) == [11], "the delete of the lost rule changed its slot"

    # Read a rule table entry back and repair a clean word
    completion, _ = await bench.run(audit_command(model.OP_AUDIT_READ, TABLE_RULE, 11))
    assert completion.data == bench.words[(0, 11)], "rule table audit read"
    await expect(bench, audit_command(model.OP_AUDIT_REPAIR, TABLE_RULE, 11), model.STATUS_NOT_REPAIRED, "repair")
    bench.log("audit write cleared the broken bucket, its slot was reused and the lost rule deleted")
    for rule_id in (1, 2, 3):
        placement.present.discard(rule_id)
        placement.rules.pop(rule_id)
        placement.pending.add(rule_id)
        await bench.run(delete_command(rule_id))
    await delete_all(bench)


@cocotb.test()
async def acl_patterns(dut):
    bench = await start(dut, seed=8)
    await set_pattern(bench, 0, 0xF0)
    await insert(bench, rule(1, 0x30, 0xFF))
    assert bench.placement.locations[1][1] == 0
    await set_pattern(bench, 0, 0x0F)
    await set_pattern(bench, 1, 0x0F)
    await insert(bench, rule(2, 0x07, 0x0F))
    assert bench.placement.locations[2][1] == 1, "a rule that does not cover group 0 goes to group 1"
    await delete(bench, 1)
    await set_pattern(bench, 0, 0x0F)
    bench.log("patterns change on empty groups only")
    await delete_all(bench)


async def swap_and_read(bench, field, entry):
    """Queue a range swap with an audit read of one entry right behind it"""
    table = TABLE_SRC_RANGE + field
    swap = bench.submit(Command(model.OP_RANGE_SWAP, {"field": field}))
    read = bench.submit(audit_command(model.OP_AUDIT_READ, table, entry))
    completion, _ = await bench.wait(swap)
    assert completion.status == model.STATUS_OK, f"range swap: status {completion.status}"
    completion, _ = await bench.wait(read)
    assert completion.status == model.STATUS_OK, f"audit read: status {completion.status}"
    return completion.data


@cocotb.test()
async def acl_ranges(dut):
    bench = await start(dut, seed=9)

    # Write the shadow, then swap it in and read it back right behind the swap
    for entry, (boundary, labels) in enumerate([(0, 1), (1024, 2), (49152, 4)]):
        fields = {"field": 1, "entry": entry, "valid": 1, "boundary": boundary, "labels": labels}
        await expect(bench, Command(model.OP_RANGE_WRITE, fields), model.STATUS_OK, "range write")
    completion, _ = await bench.run(audit_command(model.OP_AUDIT_READ, TABLE_DST_RANGE, 1))
    assert completion.data == 0, "a range write changed the active copy"
    data = await swap_and_read(bench, 1, 1)
    assert data == (2 | 1024 << 16 | 1 << 32), f"active entry {data:#x} right after the swap"
    completion, _ = await bench.run(audit_command(model.OP_AUDIT_READ, TABLE_SRC_RANGE, 1))
    assert completion.data == 0, "the swap changed the other field"

    # Swap the source field the same way
    fields = {"field": 0, "entry": 2, "valid": 1, "boundary": 8080, "labels": 8}
    await expect(bench, Command(model.OP_RANGE_WRITE, fields), model.STATUS_OK, "range write")
    data = await swap_and_read(bench, 0, 2)
    assert data == (8 | 8080 << 16 | 1 << 32), f"active entry {data:#x} right after the swap"
    await bench.settle()
    bench.log("range writes reach the shadow copy, and an audit read right behind a swap sees them")


@cocotb.test()
async def acl_writes_then_use(dut):
    bench = await start(dut, seed=11)
    placement = bench.placement

    # Queue a pattern write with an insert into its group right behind it
    entry = rule(5, 0x3C, 0xFF)
    pattern_status = placement.pattern(0, 0xF0)
    insert_status = placement.insert(entry)
    pattern_seq = bench.submit(pattern_command(0, 0xF0))
    insert_seq = bench.submit(insert_command(entry))
    completion, _ = await bench.wait(pattern_seq)
    assert completion.status == pattern_status, f"pattern write: status {completion.status}"
    completion, _ = await bench.wait(insert_seq)
    assert completion.status == insert_status, f"insert behind the pattern: status {completion.status}"
    await bench.settle()
    bench.check_tables()
    assert placement.locations[5][1] == 0, "the insert missed the group whose pattern was just written"
    assert bench.patterns_written.get(0) == 0xF0, "pattern not written"
    bench.log("an insert right behind a pattern write lands in that group")

    # Queue a range write, its swap and an audit read back to back
    fields = {"field": 0, "entry": 3, "valid": 1, "boundary": 443, "labels": 16}
    write_seq = bench.submit(Command(model.OP_RANGE_WRITE, fields))
    data = await swap_and_read(bench, 0, 3)
    completion, _ = await bench.wait(write_seq)
    assert completion.status == model.STATUS_OK, f"range write: status {completion.status}"
    assert data == (16 | 443 << 16 | 1 << 32), f"active entry {data:#x} right after write and swap"
    bench.log("a swap right behind a range write copies it, and a read right behind the swap sees it")
    await delete_all(bench)


@cocotb.test()
async def acl_bank_holdback(dut):
    bench = AclBench(dut, seed=12, load=0.97)
    await bench.start()
    rng = random.Random(1212)
    await set_pattern(bench, 0, 0xFF)
    await set_pattern(bench, 1, UNUSED_KEY_BIT)

    # Fill group 0 into cuckoo chains while the banks take a request on 3% of cycles
    for rule_id in range(56):
        await insert(bench, rule(rule_id, rng.getrandbits(8), 0xFF))
    await check_counts(bench)
    bench.log(f"56 inserts placed with banks busy on 97% of cycles, {bench.move_writes} move writes")
    await delete_all(bench)


@cocotb.test()
async def acl_reset_buffered(dut):
    bench = await start(dut, seed=13)
    rng = random.Random(1313)
    sequencer = dut.u_engine.u_sequencer

    # Hold the bucket banks busy during an insert until a planner read waits in the slot buffer
    for rule_id in range(12):
        await insert(bench, rule(rule_id, rng.getrandbits(8), 0xFF))
    bench.submit(insert_command(rule(20, rng.getrandbits(8), 0xFF)))
    for bank in range(1, 1 + 2 * bench.groups):
        bench.force_busy(bank, 400)
    for _ in range(400):
        await FallingEdge(dut.clk)
        if sequencer.u_slot_skid.skid_valid.value == 1:
            break
    assert sequencer.u_slot_skid.skid_valid.value == 1, "the slot buffer never filled"
    bench.log(f"slot buffer full at cycle {bench.cycle}, resetting")
    (seq,) = await bench.reset(commands=[pattern_command(0, 0xFF)])

    # Check the command presented through reset, then an insert into the cleared tables
    assert bench.placement.pattern(0, 0xFF) == model.STATUS_OK
    completion, _ = await bench.wait(seq)
    assert completion.status == model.STATUS_OK, f"pattern right after reset: status {completion.status}"
    await insert(bench, rule(7, 0x5A, 0xFF), "insert right after reset")
    await check_counts(bench)
    bench.log("reset drops the buffered requests, and the first command after it completes")
    await delete_all(bench)


@cocotb.test()
async def acl_change_rate(dut):
    bench = await start(dut, seed=10)
    rng = random.Random(1010)
    placement = bench.placement
    await set_pattern(bench, 0, 0xFFFF)
    await set_pattern(bench, 1, 0xFF00)

    # Run a random insert and delete mix with lookups on 83% of cycles
    cycles = []
    next_id = 0
    for _ in range(160):
        if placement.present and (rng.random() < 0.4 or len(placement.present) > 40):
            _, spent = await delete(bench, rng.choice(sorted(placement.present)))
        else:
            while next_id in placement.present or next_id in placement.pending:
                next_id = (next_id + 1) % placement.build.acl_rules
            _, spent = await insert(bench, rule(next_id, rng.getrandbits(16), 0xFFFF))
            next_id = (next_id + 1) % placement.build.acl_rules
        cycles.append(spent)
    mean = sum(cycles) / len(cycles)
    bench.log(f"rule change rate: mean {mean:.0f} cycles, max {max(cycles)} cycles over {len(cycles)} changes")
    assert max(cycles) <= CHANGE_TARGET_CYCLES, f"a change took {max(cycles)} cycles"
    await delete_all(bench)


def test_acl_engine():
    apl_sim.run(
        "apl_acl_engine_tb",
        "test_acl_engine",
        build="small",
        sources=[
            "dv/tests/unit/acl_engine/apl_acl_overflow_model.sv",
            "dv/tests/unit/acl_engine/apl_acl_engine_tb.sv",
        ],
        seed=3,
        name="acl_engine_small",
    )
