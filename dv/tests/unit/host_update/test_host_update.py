"""Host table update unit against the host table placement model"""

import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_table  # noqa: E402
from host_update_bench import (  # noqa: E402
    ECC_CLEAN,
    ECC_UNCORRECTABLE,
    OP_AUDIT_READ,
    OP_AUDIT_REPAIR,
    OP_AUDIT_WRITE,
    OP_DELETE,
    OP_INSERT,
    OP_NAMES,
    OP_REPLACE,
    STASH_PORT,
    STATUS_BAD_COMMAND,
    STATUS_ECC_ERROR,
    STATUS_EXISTS,
    STATUS_NAMES,
    STATUS_NOT_FOUND,
    STATUS_NOT_REPAIRED,
    STATUS_OK,
    STATUS_TABLE_FULL,
    TABLE_NONE,
    HostUpdateBench,
    entries_of,
)

BUILD = "small"
BUCKETS = model.BUILDS[BUILD].host_buckets
VRFS = model.BUILDS[BUILD].vrf_count
ANCHOR = 0x20010DB8_0C0D0000 << 64
TABLE_WAY0, TABLE_WAY1 = host_table.TABLE_WAYS
TABLE_STASH = host_table.TABLE_STASH


class HostUpdateTest:
    """Commands with outcomes from the placement model, checked against every stored word"""

    def __init__(self, dut, seed):
        self.rng = random.Random(seed)
        self.bench = HostUpdateBench(dut, seed, BUCKETS)
        self.table = host_table.HostTable(BUCKETS)
        self.log = dut._log

    async def start(self):
        await self.bench.start()

    def homes(self, vrf, address):
        return self.table.homes(vrf, address)

    def fresh(self, vrf=None, home0=None, home1=None):
        """An address not yet present, with the home buckets asked for"""
        while True:
            chosen = self.rng.randrange(VRFS) if vrf is None else vrf
            address = ANCHOR | self.rng.getrandbits(64)
            homes = self.homes(chosen, address)
            if (home0 is None or homes[0] == home0) and (home1 is None or homes[1] == home1):
                if self.table.find(chosen, address) is None:
                    return chosen, address

    def lost_home(self, vrf, address, reads=None):
        reads = reads if reads is not None else list(enumerate(self.homes(vrf, address)))
        return any((way, bucket) in self.bench.lost for way, bucket in reads)

    def expect(self, op, vrf, address):
        """Status from the model, and the placement of an insert"""
        present = self.table.find(vrf, address) is not None
        if self.lost_home(vrf, address):
            return STATUS_ECC_ERROR, None
        if op == OP_INSERT:
            if present:
                return STATUS_EXISTS, None
            placement = self.table.plan(vrf, address)
            if self.lost_home(vrf, address, placement.reads):
                return STATUS_ECC_ERROR, None
            return (STATUS_OK if placement.fits else STATUS_TABLE_FULL), placement
        return (STATUS_OK if present else STATUS_NOT_FOUND), None

    async def route(self, op, vrf, address, route=(0, 1), expect=None, linger=True):
        """Run one /128 command and check its status and every stored word"""
        bench = self.bench
        status, placement = self.expect(op, vrf, address)
        if expect is not None:
            assert status == expect, f"stimulus: model gives {STATUS_NAMES[status]}, test wants {STATUS_NAMES[expect]}"
        live = {entry.key for entry in self.table.entries()}
        kept = live - {(vrf, address)} if op == OP_DELETE else live
        bench.watched = {key: self.homes(*key) for key in kept}
        completion, cycles = await bench.run(op, vrf, address, route, linger=linger)
        name = f"{OP_NAMES[op]} vrf {vrf} {address:#x}"
        assert completion.status == status, f"{name}: {completion}, model {STATUS_NAMES[status]}"
        assert (completion.table == TABLE_NONE) == (status != STATUS_OK), f"{name}: {completion}"
        if status == STATUS_OK:
            if op == OP_INSERT:
                self.table.insert(vrf, address, route)
            elif op == OP_REPLACE:
                self.table.replace(vrf, address, route)
            else:
                self.table.delete(vrf, address)
        bench.watched = {}
        self.check_words(name)
        return completion, placement, cycles

    def check_words(self, when):
        """Compare every way bucket and stash entry with the placement model"""
        bench = self.bench
        for way in range(host_table.WAYS):
            for bucket in range(BUCKETS):
                if (way, bucket) in bench.lost:
                    continue
                value, care = self.table.bucket_word(way, bucket)
                stored = bench.ways[way][bucket]
                assert stored & care == value, f"{when}: way {way} bucket {bucket} {stored:#x}, model {value:#x}"
        for index in range(host_table.STASH_ENTRIES):
            value, care = self.table.stash_word(index)
            assert bench.stash[index] & care == value, f"{when}: stash {index} {bench.stash[index]:#x}"

        # Hold every route in exactly one slot
        held = [key for way in bench.ways for word in way for key in entries_of(word)]
        held += [key for entry in bench.stash for key in entries_of(entry)]
        assert len(held) == len(set(held)), f"{when}: a route is held in two slots"

    async def audit(self, op, table, index, lane=0, data=0, zero_lanes=0, linger=True):
        completion, _ = await self.bench.run(op, table=table, index=index, lane=lane, data=data,
                                             zero_lanes=zero_lanes, linger=linger)
        return completion

    async def begin(self, op, vrf, address):
        """Start a command and leave it running"""
        dut = self.bench.dut
        dut.command_op.value = op
        dut.command_vrf.value = vrf
        dut.command_addr.value = address
        dut.start.value = 1
        await self.bench.step()
        dut.start.value = 0


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_commands(dut):
    """Insert into an empty table, a free slot in way 1 only, present and absent routes, replace, delete"""
    test = HostUpdateTest(dut, 31)
    await test.start()

    # Insert into the empty table
    vrf, address = test.fresh(1)
    completion, placement, cycles = await test.route(OP_INSERT, vrf, address, (0, 5), expect=STATUS_OK)
    assert placement.slot == (0, test.homes(vrf, address)[0], 0) and completion.table == TABLE_WAY0
    test.log.info(f"insert into the empty table: way 0 slot 0 in {cycles} cycles")

    # Fill the way-0 home, so the next route with that home takes way 1
    home0 = test.homes(vrf, address)[0]
    for number in range(3):
        await test.route(OP_INSERT, *test.fresh(1, home0=home0), (0, 6 + number), expect=STATUS_OK)
    item = test.fresh(1, home0=home0)
    completion, placement, _ = await test.route(OP_INSERT, *item, (1, 2), expect=STATUS_OK)
    assert placement.slot[0] == 1 and not placement.chain and completion.table == TABLE_WAY1, placement
    test.log.info(f"insert with way 0 full: way 1 bucket {placement.slot[1]} slot {placement.slot[2]}")

    # Refuse a present route and absent ones
    await test.route(OP_INSERT, *item, (0, 9), expect=STATUS_EXISTS)
    absent = test.fresh(0)
    await test.route(OP_REPLACE, *absent, (0, 9), expect=STATUS_NOT_FOUND)
    await test.route(OP_DELETE, *absent, expect=STATUS_NOT_FOUND)

    # Replace in place in both ways, then delete everything
    completion, _, _ = await test.route(OP_REPLACE, *item, (0, 11), expect=STATUS_OK)
    assert completion.table == TABLE_WAY1
    await test.route(OP_REPLACE, vrf, address, (1, 0), expect=STATUS_OK)
    for key in [entry.key for entry in test.table.entries()]:
        await test.route(OP_DELETE, *key, expect=STATUS_OK)
    await test.route(OP_DELETE, vrf, address, expect=STATUS_NOT_FOUND)
    assert not any(test.bench.ways[0]) and not any(test.bench.ways[1]), "words left after every delete"
    test.log.info(f"commands: {dict(test.bench.stats)}")


