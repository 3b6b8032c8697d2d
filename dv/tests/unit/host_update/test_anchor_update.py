"""Host table update unit in its anchor table instance, driven a step at a time"""

import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_table  # noqa: E402
import secded  # noqa: E402
from host_update_bench import (  # noqa: E402
    OP_AUDIT_READ,
    OP_AUDIT_REPAIR,
    OP_AUDIT_WRITE,
    OP_DELETE,
    OP_INSERT,
    OP_REPLACE,
    STASH_PORT,
    STATUS_BAD_COMMAND,
    STATUS_ECC_ERROR,
    STATUS_OK,
    STATUS_TABLE_FULL,
    TABLE_NONE,
    HostUpdateBench,
)

BUILD = "small"
BUCKETS = 16
VRFS = model.BUILDS[BUILD].vrf_count
TABLES = (44, 45, 46)
ACTION_PLACE, ACTION_REWRITE, ACTION_RELEASE = range(3)

# Anchor entry, most significant first: valid, form, vrf, upper 64 address bits, payload
PAYLOAD_BITS = 87
UPPER = (PAYLOAD_BITS, 64)
VRF = (PAYLOAD_BITS + 64, 10)
FORM = PAYLOAD_BITS + 74
VALID = PAYLOAD_BITS + 75
ENTRY_BITS = PAYLOAD_BITS + 76
BUCKET_BITS = host_table.SLOTS * ENTRY_BITS


def anchor_entry(vrf, upper, payload, trie_form=False):
    return 1 << VALID | int(trie_form) << FORM | vrf << VRF[0] | upper << UPPER[0] | payload


def field(word, position):
    low, width = position
    return word >> low & model.mask(width)


class AnchorTable(host_table.HostTable):
    """Anchor placement: the host table's procedure over the hashes of {vrf, upper 64 bits}"""

    def homes(self, vrf, address):
        data = ((vrf & model.mask(10)) << 64 | address).to_bytes(10, "big")
        return model.crc32(data) & (self.buckets - 1), model.crc32c(data) & (self.buckets - 1)


class AnchorBench(HostUpdateBench):
    HOLD = True

    def keys_of(self, word):
        found = []
        for slot in range(host_table.SLOTS):
            entry = word >> (slot * ENTRY_BITS) & model.mask(ENTRY_BITS)
            if entry >> VALID & 1:
                found.append((field(entry, VRF), field(entry, UPPER)))
        return found


