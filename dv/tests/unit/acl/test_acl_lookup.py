"""ACL lookup unit tests"""

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(HERE), str(REPO / "dv")]

import acl_lookup_model as model  # noqa: E402
import apl_sim  # noqa: E402
from acl_bench import (  # noqa: E402
    ECC_CLEAN,
    ECC_CORRECTED,
    MAINT_READ,
    MAINT_STAGE,
    MAINT_WRITE,
    SOURCE_LOOKUP,
    SOURCE_SCRUB,
    AclBench,
)

SEED = 20261220
BANK_READ_LATENCY = 2


# Rule sets

def random_bits(rng, count):
    bits = 0
    for _ in range(count):
        bits |= 1 << rng.randrange(model.KEY_BITS)
    return bits


def random_action(rng):
    return model.Action(
        action=rng.randrange(4),
        redirect=rng.randrange(1 << 16),
        policer=rng.randrange(1 << 12),
        policer_valid=rng.randrange(2),
        counter=rng.randrange(1 << 14),
        counter_valid=rng.randrange(2),
    )


async def set_patterns(bench):
    for group in range(bench.groups):
        await bench.write_pattern(group, random_bits(bench.rng, 8))


def rule_for(bench, rule_id, prio, key, group):
    pattern = bench.patterns[group] if group is not None else 0
    mask = pattern | random_bits(bench.rng, 24)
    return model.Rule(rule_id, prio, mask, key & mask)


def free_slot(bench, group, table, rule):
    port = bench.bucket_port_table(group, table)
    slots = bench.buckets_image[(port, bench.home(group, table, rule.value))]
    for index, occupant in enumerate(slots):
        if occupant is None:
            return index
    return None


async def load_clusters(bench, clusters, commit=True):
    """Rules that share a base key, one in each bucket table and one in the overflow array"""
    rng = bench.rng
    bases = []
    rule_id = 1
    for cluster in range(clusters):
        base = rng.getrandbits(model.KEY_BITS)
        bases.append(base)
        for port in range(bench.tables):
            group, table = divmod(port, 2)
            rule = rule_for(bench, rule_id, rng.randrange(1, 4), base, group)
            slot = free_slot(bench, group, table, rule)
            if slot is None:
                continue
            await bench.place(rule, random_action(rng), group, table, slot, commit)
            rule_id += 1
        if cluster < bench.geometry["overflow"]:
            rule = rule_for(bench, rule_id, rng.randrange(1, 4), base, None)
            await bench.place_overflow(rule, random_action(rng), cluster, commit)
            rule_id += 1
    await bench.settle()
    return bases


def traffic(bench, bases, count, load=0.83):
    """Keys near the cluster bases and random keys, with random gaps"""
    rng = bench.rng
    for _ in range(count):
        while rng.random() > load:
            bench.idle()
        choice = rng.random()
        if choice < 0.5:
            key = rng.choice(bases)
        elif choice < 0.8:
            key = rng.choice(bases) ^ random_bits(rng, 2)
        else:
            key = rng.getrandbits(model.KEY_BITS)
        bench.lookup(key)


async def inject(bench, table_id, address, lane, flips):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.inject_valid.value = 1
    dut.inject_table.value = table_id
    dut.inject_addr.value = address
    dut.inject_lane.value = lane
    dut.inject_flip_count.value = flips
    while True:
        await FallingEdge(dut.clk)
        if int(dut.inject_done.value):
            break
    skipped = int(dut.inject_skipped.value)

    # Drop the request in the cycle after done
    await FallingEdge(dut.clk)
    dut.inject_valid.value = 0
    await FallingEdge(dut.clk)
    assert not skipped, f"injection into table {table_id} address {address} was skipped"


# Tests

@cocotb.test()
async def acl_match_priority(dut):
    """Every group, both tables and the overflow array, with ties, against the linear scan"""
    bench = await AclBench.start(dut, SEED)
    await set_patterns(bench)
    bases = await load_clusters(bench, 8)
    bench.log.info(f"{len(bench.visible)} rules placed")

    # Tie on priority across tables, settled by the rule ID
    base = bases[0]
    for port in range(bench.tables):
        group, table = divmod(port, 2)
        rule = rule_for(bench, bench.geometry["rules"] - 1 - port, 0, base, group)
        slot = free_slot(bench, group, table, rule)
        if slot is not None:
            await bench.place(rule, random_action(bench.rng), group, table, slot)
    await bench.settle()

    traffic(bench, bases, 1500)
    await bench.settle()
    assert bench.hits > 500, f"only {bench.hits} hits"
    bench.report("match and priority")