def fill_seed(first):
    """A seed whose random fill has a chain of two or more moves and a chain failing at its bound"""
    for seed in range(first, first + 200):
        rng = random.Random(seed)
        table = host_table.HostTable(BUCKETS)
        reasons = []
        while table.stash_count() < host_table.STASH_ENTRIES:
            placement = table.insert(rng.randrange(VRFS), ANCHOR | rng.getrandbits(64), (0, 1))
            reasons += placement.failures
        if "bound" in reasons and max(table.moves) >= 2:
            return seed
    raise AssertionError("stimulus: no fill seed with a bounded chain")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_fill(dut):
    """Chains, a chain failing at its bound, stash fallback, TABLE_FULL changing nothing, then churn"""
    seed = fill_seed(500)
    test = HostUpdateTest(dut, seed)
    await test.start()
    rng = random.Random(seed)
    kinds = {"free": 0, "chain": 0, "stash": 0}
    longest = 0
    bounded = 0

    # Fill the ways and then the stash, in the model's own order
    while test.table.stash_count() < host_table.STASH_ENTRIES:
        vrf, address = rng.randrange(VRFS), ANCHOR | rng.getrandbits(64)
        _, placement, cycles = await test.route(OP_INSERT, vrf, address, (0, len(kinds)), expect=STATUS_OK)
        if placement.stash is not None:
            kinds["stash"] += 1
            bounded += placement.failures.count("bound")
            test.log.info(f"stash entry {placement.stash} after chains failing by {placement.failures}")
        elif placement.chain:
            kinds["chain"] += 1
            longest = max(longest, len(placement.chain))
            if len(placement.chain) >= 2:
                test.log.info(f"chain of {len(placement.chain)} moves in {cycles} cycles")
        else:
            kinds["free"] += 1
    test.log.info(f"fill: {kinds}, longest chain {longest}, {bounded} chains failed at their bound")
    assert longest >= 2 and bounded, "stimulus: the fill has no long or bounded chain"

    # Refuse further inserts with the table full, changing nothing
    refused = 0
    while refused < 4:
        vrf, address = test.fresh()
        if not test.table.plan(vrf, address).fits:
            before = [list(way) for way in test.bench.ways], list(test.bench.stash)
            await test.route(OP_INSERT, vrf, address, expect=STATUS_TABLE_FULL)
            assert ([list(way) for way in test.bench.ways], list(test.bench.stash)) == before
            refused += 1
    test.log.info("full table: 4 inserts refused with TABLE_FULL and no word changed")

    # Replace and delete in the stash and in the ways, then insert into the freed places
    in_stash = [entry.key for entry in test.table.stash if entry is not None]
    in_ways = [entry.key for entry in test.table.entries() if entry.key not in in_stash]
    completion, _, _ = await test.route(OP_REPLACE, *in_stash[0], (1, 3), expect=STATUS_OK)
    assert completion.table == TABLE_STASH
    completion, _, _ = await test.route(OP_DELETE, *in_stash[1], expect=STATUS_OK)
    assert completion.table == TABLE_STASH
    await test.route(OP_INSERT, *in_stash[0], expect=STATUS_EXISTS)
    for key in rng.sample(in_ways, 6):
        await test.route(OP_DELETE, *key, expect=STATUS_OK)
    for _ in range(8):
        await test.route(OP_INSERT, *test.fresh(), (0, 2))

    # Empty the table
    for key in [entry.key for entry in test.table.entries()]:
        await test.route(OP_DELETE, *key, expect=STATUS_OK)
    assert not any(test.bench.stash), "stash entries left after every delete"
    test.log.info(f"fill: {dict(test.bench.stats)}")


