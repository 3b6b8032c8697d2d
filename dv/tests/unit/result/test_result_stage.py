"""Result stage unit tests"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(HERE), str(REPO / "dv"), str(REPO / "dv" / "model")]

import apl_sim  # noqa: E402
import result_stage as model  # noqa: E402
from result_bench import FOREIGN_TABLES, MAINT_READ, TABLE_NAMES, ResultBench  # noqa: E402

# From the result table read to tvalid on m_axis_res through an empty FIFO
OUTPUT_DELAY = 10
SEED = 20250611

NextHop = model.NextHop
Group = model.Group
Walk = model.Walk
Host = model.Host
Ext = model.Ext
Acl = model.Acl


# Tables for the directed cases

def load_directed(bench):
    """Write one table entry for every outcome and return the result pointers by name"""
    sizes = bench.sizes
    rng = bench.rng

    # Next hops, with ECMP members at 8 and up
    bench.write_next_hop(1, NextHop(0x11110001, model.ACTION_FORWARD, True))
    bench.write_next_hop(2, NextHop(0x22220002, model.ACTION_DROP, True))
    bench.write_next_hop(3, NextHop(0x33330003, model.ACTION_TRAP, True))
    bench.write_next_hop(4, NextHop(0x44440004, model.ACTION_FORWARD, False))
    bench.write_next_hop(5, NextHop(0x55550005, model.ACTION_FORWARD, True))
    bench.write_next_hop(6, NextHop(0x66660006, model.ACTION_FORWARD, True))
    bench.write_next_hop(7, NextHop(0x77770007, model.ACTION_FORWARD, True))
    for index in range(8, 72):
        bench.write_next_hop(index, NextHop(0xE0000000 | index, model.ACTION_FORWARD, True))
    bench.corrupt(model.TABLE_NEXT_HOP, 6, 2)
    bench.corrupt(model.TABLE_NEXT_HOP, 7, 1)

    def members(base, words, pool=range(8, 72)):
        for word in range(words):
            bench.write_buckets(base + word, [rng.choice(pool) for _ in range(8)])

    # Groups: narrow, wide, invalid, empty, broken descriptor, broken buckets, bad members
    bench.write_group(0, Group(bucket_base=0, members=3, wide=False, valid=True))
    members(0, 8)
    bench.write_group(1, Group(bucket_base=32, members=5, wide=True, valid=True))
    members(32, 32)
    bench.write_group(2, Group(bucket_base=64, members=3, wide=False, valid=False))
    members(64, 8)
    bench.write_group(3, Group(bucket_base=96, members=0, wide=False, valid=True))
    members(96, 8)
    bench.write_group(4, Group(bucket_base=128, members=2, wide=False, valid=True))
    members(128, 8)
    bench.corrupt(model.TABLE_GROUP, 4, 2)
    bench.write_group(5, Group(bucket_base=160, members=2, wide=False, valid=True))
    members(160, 8)
    for word in range(8):
        bench.corrupt(model.TABLE_BUCKET, 160 + word, 2)
    bench.write_group(6, Group(bucket_base=192, members=2, wide=False, valid=True))
    members(192, 8, pool=[4])
    bench.write_group(7, Group(bucket_base=224, members=4, wide=True, valid=True))
    members(224, 32)
    bench.corrupt(model.TABLE_GROUP, 7, 1)

    # Result words
    pointers = {
        "forward": (model.ROUTE_NEXT_HOP, 1),
        "drop": (model.ROUTE_NEXT_HOP, 2),
        "trap": (model.ROUTE_NEXT_HOP, 3),
        "next hop entry invalid": (model.ROUTE_NEXT_HOP, 4),
        "next hop broken": (model.ROUTE_NEXT_HOP, 6),
        "next hop corrected": (model.ROUTE_NEXT_HOP, 7),
        "group of 64": (model.ROUTE_GROUP, 0),
        "group of 256": (model.ROUTE_GROUP, 1),
        "descriptor invalid": (model.ROUTE_GROUP, 2),
        "zero members": (model.ROUTE_GROUP, 3),
        "group index out of range": (model.ROUTE_GROUP, sizes.ecmp_groups),
        "descriptor broken": (model.ROUTE_GROUP, 4),
        "buckets broken": (model.ROUTE_GROUP, 5),
        "bucket to invalid next hop": (model.ROUTE_GROUP, 6),
        "descriptor corrected": (model.ROUTE_GROUP, 7),
        "result word broken": (model.ROUTE_NEXT_HOP, 1),
        "result word corrected": (model.ROUTE_NEXT_HOP, 1),
    }
    if sizes.next_hop_depth < 1 << 16:
        pointers["next hop out of range"] = (model.ROUTE_NEXT_HOP, sizes.next_hop_depth)
    addresses = {}
    for address, (name, (kind, index)) in enumerate(pointers.items(), start=1):
        bench.write_route(address, kind, index)
        addresses[name] = address
    bench.corrupt(model.TABLE_RESULT, addresses["result word broken"], 2)
    bench.corrupt(model.TABLE_RESULT, addresses["result word corrected"], 1)
    return addresses


def directed_cases(bench, pointers):
    """(label, expected reason, walk, host, acl, ext) for every outcome of the precedence"""
    rng = bench.rng
    cases = []

    def walk(pointer=None, **fields):
        fields.setdefault("flow_hash", rng.getrandbits(16))
        fields.setdefault("epoch", rng.getrandbits(2))
        if pointer is not None:
            fields.update(route_hit=True, result_ptr=pointers[pointer])
        return Walk(**fields)

    def acl(action, **fields):
        fields.setdefault("rule_id", rng.getrandbits(13))
        fields.setdefault("policer_valid", True)
        fields.setdefault("policer", rng.getrandbits(12))
        fields.setdefault("counter_valid", True)
        fields.setdefault("counter", rng.getrandbits(14))
        return Acl(hit=True, action=action, **fields)

    def add(label, reason, walk_, host=None, acl_=None, ext=None):
        cases.append((label, reason, walk_, host or Host(), acl_ or Acl(), ext or Ext()))

    # Next hop and ECMP
    add("next hop forward", model.REASON_NEXT_HOP, walk("forward"))
    add("next hop drop", model.REASON_NEXT_HOP, walk("drop"))
    add("next hop trap", model.REASON_NEXT_HOP, walk("trap"))
    for _ in range(8):
        add("group of 64", model.REASON_NEXT_HOP, walk("group of 64"))
        add("group of 256", model.REASON_NEXT_HOP, walk("group of 256"))
    add("single-bit error in result word", model.REASON_NEXT_HOP, walk("result word corrected"))
    add("single-bit error in descriptor", model.REASON_NEXT_HOP, walk("descriptor corrected"))
    add("single-bit error in next hop", model.REASON_NEXT_HOP, walk("next hop corrected"))

    # Misses
    add("group index out of range", model.REASON_GROUP_INVALID, walk("group index out of range"))
    add("descriptor invalid", model.REASON_GROUP_INVALID, walk("descriptor invalid"))
    add("zero members", model.REASON_GROUP_INVALID, walk("zero members"))
    if "next hop out of range" in pointers:
        add("next hop out of range", model.REASON_NEXT_HOP_INVALID, walk("next hop out of range"))
    add("next hop entry invalid", model.REASON_NEXT_HOP_INVALID, walk("next hop entry invalid"))
    add("bucket to invalid next hop", model.REASON_NEXT_HOP_INVALID,
        walk("bucket to invalid next hop"))
    add("route miss", model.REASON_ROUTE_MISS, walk())
    add("bad VRF", model.REASON_BAD_VRF, walk("forward", bad_vrf=True))
    add("bad VRF with host hit", model.REASON_BAD_VRF, walk(bad_vrf=True), Host(hit=True, index=1))

    # Uncorrectable errors
    add("ECC from the walk", model.REASON_ECC, walk("forward", ecc_error=True))
    add("ECC from the host table", model.REASON_ECC, walk("forward"), Host(ecc_error=True))
    add("ECC from the ACL", model.REASON_ECC, walk("forward"), acl_=Acl(hit=True, ecc_error=True))
    add("ECC in result table", model.REASON_ECC, walk("result word broken"))
    add("ECC in group descriptor", model.REASON_ECC, walk("descriptor broken"))
    add("ECC in bucket pool", model.REASON_ECC, walk("buckets broken"))
    add("ECC in next-hop table", model.REASON_ECC, walk("next hop broken"))
    add("ECC beats ACL deny", model.REASON_ECC, walk("forward", ecc_error=True),
        acl_=acl(model.ACL_DENY))
    add("ECC on a bad VRF", model.REASON_ECC, walk(bad_vrf=True, ecc_error=True))

    # ACL verdicts
    add("ACL deny", model.REASON_ACL_DENY, walk("forward"), acl_=acl(model.ACL_DENY))
    add("ACL trap", model.REASON_ACL_TRAP, walk("forward"), acl_=acl(model.ACL_TRAP))
    add("ACL permit with policer and counter", model.REASON_NEXT_HOP, walk("forward"),
        acl_=acl(model.ACL_PERMIT))
    add("ACL permit without indices", model.REASON_NEXT_HOP, walk("drop"),
        acl_=acl(model.ACL_PERMIT, policer_valid=False, counter_valid=False))
    add("ACL redirect", model.REASON_NEXT_HOP, walk("forward"),
        acl_=acl(model.ACL_REDIRECT, redirect=5))
    add("ACL redirect on route miss", model.REASON_NEXT_HOP, walk(),
        acl_=acl(model.ACL_REDIRECT, redirect=2))
    add("ACL redirect on invalid group", model.REASON_NEXT_HOP, walk("descriptor invalid"),
        acl_=acl(model.ACL_REDIRECT, redirect=3))
    add("ACL redirect to invalid entry", model.REASON_NEXT_HOP_INVALID, walk("forward"),
        acl_=acl(model.ACL_REDIRECT, redirect=4))
    add("ACL redirect on bad VRF", model.REASON_BAD_VRF, walk(bad_vrf=True),
        acl_=acl(model.ACL_REDIRECT, redirect=5))
    add("ACL deny on bad VRF", model.REASON_ACL_DENY, walk(bad_vrf=True), acl_=acl(model.ACL_DENY))
    add("ACL trap on route miss", model.REASON_ACL_TRAP, walk(), acl_=acl(model.ACL_TRAP))
    add("ACL deny skips broken next hop", model.REASON_ACL_DENY, walk("next hop broken"),
        acl_=acl(model.ACL_DENY))
    add("ACL redirect skips broken next hop", model.REASON_NEXT_HOP, walk("next hop broken"),
        acl_=acl(model.ACL_REDIRECT, redirect=1))

    # Host hits
    add("host hit skips result table", model.REASON_NEXT_HOP, walk("result word broken"),
        Host(hit=True, kind=model.ROUTE_NEXT_HOP, index=2))
    add("host hit to a group", model.REASON_NEXT_HOP, walk("forward"),
        Host(hit=True, kind=model.ROUTE_GROUP, index=1))
    add("host hit to invalid group", model.REASON_GROUP_INVALID, walk(),
        Host(hit=True, kind=model.ROUTE_GROUP, index=3))

    # Long-prefix matches between the host table and the walk
    add("inline route skips result table", model.REASON_NEXT_HOP, walk("result word broken"),
        ext=Ext(inline_hit=True, kind=model.ROUTE_NEXT_HOP, index=2))
    add("inline route to a group", model.REASON_NEXT_HOP, walk(),
        ext=Ext(inline_hit=True, kind=model.ROUTE_GROUP, index=1))
    add("extension pointer beats the walk", model.REASON_NEXT_HOP, walk("result word broken"),
        ext=Ext(trie_hit=True, result_ptr=pointers["forward"]))
    add("extension pointer on a walk miss", model.REASON_NEXT_HOP, walk(),
        ext=Ext(trie_hit=True, result_ptr=pointers["group of 64"]))
    add("extension pointer to a broken word", model.REASON_ECC, walk("forward"),
        ext=Ext(trie_hit=True, result_ptr=pointers["result word broken"]))
    add("host hit beats the extension", model.REASON_NEXT_HOP, walk(),
        Host(hit=True, kind=model.ROUTE_NEXT_HOP, index=2),
        ext=Ext(trie_hit=True, result_ptr=pointers["result word broken"]))
    add("ECC from the extension", model.REASON_ECC, walk("forward"),
        ext=Ext(inline_hit=True, index=2, ecc_error=True))
    add("bad VRF with an inline route", model.REASON_BAD_VRF, walk(bad_vrf=True),
        ext=Ext(inline_hit=True, index=2))
    return cases


async def run_cases(bench, cases, gap):
    """Queue the cases with gap idle slots between them and check their intended outcomes"""
    slots = []
    for label, reason, walk, host, acl, ext in cases:
        slots.append((bench.lookup(walk, host, acl, label, ext), reason))
        bench.idle(gap)
    await bench.drain()
    for slot, reason in slots:
        got = slot.expected.reason
        assert got == reason, (
            f"case '{slot.lookup.label}' gives {model.REASON_NAMES[got]} in the model, "
            f"meant {model.REASON_NAMES[reason]}"
        )


# Random tables and lookups

def load_random(bench, next_hops=192, results=384, groups=12):
    """Fill part of every table at random and corrupt a few words of each"""
    rng = bench.rng
    sizes = bench.sizes
    next_hops = min(next_hops, sizes.next_hop_depth)
    groups = min(groups, sizes.ecmp_groups)
    actions = [model.ACTION_FORWARD] * 6 + [model.ACTION_DROP, model.ACTION_TRAP]

    def member():
        return rng.randrange(next_hops + 8)

    for index in range(next_hops):
        entry = NextHop(rng.getrandbits(32), rng.choice(actions), rng.random() < 0.9)
        bench.write_next_hop(index, entry)
    for index in range(groups):
        wide = rng.random() < 0.5
        group = Group(
            bucket_base=index * 32,
            members=rng.choice([0] + [rng.randrange(1, 64)] * 8),
            wide=wide,
            valid=rng.random() < 0.9,
        )
        bench.write_group(index, group)
        for word in range(32 if wide else 8):
            bench.write_buckets(group.bucket_base + word, [member() for _ in range(8)])
    for address in range(min(results, bench.result_depth)):
        if rng.random() < 0.35:
            bench.write_route(address, model.ROUTE_GROUP, rng.randrange(groups + 2))
        else:
            bench.write_route(address, model.ROUTE_NEXT_HOP, member())

    # Corrupt words the lookups will read, with one or two bits flipped
    for table, written, count in (
        (model.TABLE_RESULT, bench.tables.routes, 4),
        (model.TABLE_GROUP, bench.tables.groups, 2),
        (model.TABLE_BUCKET, bench.tables.pool, 8),
        (model.TABLE_NEXT_HOP, bench.tables.next_hops, 4),
    ):
        for number, address in enumerate(rng.sample(sorted(written), count)):
            bench.corrupt(table, address, 1 + number % 2)
    return next_hops, results, groups


def random_lookup(bench, next_hops, results, groups):
    rng = bench.rng
    walk = Walk(
        epoch=rng.getrandbits(2),
        flow_hash=rng.getrandbits(16),
        route_hit=rng.random() < 0.9,
        result_ptr=rng.randrange(results + 16) % bench.result_depth,
        bad_vrf=rng.random() < 0.04,
        ecc_error=rng.random() < 0.02,
    )
    kind = rng.choice([model.ROUTE_NEXT_HOP, model.ROUTE_GROUP])
    host = Host(
        hit=rng.random() < 0.12,
        kind=kind,
        index=rng.randrange(groups + 2 if kind == model.ROUTE_GROUP else next_hops + 8),
        ecc_error=rng.random() < 0.02,
    )
    ext_kind = rng.choice([model.ROUTE_NEXT_HOP, model.ROUTE_GROUP])
    ext_form = rng.random()
    ext = Ext(
        inline_hit=ext_form < 0.1,
        kind=ext_kind,
        index=rng.randrange(groups + 2 if ext_kind == model.ROUTE_GROUP else next_hops + 8),
        trie_hit=0.1 <= ext_form < 0.25,
        result_ptr=rng.randrange(results + 16) % bench.result_depth,
        ecc_error=rng.random() < 0.02,
    )
    acl = Acl(
        hit=rng.random() < 0.3,
        rule_id=rng.getrandbits(13),
        action=rng.getrandbits(2),
        redirect=rng.randrange(next_hops + 8),
        policer_valid=bool(rng.getrandbits(1)),
        policer=rng.getrandbits(12),
        counter_valid=bool(rng.getrandbits(1)),
        counter=rng.getrandbits(14),
        ecc_error=rng.random() < 0.02,
    )
    return walk, host, acl, "", ext


def offer(bench, count, load, space, foreign_tokens=0.0):
    """Queue count random lookups on about load of the slots, with foreign commit tokens"""
    rng = bench.rng
    for _ in range(count):
        while rng.random() > load:
            if rng.random() < foreign_tokens:
                bench.token(rng.choice(FOREIGN_TABLES))
            else:
                bench.idle()
        bench.lookup(*random_lookup(bench, *space))


class StallPattern:
    """Output ready that stays low for long runs, so the FIFO fills to its last credit"""

    def __init__(self, rng, low=(60, 240), high=(2, 30)):
        self.rng = rng
        self.low = low
        self.high = high
        self.ready = False
        self.left = 0

    def __call__(self):
        if self.left == 0:
            self.ready = not self.ready
            self.left = self.rng.randint(*(self.high if self.ready else self.low))
        self.left -= 1
        return self.ready


# Tests

@cocotb.test()
async def directed_outcomes(dut):
    """Every outcome of the precedence, alone, back to back and under backpressure"""
    bench = await ResultBench.start(dut, SEED, cycle_limit=20000)
    pointers = load_directed(bench)
    bench.set_miss(model.ACTION_TRAP, 0xA5A50001)
    cases = directed_cases(bench, pointers)
    bench.log.info(f"{len(cases)} directed cases, one at a time")
    await run_cases(bench, cases, gap=12)

    bench.log.info("directed cases back to back")
    bench.set_miss(model.ACTION_FORWARD, 0x5A5A0002)
    await run_cases(bench, directed_cases(bench, pointers), gap=0)

    bench.log.info("directed cases with random output backpressure")
    bench.ready_policy = lambda: bench.rng.random() < 0.4
    await run_cases(bench, directed_cases(bench, pointers), gap=0)
    bench.report()
    for reason, count in enumerate(bench.reasons):
        assert count, f"no {model.REASON_NAMES[reason]} result"


@cocotb.test()
async def ecmp_buckets(dut):
    """Groups of 64 and 256 buckets pick the bucket from the low flow hash bits"""
    bench = await ResultBench.start(dut, SEED + 1, cycle_limit=20000)
    rng = bench.rng
    for index in range(64):
        bench.write_next_hop(index, NextHop(0xC0000000 | index, model.ACTION_FORWARD, True))
    narrow = Group(bucket_base=40, members=7, wide=False, valid=True)
    wide = Group(bucket_base=96, members=11, wide=True, valid=True)
    last = bench.sizes.ecmp_groups - 1
    bench.write_group(2, narrow)
    bench.write_group(last, wide)
    for word in range(32):
        bench.write_buckets(narrow.bucket_base + word, [rng.randrange(64) for _ in range(8)])
        bench.write_buckets(wide.bucket_base + word, [rng.randrange(64) for _ in range(8)])
    bench.write_route(1, model.ROUTE_GROUP, 2)
    bench.write_route(2, model.ROUTE_GROUP, last)

    covered = {64: set(), 256: set()}
    bench.ready_policy = lambda: rng.random() < 0.7
    for count in range(3000):
        flow_hash = rng.getrandbits(16)
        if count % 2:
            bench.lookup(Walk(route_hit=True, result_ptr=1, flow_hash=flow_hash))
            covered[64].add(flow_hash & 0x3F)
        elif count % 4:
            bench.lookup(Walk(route_hit=True, result_ptr=2, flow_hash=flow_hash))
            covered[256].add(flow_hash & 0xFF)
        else:
            host = Host(hit=True, kind=model.ROUTE_GROUP, index=last)
            bench.lookup(Walk(flow_hash=flow_hash), host)
            covered[256].add(flow_hash & 0xFF)
    await bench.drain()
    bench.report()
    bench.log.info(f"buckets covered: {len(covered[64])} of 64, {len(covered[256])} of 256")
    assert len(covered[64]) == 64 and len(covered[256]) == 256


@cocotb.test()
async def ecmp_member_counts(dut):
    """Groups of one member, three members and a member in every bucket, with flow hashes that
    differ only in the bits the bucket choice ignores"""
    bench = await ResultBench.start(dut, SEED + 5, cycle_limit=20000)
    rng = bench.rng
    for index in range(bench.sizes.next_hop_depth):
        bench.write_next_hop(index, NextHop(0xB0000000 | index, model.ACTION_FORWARD, True))

    # Fill the buckets as a create of these members would, bucket b to member b mod m
    cases = [
        ("one member", Group(bucket_base=0, members=1, wide=False, valid=True), [7]),
        ("three members", Group(bucket_base=8, members=3, wide=False, valid=True), [20, 9, 31]),
        ("64 members", Group(bucket_base=16, members=64, wide=False, valid=True), list(range(64, 128))),
        ("256 members", Group(bucket_base=32, members=256, wide=True, valid=True), list(range(256))),
    ]
    for number, (label, group, members) in enumerate(cases):
        buckets = 256 if group.wide else 64
        owners = [members[bucket % len(members)] for bucket in range(buckets)]
        bench.write_group(number, group)
        for word in range(buckets // 8):
            bench.write_buckets(group.bucket_base + word, owners[8 * word : 8 * word + 8])
        bench.write_route(number + 1, model.ROUTE_GROUP, number)

    # Look each bucket up twice, the second time with every ignored hash bit changed
    checks = []
    for number, (label, group, members) in enumerate(cases):
        used = 8 if group.wide else 6
        for bucket in range(256 if group.wide else 64):
            ignored = rng.randrange(1, 1 << (16 - used)) << used
            expected = members[bucket % len(members)]
            for flow_hash in (bucket, bucket | ignored):
                walk = Walk(route_hit=True, result_ptr=number + 1, flow_hash=flow_hash)
                checks.append((label, flow_hash, expected, bench.lookup(walk, label=label)))
    await bench.drain()
    for label, flow_hash, expected, slot in checks:
        got = slot.expected
        assert got.reason == model.REASON_NEXT_HOP and got.next_hop == expected, (
            f"{label}, flow hash {flow_hash:#06x}: model gives {got}, specification next hop {expected}"
        )
    bench.report()
    bench.log.info(f"{len(checks)} lookups on groups of 1, 3, 64 and 256 members")


@cocotb.test()
async def random_backpressure(dut):
    """Random tables and lookups at 83% load under open, random and stalling output"""
    bench = await ResultBench.start(dut, SEED + 2, cycle_limit=200000)
    rng = bench.rng
    space = load_random(bench)
    phases = [
        ("open output", lambda: True),
        ("random output ready", lambda: rng.random() < 0.55),
        ("long output stalls", StallPattern(rng)),
        ("ready one cycle in eight", lambda: rng.random() < 0.125),
    ]
    for number, (name, policy) in enumerate(phases):
        bench.set_miss(rng.choice([model.ACTION_FORWARD, model.ACTION_DROP, model.ACTION_TRAP]),
                       rng.getrandbits(32))
        bench.ready_policy = policy
        stalls = bench.credit_stalls
        bench.log.info(f"phase {number + 1}: {name}")
        offer(bench, 1500, load=0.83, space=space, foreign_tokens=0.05)
        await bench.drain()
        if number == 0:
            assert bench.credit_stalls == stalls, "credits ran out with the output open"
            assert min(bench.latencies) == OUTPUT_DELAY, f"shortest latency {min(bench.latencies)}"
    bench.report()
    assert bench.received == bench.issued
    assert bench.max_outstanding == 64, "the FIFO never reached its last credit"
    assert bench.ext_carries and bench.ext_wraps, "no extension pointer carried out of its offset"
    for reason, count in enumerate(bench.reasons):
        assert count, f"no {model.REASON_NAMES[reason]} result"


@cocotb.test()
async def commit_tokens(dut):
    """A token for each table changes exactly the lookups that enter behind it"""
    bench = await ResultBench.start(dut, SEED + 3, cycle_limit=40000)
    rng = bench.rng

    # Next hops 0 to 31, two groups with their buckets, routes to each
    for index in range(32):
        bench.write_next_hop(index, NextHop(0xD0000000 | index, model.ACTION_FORWARD, True))
    old_group = Group(bucket_base=0, members=3, wide=False, valid=True)
    new_group = Group(bucket_base=32, members=9, wide=True, valid=True)
    bench.write_group(1, old_group)
    for word in range(32):
        bench.write_buckets(word, [rng.randrange(16) for _ in range(8)])
        bench.write_buckets(32 + word, [16 + rng.randrange(16) for _ in range(8)])
    bench.write_route(10, model.ROUTE_NEXT_HOP, 3)
    bench.write_route(11, model.ROUTE_GROUP, 1)

    def stream(pointer, count):
        for _ in range(count):
            host = Host(hit=True, kind=model.ROUTE_GROUP, index=1) if rng.random() < 0.1 else None
            walk = Walk(route_hit=True, result_ptr=pointer, flow_hash=rng.getrandbits(16))
            bench.lookup(walk, host)

    def commit_of(table, address, value):
        return lambda: bench.tables.store(table, address, value)

    trapping = NextHop(0x7777AAAA, model.ACTION_TRAP, True)
    changes = [
        ("result table", model.TABLE_RESULT, 10, (model.ROUTE_NEXT_HOP, 7), 10),
        ("group descriptor", model.TABLE_GROUP, 1, new_group, 11),
        ("bucket pool", model.TABLE_BUCKET, 0, [30] * 8, 11),
        ("next-hop table", model.TABLE_NEXT_HOP, 7, trapping, 10),
    ]
    for number, (name, table, address, value, pointer) in enumerate(changes):
        if table == model.TABLE_BUCKET:
            bench.write_group(1, old_group)
        bench.log.info(f"commit {number + 1}: {name} word {address}")
        word = model.encode(table, value)
        await bench.stage_commit(table, address, word)

        before = bench.commits_seen[table]
        bench.ready_policy = lambda: rng.random() < 0.8
        stream(pointer, 40)
        bench.token(table, commit_of(table, address, value))
        stream(pointer, 40)
        await bench.drain()
        assert bench.commits_seen[table] == before + 1, f"{name} did not commit once"
        assert int(getattr(dut, f"{TABLE_NAMES[table]}_staged").value) == 0

        # Read the committed word back through the maintenance port
        count = len(bench.responses[table])
        tag = bench.maint(table, MAINT_READ, address)
        while len(bench.responses[table]) == count:
            await FallingEdge(dut.clk)
        op, rsp_tag, data = bench.responses[table][-1]
        assert (op, rsp_tag, data) == (MAINT_READ, tag, word), f"{name} read back {data:#x}"

    # All four tokens in flight at once, each behind the commit before it
    bench.log.info("four commits in flight together")
    bench.write_route(12, model.ROUTE_NEXT_HOP, 9)
    bench.write_group(1, old_group)
    final = NextHop(0x12345678, model.ACTION_DROP, True)
    staged = [
        (model.TABLE_RESULT, 12, (model.ROUTE_GROUP, 1)),
        (model.TABLE_GROUP, 1, new_group),
        (model.TABLE_BUCKET, 40, [8] * 8),
        (model.TABLE_NEXT_HOP, 8, final),
    ]
    for table, address, value in staged:
        await bench.stage_commit(table, address, model.encode(table, value))
    stream(12, 20)
    for table, address, value in staged:
        bench.token(table, commit_of(table, address, value))
        stream(12, 3)
    stream(12, 40)
    await bench.drain()
    bench.report()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic drops every lookup in flight, and the first cycle after it works"""
    bench = await ResultBench.start(dut, SEED + 4, cycle_limit=60000, resets=2)
    rng = bench.rng
    space = load_random(bench)
    first = []

    def after_reset():
        # Only lookups that read no table are defined while the init sweep runs
        first.append(bench.lookup(Walk(bad_vrf=True), label="bad VRF after reset"))
        first.append(bench.lookup(Walk(), label="route miss after reset"))
        first.append(bench.lookup(Walk(route_hit=True, ecc_error=True), label="ECC after reset"))
        deny = Acl(hit=True, action=model.ACL_DENY)
        first.append(bench.lookup(Walk(), acl=deny, label="deny after reset"))
        bench.maint(model.TABLE_RESULT, MAINT_READ, 5)

    for round_ in range(2):
        bench.ready_policy = lambda: rng.random() < 0.6
        offer(bench, 400, load=0.83, space=space)
        for _ in range(300 + 50 * round_):
            await FallingEdge(dut.clk)
        in_flight = len(bench.expected)
        bench.log.info(f"reset {round_ + 1} with {in_flight} results outstanding")
        assert in_flight
        count = len(bench.responses[model.TABLE_RESULT])
        await bench.reset(3 + round_, after_reset)
        await bench.drain()
        bench.clear_tables()
        await bench.wait_init()
        while len(bench.responses[model.TABLE_RESULT]) == count:
            await FallingEdge(dut.clk)
        assert bench.responses[model.TABLE_RESULT][-1][2] == 0, "init left a word nonzero"
        assert first[0].cycle == bench.reset_end + 1, "no lookup in the first cycle after reset"
        assert all(slot.expected is not None for slot in first)
        first.clear()

        bench.log.info("reload and run after reset")
        space = load_random(bench)
        offer(bench, 400, load=0.83, space=space)
        await bench.drain()
    bench.report()


# Build and run

# Run the random traffic on the smallest and largest builds and the reset on the small one only,
# because the 1/16-scale depths lie between the two and only lengthen the init sweeps
BUILD_TESTS = {
    "small": None,
    "scale16": ["directed_outcomes", "ecmp_buckets", "ecmp_member_counts", "commit_tokens"],
}


@pytest.mark.parametrize("build", list(BUILD_TESTS))
def test_result_stage(build):
    apl_sim.run(
        "apl_result_tb",
        "test_result_stage",
        build=build,
        sources=["dv/tests/unit/result/apl_result_tb.sv"],
        seed=SEED,
        name=f"result_{build}",
        testcase=BUILD_TESTS[build],
    )


def test_result_stage_default():
    apl_sim.run(
        "apl_result_tb",
        "test_result_stage",
        build="default",
        sources=["dv/tests/unit/result/apl_result_tb.sv"],
        seed=SEED,
        name="result_default",
        testcase=["directed_outcomes", "random_backpressure", "commit_tokens"],
    )