@cocotb.test()
async def acl_commit_visibility(dut):
    """A lookup entering after the token sees the commit, one entering before does not"""
    bench = await AclBench.start(dut, SEED + 1)
    rng = bench.rng
    await set_patterns(bench)
    bases = await load_clusters(bench, 4)

    # Commit into each bucket table, the overflow array and the rule table under traffic
    key = rng.getrandbits(model.KEY_BITS)
    rule_id = bench.geometry["rules"] - 1
    for port in range(bench.tables):
        group, table = divmod(port, 2)
        traffic(bench, [key], 40)
        rule = rule_for(bench, rule_id - port, 0, key, group)
        slot = free_slot(bench, group, table, rule)
        assert slot is not None
        await bench.place(rule, random_action(rng), group, table, slot)
        traffic(bench, [key], 40)
        await bench.settle()

    traffic(bench, [key], 40)
    rule = rule_for(bench, rule_id - bench.tables, 0, key, None)
    await bench.place_overflow(rule, random_action(rng), bench.geometry["overflow"] - 1)
    traffic(bench, [key], 40)
    await bench.settle()

    # Change the winner's action in the rule table by a staged commit
    winner = model.resolve(bench.visible, bench.actions, key, bench.default_action).rule_id
    action = model.Action(model.DENY, policer=5, policer_valid=1)
    traffic(bench, [key], 40)
    word = model.rule_word(action, 0)

    def show():
        bench.actions[winner] = action

    await bench.commit_word(bench.rule_port, model.TABLE_RULE, winner, word, show)
    traffic(bench, [key] + bases, 60)
    await bench.settle()
    bench.report("commit visibility")


@cocotb.test()
async def acl_ecc_errors(dut):
    """Double-bit errors in a bucket word and in the rule table trap the lookups that read them"""
    bench = await AclBench.start(dut, SEED + 2)
    rng = bench.rng
    await set_patterns(bench)
    bases = await load_clusters(bench, 6)
    key = bases[0]

    # Double-bit error in the key's bucket of the last table
    port = bench.tables - 1
    group, table = divmod(port, 2)
    bucket = bench.home(group, table, key)
    await inject(bench, model.TABLE_BUCKET0 + port, bucket, rng.randrange(21), 2)
    bench.corrupt.add((port, bucket))
    bench.errors.clear()
    traffic(bench, bases, 200)
    await bench.settle()
    assert bench.ecc_results > 0, "no lookup read the corrupted bucket"
    logged = [e for e in bench.errors if e["bank"] == port + 1 and e["source"] == SOURCE_LOOKUP]
    assert logged and all(e["double"] and e["addr"] == bucket for e in logged), bench.errors

    # Rewrite the word, which clears the error
    await bench.write_word(port, bucket, model.bucket_word(bench.buckets_image[(port, bucket)]))
    bench.corrupt.clear()

    # Double-bit error in the winning rule's entry
    winner = model.resolve(bench.visible, bench.actions, key, bench.default_action)
    assert winner.hit
    await inject(bench, model.TABLE_RULE, winner.rule_id, 0, 2)
    bench.corrupt.add((bench.rule_port, winner.rule_id))
    bench.errors.clear()
    before = bench.ecc_results
    traffic(bench, bases, 200)
    await bench.settle()
    assert bench.ecc_results > before, "no lookup read the corrupted rule entry"
    logged = [e for e in bench.errors if e["bank"] == 0 and e["source"] == SOURCE_LOOKUP]
    assert logged and all(e["double"] and e["addr"] == winner.rule_id for e in logged), bench.errors
    await bench.write_word(bench.rule_port, winner.rule_id, model.rule_word(winner.action))
    bench.corrupt.clear()

    # Single-bit errors are corrected on the way
    await inject(bench, model.TABLE_BUCKET0, bench.home(0, 0, key), 3, 1)
    await inject(bench, model.TABLE_RULE, winner.rule_id, 0, 1)
    traffic(bench, bases, 200)
    await bench.settle()
    bench.report("ECC errors")