def lane_of(word, widths, lane):
    return word >> sum(widths[:lane]) & model.mask(widths[lane])


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_audits(dut):
    """Audit reads, writes and repairs of way and stash words, and route commands over a lost bucket"""
    test = HostUpdateTest(dut, 33)
    await test.start()
    bench = test.bench
    lanes, stash_lanes = host_table.BUCKET_LANES, host_table.STASH_LANES
    keys = [test.fresh(0) for _ in range(10)]
    for key in keys:
        await test.route(OP_INSERT, *key, (0, 7), expect=STATUS_OK)
    vrf, address = keys[0]
    way, bucket, _ = test.table.find(vrf, address)
    table = host_table.TABLE_WAYS[way]

    # Read every lane of a way word against the model
    for lane in range(len(lanes)):
        completion = await test.audit(OP_AUDIT_READ, table, bucket, lane)
        value, care = test.table.lane(table, bucket, lane)
        assert completion.status == STATUS_OK and completion.ecc == ECC_CLEAN, completion
        assert completion.data & care == value and completion.data >> lanes[lane] == 0, completion

    # Read both lanes of a stash entry
    bench.stash[3] = host_table.HostEntry(1, ANCHOR | 0x77, (1, 4)).word()
    for lane in range(len(stash_lanes)):
        completion = await test.audit(OP_AUDIT_READ, TABLE_STASH, 3, lane)
        assert completion.status == STATUS_OK and completion.data == lane_of(bench.stash[3], stash_lanes, lane)
    assert (await test.audit(OP_AUDIT_WRITE, TABLE_STASH, 3, 0, 5)).status == STATUS_BAD_COMMAND
    bench.stash[3] = 0

    # Repair a clean word, then lose lane 2 and read it
    completion = await test.audit(OP_AUDIT_REPAIR, table, bucket, 2, lane_of(bench.ways[way][bucket], lanes, 2))
    assert completion.status == STATUS_NOT_REPAIRED and completion.table == TABLE_NONE, completion
    bench.lost[(way, bucket)] = {2}
    completion = await test.audit(OP_AUDIT_READ, table, bucket, 2)
    assert completion.ecc == ECC_UNCORRECTABLE and completion.data == lane_of(bench.ways[way][bucket], lanes, 2)
    completion = await test.audit(OP_AUDIT_READ, table, bucket, 1)
    assert completion.ecc == ECC_CLEAN, completion

    # Refuse route commands that read the lost bucket
    await test.route(OP_DELETE, vrf, address, expect=STATUS_ECC_ERROR)
    await test.route(OP_INSERT, *test.fresh(0, **{f"home{way}": bucket}), expect=STATUS_ECC_ERROR)

    # Refuse a write of another lane, then repair the lost lane from the model
    before = bench.ways[way][bucket]
    completion = await test.audit(OP_AUDIT_WRITE, table, bucket, 0, lane_of(before, lanes, 0))
    assert completion.status == STATUS_ECC_ERROR and bench.ways[way][bucket] == before, completion
    value, _ = test.table.lane(table, bucket, 2)
    completion = await test.audit(OP_AUDIT_REPAIR, table, bucket, 2, value)
    assert completion.status == STATUS_OK and completion.table == table, completion
    assert (way, bucket) not in bench.lost
    test.check_words("after the repair")
    await test.route(OP_DELETE, vrf, address, expect=STATUS_OK)

    # Write one lane keeping the others, then with ZERO_LANES
    way, bucket, _ = test.table.find(*keys[1])
    table = host_table.TABLE_WAYS[way]
    before = bench.ways[way][bucket]
    completion = await test.audit(OP_AUDIT_WRITE, table, bucket, 4, 0x5A5A)
    expected = before & ~(model.mask(lanes[4]) << sum(lanes[:4])) | 0x5A5A << sum(lanes[:4])
    assert completion.status == STATUS_OK and bench.ways[way][bucket] == expected, completion
    completion = await test.audit(OP_AUDIT_WRITE, table, bucket, 1, 0x1234, zero_lanes=1)
    assert completion.status == STATUS_OK and bench.ways[way][bucket] == 0x1234 << lanes[0], completion
    bench.lost[(way, bucket)] = {3}
    completion = await test.audit(OP_AUDIT_WRITE, table, bucket, 0, 0, zero_lanes=1)
    assert completion.status == STATUS_OK and bench.ways[way][bucket] == 0, completion
    test.log.info(f"audits: {dict(bench.stats)}")


