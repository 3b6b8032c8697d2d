"""Reference model against hand-worked cases"""

import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2] / "model")]

import apl_model as model  # noqa: E402
from apl_model import IPV4, IPV6, EcmpGroup, NextHop, Registers, Request  # noqa: E402


def test_hash_check_values():
    print("model: CRC check values")
    assert model.crc32(b"123456789") == 0x0376E6E7
    assert model.crc32c(b"123456789") == 0xFABBF0EA
    assert model.crc32(bytes(40)) == 0x7243C868
    assert model.crc32c(bytes(40)) == 0x44120565
    assert model.crc32(bytes(18)) == 0x4D0C2719
    assert model.crc32c(bytes(18)) == 0xDB4C5B6C


def test_ecmp_reassignment():
    print("model: ECMP create, add, remove and swap on 64 buckets")
    group = EcmpGroup.create(64, [10, 20, 30])
    assert group.buckets == tuple([10, 20, 30][bucket % 3] for bucket in range(64))

    # Add takes 16 buckets: first from 10, then round robin 10, 20, 30 from the top
    group = group.add(40)
    expected = [[10, 20, 30][bucket % 3] for bucket in range(48)] + [40] * 16
    assert group.buckets == tuple(expected)

    # Remove hands 20's buckets in ascending order to 10, 30, 40 in turn
    group = group.remove(20)
    for step, bucket in enumerate(range(1, 48, 3)):
        expected[bucket] = [10, 30, 40][step % 3]
    assert group.buckets == tuple(expected)
    assert group.counts() == {10: 22, 30: 21, 40: 21}

    group = group.swap(30, 50)
    assert group.buckets == tuple(50 if member == 30 else member for member in expected)


def lookup_model():
    tables = model.Model("small")
    state = tables.tables()
    state = state.with_route(0, IPV4, 0, 0, (model.KIND_NEXT_HOP, 1))
    state = state.with_route(0, IPV4, 0x0A000000, 8, (model.KIND_NEXT_HOP, 2))
    state = state.with_route(0, IPV4, 0x0A010200, 24, (model.KIND_GROUP, 3))
    state = state.with_route(1, IPV6, 0x2001 << 112, 16, (model.KIND_NEXT_HOP, 300))
    for index in (1, 2, 7):
        state = state.with_next_hop(index, NextHop(1, model.ACTION_FORWARD, 0x100 + index))
    state = state.with_group(3, EcmpGroup.create(64, [7, 2]))
    tables.publish(state)
    return tables


def test_longest_match_and_outcomes():
    print("model: longest match and outcome precedence")
    tables = lookup_model()

    def result(vrf, family, address, flow_hash=0, registers=None):
        request = Request(tag=5, vrf=vrf, family=family, dst_addr=address, flow_hash=flow_hash)
        return tables.lookup(request, registers=registers)

    assert result(0, IPV4, 0x0B000001).next_hop == 1
    assert result(0, IPV4, 0x0A0A0A0A).next_hop == 2
    assert result(0, IPV4, (0xFFFF << 32) | 0x0A0A0A0A).next_hop == 2
    ecmp = result(0, IPV4, 0x0A010203, flow_hash=0x4441)
    assert (ecmp.ecmp, ecmp.next_hop, ecmp.next_hop_data) == (1, 2, 0x102)

    miss = result(1, IPV4, 0x0A000001)
    assert (miss.action, miss.reason, miss.next_hop) == (model.ACTION_DROP, model.REASON_ROUTE_MISS, 0)
    invalid = result(1, IPV6, 0x2001 << 112)
    assert (invalid.reason, invalid.next_hop) == (model.REASON_NEXT_HOP_INVALID, 300)
    bad = result(2, IPV4, 0x0A000001)
    assert (bad.reason, bad.next_hop) == (model.REASON_BAD_VRF, 0)

    # A default deny wins over a bad VRF and reports no next hop; a redirect does not win
    deny = Registers.from_words(1, 0, model.ACL_DENY, 0)
    assert result(2, IPV4, 0x0A000001, registers=deny).reason == model.REASON_ACL_DENY
    denied = result(0, IPV4, 0x0A0A0A0A, registers=deny)
    assert (denied.action, denied.reason, denied.next_hop) == (model.ACTION_DROP, model.REASON_ACL_DENY, 0)
    redirect = Registers.from_words(2, 0xAB, model.ACL_REDIRECT | (7 << 16), 0)
    bad = result(2, IPV4, 0x0A000001, registers=redirect)
    assert (bad.action, bad.reason, bad.next_hop_data) == (model.ACTION_TRAP, model.REASON_BAD_VRF, 0xAB)
    redirected = result(1, IPV4, 0x0A000001, registers=redirect)
    assert (redirected.reason, redirected.next_hop, redirected.next_hop_data) == (model.REASON_NEXT_HOP, 7, 0x107)


def test_ecc_result_fields():
    print("model: an uncorrectable word leaves only tag, action and reason")
    tables = lookup_model()
    broken = tables.tables().with_broken(model.word_next_hop(2))
    tables.publish(broken)
    request = Request(tag=9, vrf=0, family=IPV4, dst_addr=0x0A010203, flow_hash=1)
    result = tables.lookup(request)
    assert result == model.Result(tag=9, action=model.ACTION_TRAP, reason=model.REASON_ECC)
    assert tables.lookup(request, version=1).reason == model.REASON_NEXT_HOP


def test_walk_reads_by_stage():
    print("model: node words a walk reads")
    tables = lookup_model()
    state = tables.tables().with_route(0, IPV4, 0x0A0B0C00, 22, (model.KIND_NEXT_HOP, 2))
    request = Request(vrf=0, family=IPV4, dst_addr=0x0A0B0C01)
    stages = [word[3] for word in tables.walk_reads(request, state) if word[0] == "node"]
    assert stages == [1, 2, 3, 4]
    other = Request(vrf=0, family=IPV4, dst_addr=0x0A0C0001)
    stages = [word[3] for word in tables.walk_reads(other, state) if word[0] == "node"]
    assert stages == [1, 2]