@cocotb.test()
async def acl_scrub_audit(dut):
    """Audit reads return the whole wide word, and the scrubber corrects a single-bit error"""
    bench = await AclBench.start(dut, SEED + 3)
    await set_patterns(bench)
    await load_clusters(bench, 4, commit=False)

    # Read back every bucket word and overflow entry
    for (port, index), slots in bench.buckets_image.items():
        data, ecc = await bench.read_word(port, index)
        assert ecc == ECC_CLEAN
        assert data == model.bucket_word(slots), f"bucket table {port} word {index}"
    for entry, rule in enumerate(bench.overflow_image):
        data, ecc = await bench.read_word(bench.overflow_port, entry)
        assert ecc == ECC_CLEAN
        assert data == model.slot_word(rule), f"overflow entry {entry}"

    # Flip one bit in the last lane of a used bucket word
    (port, index), slots = next((k, v) for k, v in bench.buckets_image.items() if any(v))
    await inject(bench, model.TABLE_BUCKET0 + port, index, 23, 1)
    data, ecc = await bench.read_word(port, index)
    assert ecc == ECC_CORRECTED and data == model.bucket_word(slots)

    # Let the scrubber find and rewrite it
    bench.errors.clear()
    bench.dut.scrub_interval.value = 2
    for _ in range(20 * bench.buckets):
        await FallingEdge(bench.dut.clk)
        if any(e["bank"] == port + 1 and e["source"] == SOURCE_SCRUB for e in bench.errors):
            break
    scrubbed = [e for e in bench.errors if e["bank"] == port + 1 and e["source"] == SOURCE_SCRUB]
    assert scrubbed and scrubbed[0]["addr"] == index and not scrubbed[0]["double"], bench.errors
    for _ in range(8):
        await FallingEdge(bench.dut.clk)
    bench.dut.scrub_interval.value = 0
    await bench.settle()
    data, ecc = await bench.read_word(port, index)
    assert ecc == ECC_CLEAN and data == model.bucket_word(slots)
    bench.report("scrub and audit")