class AnchorTest:
    """Lookups, places and rewrites against the placement model"""

    def __init__(self, dut, seed):
        self.rng = random.Random(seed)
        self.dut = dut
        self.bench = AnchorBench(dut, seed, BUCKETS, ENTRY_BITS, TABLES)
        self.table = AnchorTable(BUCKETS)
        self.payloads = {}
        self.log = dut._log

    async def start(self):
        await self.bench.start()
        self.dut.action_valid.value = 0
        self.dut.action.value = 0
        self.dut.action_entry.value = 0

    async def wait_for(self, condition, what, limit=4000):
        for _ in range(limit):
            if condition():
                return
            await self.bench.step()
        raise AssertionError(f"{what} not reached after {limit} cycles")

    async def find(self, op, vrf, upper):
        """Look the /64 up; returns (found, entry, status) once the unit holds"""
        dut = self.dut
        dut.command_op.value = op
        dut.command_vrf.value = vrf
        dut.command_addr.value = upper << 64
        dut.start.value = 1
        await self.bench.step()
        dut.start.value = 0
        await self.wait_for(lambda: int(dut.held.value), "lookup")
        return int(dut.found.value), int(dut.found_entry.value), int(dut.held_status.value)

    async def act(self, action, entry=0):
        """Run one step; returns its status once the unit holds again, after any commit"""
        dut = self.dut
        bench = self.bench
        dut.action_valid.value = 1
        dut.action.value = action
        dut.action_entry.value = entry
        await bench.step()
        dut.action_valid.value = 0
        if action == ACTION_RELEASE:
            await self.wait_for(lambda: not int(dut.held.value), "release")
            return STATUS_OK
        await self.wait_for(lambda: int(dut.held.value) or int(dut.staged_valid.value), "step")
        if int(dut.held.value):
            return int(dut.held_status.value)
        bench.token = [int(dut.staged_table.value), self.rng.randint(1, 6)]
        await self.wait_for(lambda: int(dut.held.value), "commit")
        return int(dut.held_status.value)

    def place(self, vrf, upper):
        payload = self.rng.getrandbits(PAYLOAD_BITS)
        return payload, anchor_entry(vrf, upper, payload)

    def check_words(self, when):
        """Every model entry sits in its slot with its own payload, and nothing else is valid"""
        bench = self.bench
        for way in range(host_table.WAYS):
            for bucket in range(BUCKETS):
                word = bench.ways[way][bucket]
                for slot in range(host_table.SLOTS):
                    entry = word >> (slot * ENTRY_BITS) & model.mask(ENTRY_BITS)
                    expected = self.table.ways[way][bucket][slot]
                    if expected is None:
                        assert not entry >> VALID & 1, f"{when}: way {way} bucket {bucket} slot {slot} valid"
                    else:
                        key = expected.key
                        assert entry == anchor_entry(*key, self.payloads[key][0], self.payloads[key][1]), (
                            f"{when}: way {way} bucket {bucket} slot {slot} {entry:#x}")
        for index, expected in enumerate(self.table.stash):
            entry = bench.stash[index]
            if expected is None:
                assert not entry >> VALID & 1, f"{when}: stash {index} valid"
            else:
                key = expected.key
                assert entry == anchor_entry(*key, *self.payloads[key]), f"{when}: stash {index} {entry:#x}"

    async def insert(self, vrf, upper):
        """Find an absent /64 and place its anchor; returns the status and the placement"""
        found, _, status = await self.find(OP_INSERT, vrf, upper)
        assert status == STATUS_OK and not found, f"{vrf}/{upper:#x}: found {found} status {status}"
        placement = self.table.plan(vrf, upper)
        payload, entry = self.place(vrf, upper)
        self.bench.watched = {key: self.table.homes(*key) for key in self.payloads}
        status = await self.act(ACTION_PLACE, entry)
        self.bench.watched = {}
        assert status == (STATUS_OK if placement.fits else STATUS_TABLE_FULL), f"{vrf}/{upper:#x}: status {status}"
        if placement.fits:
            self.table.insert(vrf, upper, (0, 0))
            self.payloads[(vrf, upper)] = (payload, False)
        await self.act(ACTION_RELEASE)
        self.check_words(f"insert {vrf}/{upper:#x}")
        return status, placement


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_anchor_steps(dut):
    """Place, rewrite twice in one hold, clear, and release an anchor step by step"""
    test = AnchorTest(dut, 41)
    await test.start()
    keys = [(test.rng.randrange(VRFS), 0x20010DB8_0000_0000 + number) for number in range(12)]
    for key in keys:
        await test.insert(*key)

    # Find a present anchor and rewrite it in trie form, then again, as a restore does
    vrf, upper = keys[3]
    found, entry, status = await test.find(OP_REPLACE, vrf, upper)
    assert found and status == STATUS_OK and entry == anchor_entry(vrf, upper, test.payloads[(vrf, upper)][0])
    for number in range(2):
        payload = test.rng.getrandbits(60)
        assert await test.act(ACTION_REWRITE, anchor_entry(vrf, upper, payload, True)) == STATUS_OK
        test.payloads[(vrf, upper)] = (payload, True)
        test.check_words(f"rewrite {number + 1} in one hold")
    await test.act(ACTION_RELEASE)
    test.log.info("cycle %d: anchor rewritten twice in one hold, its bucket neighbours kept", test.bench.cycle)

    # Clear an anchor, then find it absent
    vrf, upper = keys[5]
    found, _, _ = await test.find(OP_DELETE, vrf, upper)
    assert found
    assert await test.act(ACTION_REWRITE, 0) == STATUS_OK
    await test.act(ACTION_RELEASE)
    test.table.delete(vrf, upper)
    del test.payloads[(vrf, upper)]
    test.check_words("clear")
    found, _, _ = await test.find(OP_DELETE, vrf, upper)
    assert not found
    await test.act(ACTION_RELEASE)

    # An uncorrectable home bucket is reported at the lookup
    vrf, upper = keys[0]
    way, bucket, _ = test.table.find(vrf, upper)
    test.bench.lost[(way, bucket)] = {1}
    found, _, status = await test.find(OP_DELETE, vrf, upper)
    assert status == STATUS_ECC_ERROR, f"status {status} with a lost home bucket"
    await test.act(ACTION_RELEASE)
    test.bench.lost.clear()
    test.log.info(f"steps: {dict(test.bench.stats)}")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_anchor_fill(dut):
    """Cuckoo moves, each make-before-break, the stash, then TABLE_FULL changing nothing"""
    test = AnchorTest(dut, 42)
    await test.start()
    rng = test.rng
    longest = 0
    full = 0
    number = 0
    while full < 3:
        number += 1
        key = (rng.randrange(VRFS), rng.getrandbits(64))
        before = [list(way) for way in test.bench.ways], list(test.bench.stash)
        status, placement = await test.insert(*key)
        if status == STATUS_TABLE_FULL:
            assert ([list(way) for way in test.bench.ways], list(test.bench.stash)) == before
            full += 1
        longest = max(longest, len(placement.chain))
    test.log.info("fill: %d anchors placed, longest chain %d moves, stash %d, 3 inserts refused", len(test.payloads),
                  longest, test.table.stash_count())
    assert longest >= 2 and test.table.stash_count() == host_table.STASH_ENTRIES, "stimulus: no long chain or stash"
    test.log.info(f"fill: {dict(test.bench.stats)}")