def load_backdoor(test, count):
    """Place count random routes in the model and copy its words into the bench"""
    for _ in range(count):
        test.table.insert(*test.fresh(), (0, 3))
    for way in range(host_table.WAYS):
        for bucket in range(BUCKETS):
            test.bench.ways[way][bucket] = test.table.bucket_word(way, bucket)[0]
    for index in range(host_table.STASH_ENTRIES):
        test.bench.stash[index] = test.table.stash_word(index)[0]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_abandoned_chain(dut):
    """An uncorrectable bucket met after one and after two moves leaves every route in one slot"""
    test = HostUpdateTest(dut, 35)
    await test.start()
    bench = test.bench
    load_backdoor(test, 100)
    test.check_words("after the backdoor load")
    for moves in (1, 2):
        while True:
            vrf, address = test.fresh()
            placement = test.table.plan(vrf, address)
            if len(placement.chain) >= moves + 1:
                break

        # Break the source bucket of move moves + 1, read after moves writes
        bench.lose_move_read = moves + 2
        live = {entry.key: test.homes(*entry.key) for entry in test.table.entries()}
        bench.watched = live
        completion, _ = await bench.run(OP_INSERT, vrf, address, (0, 4))
        bench.watched = {}
        bench.lose_move_read = None
        assert completion.status == STATUS_ECC_ERROR and completion.table == TABLE_NONE, completion

        # Expect the moves made so far, then the older copy of the last one cleared
        targets = placement.chain[1:] + [placement.free]
        for victim, target in list(zip(placement.chain, targets))[::-1][:moves]:
            test.table._put(target, test.table._get(victim))
            test.table._put(victim, None)
        lost = [key for key in bench.lost]
        bench.lost.clear()
        test.check_words(f"after a chain abandoned after {moves} moves")
        test.log.info(f"chain of {len(placement.chain)} abandoned after {moves} moves at bucket {lost}")

        # Insert the route again once the bucket is sound
        await test.route(OP_INSERT, vrf, address, (0, 4), expect=STATUS_OK)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_reset_mid_command(dut):
    """Reset in mid-insert, then take a command in the first cycle after reset"""
    test = HostUpdateTest(dut, 34)
    await test.start()
    bench = test.bench
    for wait in (2, 7, 15, 40):
        vrf, address = test.fresh(0)
        await test.begin(OP_INSERT, vrf, address)
        for _ in range(wait):
            await bench.step()
        await bench.reset(cycles=2)
        test.table.reset()
        completion, _, _ = await test.route(OP_INSERT, *test.fresh(1), expect=STATUS_OK)
        test.log.info(f"reset {wait} cycles into an insert, then an insert gave {completion}")

    # Reset for one cycle as the commit lands, and as the stage answer arrives
    for moment in ("ending", "stage_answered"):
        await test.begin(OP_INSERT, *test.fresh(0))
        for _ in range(4000):
            if getattr(bench, moment):
                break
            await bench.step()
        assert getattr(bench, moment), f"stimulus: the insert never reached {moment}"
        await bench.reset(cycles=1, hold_inputs=True)
        test.table.reset()
        completion, _, _ = await test.route(OP_INSERT, *test.fresh(1), expect=STATUS_OK)
        test.log.info(f"one-cycle reset at {moment}, then an insert gave {completion}")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_back_to_back(dut):
    """Each command starts in the cycle after the last one's done, with commit tokens a cycle late"""
    test = HostUpdateTest(dut, 36)
    await test.start()
    bench = test.bench
    for delay in (0, 1):
        bench.commit_delay = delay
        keys = [test.fresh() for _ in range(12)]
        for key in keys:
            await test.route(OP_INSERT, *key, (0, 3), expect=STATUS_OK, linger=False)
        await test.route(OP_INSERT, *keys[0], expect=STATUS_EXISTS, linger=False)
        way, bucket, _ = test.table.find(*keys[1])
        completion = await test.audit(OP_AUDIT_READ, host_table.TABLE_WAYS[way], bucket, linger=False)
        assert completion.status == STATUS_OK, completion
        for key in keys[:6]:
            await test.route(OP_REPLACE, *key, (1, 4), expect=STATUS_OK, linger=False)
        for key in keys:
            await test.route(OP_DELETE, *key, expect=STATUS_OK, linger=False)
        test.log.info(f"back to back with a commit token delay of {delay}: {dict(bench.stats)}")


def test_host_update(monkeypatch):
    monkeypatch.setenv("APL_BUILD", BUILD)
    apl_sim.run(
        "apl_host_update_tb",
        "test_host_update",
        sources=["dv/tests/unit/host_update/apl_host_update_tb.sv"],
        seed=29,
        name="host_update/small",
    )