@cocotb.test()
async def acl_reset_in_traffic(dut):
    """Reset in mid-traffic drops the lookups in flight and clears every table"""
    bench = await AclBench.start(dut, SEED + 4)
    await set_patterns(bench)
    bases = await load_clusters(bench, 4)
    traffic(bench, bases, 100, load=1.0)
    for _ in range(40):
        await FallingEdge(bench.dut.clk)

    await bench.reset(3)
    assert int(bench.dut.maint_req_ready.value) == 0, "maintenance ready right after reset"
    await bench.wait_init()

    # The first lookup after init misses, and every word reads back empty
    hits = bench.hits
    traffic(bench, bases, 100, load=1.0)
    await bench.settle()
    assert bench.hits == hits, "a lookup hit after reset"
    for port in range(bench.tables):
        data, _ = await bench.read_word(port, bench.home(port // 2, port % 2, bases[0]))
        assert data == 0
    data, _ = await bench.read_word(bench.overflow_port, 0)
    assert data == 0
    bench.report("reset in traffic")


@cocotb.test()
async def acl_answer_chain(dut):
    """Slot answers take one more cycle for every group behind the answering bank, and a reset
    clears the answers still in the chain"""
    bench = await AclBench.start(dut, SEED + 6)
    await set_patterns(bench)
    bases = await load_clusters(bench, 2)

    # Read every bucket table and the overflow array, and time each answer from its grant
    for port in list(range(bench.tables)) + [bench.overflow_port]:
        behind = bench.groups if port == bench.overflow_port else bench.groups - port // 2
        expected = BANK_READ_LATENCY + behind
        request = bench.maint(port, MAINT_READ, 0)
        while request.response is None:
            await FallingEdge(dut.clk)
        latency = request.answered - request.granted
        assert latency == expected, f"port {port} answered after {latency} cycles, expected {expected}"
    bench.log.info(f"slot answers after {BANK_READ_LATENCY} cycles plus one a group behind the bank")

    # Reset while an overflow answer is in the chain, and see no answer come out
    request = bench.maint(bench.overflow_port, MAINT_READ, 0)
    while not request.granted:
        await FallingEdge(dut.clk)
    for _ in range(BANK_READ_LATENCY + 1):
        await FallingEdge(dut.clk)
    await bench.reset(1)
    for _ in range(BANK_READ_LATENCY + bench.groups + 2):
        assert int(dut.maint_rsp_valid.value) == 0, "an answer left the chain after reset"
        await FallingEdge(dut.clk)
    await bench.wait_init()

    # Read the cleared overflow array right after init
    data, _ = await bench.read_word(bench.overflow_port, 0)
    assert data == 0, "overflow entry not cleared by reset"
    traffic(bench, bases, 50)
    await bench.settle()
    bench.report("answer chain")


@cocotb.test()
async def acl_slot_bank_range(dut):
    """A slot request to a bank index past the overflow array is never ready"""
    bench = await AclBench.start(dut, SEED + 5)
    banks = bench.tables + 1
    indices = 1 << (banks - 1).bit_length()

    # Take the overflow array's ready as the reference, then every index past it
    for port in [bench.overflow_port] + list(range(bench.overflow_port + 1, indices + 1)):
        dut.maint_select.value = port
        for _ in range(4):
            await FallingEdge(dut.clk)
            ready = int(dut.maint_req_ready.value)
            if port == bench.overflow_port:
                assert ready == 1, "overflow array not ready while idle"
            else:
                assert ready == 0, f"slot bank {port - 1} past the overflow array is ready"
    bench.log.info(f"slot bank indices {banks} to {indices - 1} never ready")
    dut.maint_select.value = 0


@cocotb.test()
async def acl_ties_and_wildcards(dut):
    """Equal priorities across groups and the overflow array, wildcard and exact rules, and a
    winner committed and removed between back-to-back lookups"""
    bench = await AclBench.start(dut, SEED + 6)
    rng = bench.rng
    ones = model.KEY_MASK

    # Give group 0 a pattern and leave group 1 empty, so every key shares its home buckets
    await bench.write_pattern(0, random_bits(rng, 8))
    await bench.write_pattern(1, 0)
    key = rng.getrandbits(model.KEY_BITS)
    exact_key = rng.getrandbits(model.KEY_BITS)
    action = {rule_id: random_action(rng) for rule_id in range(bench.geometry["rules"])}

    def rule(rule_id, prio, mask, value=key):
        return model.Rule(rule_id, prio, mask, value & mask)

    def rules_and_slots():
        mask0 = bench.patterns[0] | random_bits(rng, 16)
        return [
            ("group 0, table 0", rule(10, 7, mask0), 0, 0, 0),
            ("group 0, table 1", rule(5, 7, mask0), 0, 1, 0),
            ("group 1, table 0", rule(9, 7, random_bits(rng, 16)), 1, 0, 0),
            ("overflow", rule(3, 7, random_bits(rng, 16)), None, None, 0),
            ("group 1, table 1", rule(0, 7, random_bits(rng, 16)), 1, 1, 0),
            ("overflow, better priority, last rule ID", rule(63, 6, random_bits(rng, 16)), None, None, 1),
            ("wildcard at the worst priority", rule(1, 0xFFFF, 0), 1, 0, 1),
            ("exact key at the worst priority", rule(2, 0xFFFF, ones, exact_key), None, None, 2),
        ]

    async def step(label, keys):
        traffic(bench, keys, 60, load=1.0)
        await bench.settle()
        outcome = model.resolve(bench.visible, bench.actions, key, bench.default_action)
        bench.log.info(f"{label}: key wins rule {outcome.rule_id if outcome.hit else 'none'}")

    # Add the rules one by one, each tie settled by the lower rule ID
    keys = [key, exact_key, rng.getrandbits(model.KEY_BITS)]
    for label, new_rule, group, table, slot in rules_and_slots():
        if group is None:
            await bench.place_overflow(new_rule, action[new_rule.rule_id], slot)
        else:
            await bench.place(new_rule, action[new_rule.rule_id], group, table, slot)
        await step(label, keys)
    winner = model.resolve(bench.visible, bench.actions, key, bench.default_action)
    assert winner.hit and winner.rule_id == 63, f"winner {winner}"
    for other, expected in ((exact_key, 1), (rng.getrandbits(model.KEY_BITS), 1)):
        outcome = model.resolve(bench.visible, bench.actions, other, bench.default_action)
        assert outcome.rule_id == expected, f"key {other:#x} wins {outcome}, expected rule {expected}"

    # Commit the removal of each winner between back-to-back lookups of its key
    for rule_id in (63, 0, 3, 5, 9, 10):
        entry = next((index for index, r in enumerate(bench.overflow_image) if r and r.rule_id == rule_id), None)
        if entry is not None:
            port, address, table_id, data = bench.overflow_port, entry, model.TABLE_OVERFLOW, 0

            def show(entry=entry):
                bench.overflow_image[entry] = None
                bench._refresh()
        else:
            (port, address), slots = next(
                (place, slots) for place, slots in bench.buckets_image.items()
                if any(r and r.rule_id == rule_id for r in slots)
            )
            image = [None if r is not None and r.rule_id == rule_id else r for r in slots]
            table_id, data = model.TABLE_BUCKET0 + port, model.bucket_word(image)

            def show(place=(port, address), image=image):
                bench.buckets_image[place] = image
                bench._refresh()

        for request in bench.requests_of(port, MAINT_STAGE, address, data):
            while request.response is None:
                await FallingEdge(dut.clk)
        for _ in range(30):
            bench.lookup(key)
        bench.token(table_id, show)
        for _ in range(30):
            bench.lookup(key)
        await bench.settle()
        outcome = model.resolve(bench.visible, bench.actions, key, bench.default_action)
        bench.log.info(f"rule {rule_id} removed between lookups: key wins rule {outcome.rule_id}")
    assert model.resolve(bench.visible, bench.actions, key, bench.default_action).rule_id == 1
    bench.report("ties and wildcards")


# Runner

@pytest.mark.parametrize("build", ["small"])
def test_acl_lookup(build):
    os.environ["APL_ACL_BUILD"] = build
    apl_sim.run(
        "apl_acl_lookup_tb",
        "test_acl_lookup",
        build=build,
        sources=["dv/tests/unit/acl/apl_acl_lookup_tb.sv"],
        seed=SEED,
    )