def lane_of(word, widths, lane):
    return word >> sum(widths[:lane]) & model.mask(widths[lane])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_anchor_audits(dut):
    """An audit write or repair of a way word clears every entry's valid bit; the stash is read only"""
    test = AnchorTest(dut, 43)
    await test.start()
    bench = test.bench
    for number in range(20):
        await test.insert(0, 0x20010DB8_0000_0100 + number)
    way, bucket, _ = test.table.find(0, 0x20010DB8_0000_0100)
    table = TABLES[way]
    widths = secded.lane_widths(BUCKET_BITS)
    word = bench.ways[way][bucket]
    for lane in range(len(widths)):
        completion, _ = await bench.run(OP_AUDIT_READ, table=table, index=bucket, lane=lane)
        assert completion.status == STATUS_OK and completion.data == lane_of(word, widths, lane), completion
    valid_bits = sum(1 << (slot * ENTRY_BITS + VALID) for slot in range(host_table.SLOTS))
    completion, _ = await bench.run(OP_AUDIT_WRITE, table=table, index=bucket, lane=2, data=lane_of(word, widths, 2))
    assert completion.status == STATUS_OK and completion.table == table, completion
    assert bench.ways[way][bucket] == word & ~valid_bits, "audit write left an entry valid"

    # A repair of a lost lane invalidates the bucket too
    bench.ways[way][bucket] = word
    bench.lost[(way, bucket)] = {4}
    completion, _ = await bench.run(OP_AUDIT_REPAIR, table=table, index=bucket, lane=4, data=lane_of(word, widths, 4))
    assert completion.status == STATUS_OK and bench.ways[way][bucket] == word & ~valid_bits, completion
    test.log.info("audits: write and repair of table %d bucket %d left every entry invalid", table, bucket)

    # The stash reads its two lanes and refuses a write
    entry = anchor_entry(1, 0x1234, 0x5678)
    bench.stash[2] = entry
    stash_widths = secded.lane_widths(ENTRY_BITS)
    for lane in range(2):
        completion, _ = await bench.run(OP_AUDIT_READ, table=TABLES[STASH_PORT], index=2, lane=lane)
        assert completion.data == lane_of(entry, stash_widths, lane), completion
    completion, _ = await bench.run(OP_AUDIT_WRITE, table=TABLES[STASH_PORT], index=2, lane=0, data=5)
    assert completion.status == STATUS_BAD_COMMAND and completion.table == TABLE_NONE, completion
    assert bench.stash[2] == entry


def test_anchor_update(monkeypatch):
    monkeypatch.setenv("APL_BUILD", BUILD)
    apl_sim.run(
        "apl_anchor_update_tb",
        "test_anchor_update",
        sources=["dv/tests/unit/host_update/apl_anchor_update_tb.sv"],
        seed=29,
        name="host_update/anchor_small",
    )
