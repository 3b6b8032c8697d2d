"""Route update engine against bank, allocator and sequencer models"""

import itertools
import os
import random
import statistics
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
import pytest  # noqa: E402

import apl_sim  # noqa: E402
import secded  # noqa: E402
import trie_image as trie  # noqa: E402
from route_bench import (  # noqa: E402
    ALLOCATORS,
    ANCHOR_SLOTS,
    ANCHOR_STASH_ENTRIES,
    EXT_ALLOCATOR,
    TABLE_ANCHOR_STASH,
    TABLE_ANCHOR_WAYS,
    TABLE_EXT2,
    anchor_home,
    mask,
    ANCHOR_BUCKETS,
    ANCHOR_TABLES,
    EXT_TABLES,
    EXTENSION,
    ECMP_GROUPS,
    NEXT_HOP_DEPTH,
    OP_AUDIT_READ,
    OP_AUDIT_REPAIR,
    OP_AUDIT_WRITE,
    OP_NAMES,
    OP_ROUTE_DELETE,
    OP_ROUTE_INSERT,
    OP_ROUTE_REPLACE,
    STATUS_BAD_COMMAND,
    STATUS_ECC_ERROR,
    STATUS_EXISTS,
    STATUS_NAMES,
    STATUS_NOT_FOUND,
    STATUS_NOT_REPAIRED,
    STATUS_OK,
    STATUS_TABLE_FULL,
    STATUS_UNSUPPORTED_LENGTH,
    TABLE_NONE,
    BankError,
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_UNCORRECTABLE,
    Command,
    RouteBench,
    audit_descriptor,
    host_prefix,
)
from route_check import AnchorTable, ImageWalker, RouteTable, check_ownership, is_long  # noqa: E402

RANDOM_KEYS = 24
FULL_CHECK_EVERY = 16
# Builds with more VRF tables than this are checked only in the tables that commands touched
ALL_TABLES_LIMIT = 64
COMMAND_CYCLES = 40000
RATE_TARGET = 1800


class RouteTest:
    """Commands with their expected outcome, checked against the table image after each one"""

    def __init__(self, dut, seed):
        self.build = os.environ.get("APL_BUILD", "small")
        self.bench = RouteBench(dut, self.build, seed)
        self.log = self.bench.log
        self.rng = random.Random(seed + 1)
        self.routes = RouteTable()
        self.walker = ImageWalker(self.bench.geometry, self.bench.memory, self.bench)
        self.anchors = AnchorTable(ANCHOR_BUCKETS)
        self.commands = 0
        self.touched = set()
        self.statuses = {}
        self.full_deletes = 0
        self.route_index = 0
        self.inline_expected = True

    async def start(self):
        await self.bench.start()
        self.restart()

    def restart(self):
        self.touched = set()
        self.routes = RouteTable()
        self.walker = ImageWalker(self.bench.geometry, self.bench.memory, self.bench)
        self.anchors = AnchorTable(ANCHOR_BUCKETS)

    # Expected values

    def next_route(self):
        self.route_index += 1
        kind = self.rng.random() < 0.2
        limit = ECMP_GROUPS[self.build] if kind else NEXT_HOP_DEPTH[self.build]
        return (int(kind) << 16) | (self.route_index % limit)

    def expected_status(self, command):
        geometry = self.bench.geometry
        kind = command.route >> 16
        index = command.route & 0xFFFF
        limit = ECMP_GROUPS[self.build] if kind else NEXT_HOP_DEPTH[self.build]
        if command.vrf >= geometry.vrf_count:
            return STATUS_BAD_COMMAND
        if command.length > (32 if command.family == trie.IPV4 else 128):
            return STATUS_BAD_COMMAND
        if command.opcode != OP_ROUTE_DELETE and index >= limit:
            return STATUS_BAD_COMMAND
        if command.family == trie.IPV6 and 64 < command.length < 128 and not EXTENSION:
            return STATUS_UNSUPPORTED_LENGTH
        prefix = host_prefix(command.family, command.prefix, command.length)
        present = self.routes.get(command.vrf, command.family, prefix, command.length) is not None
        if command.opcode == OP_ROUTE_INSERT:
            if present:
                return STATUS_EXISTS
            if is_long(command.family, command.length):
                upper = prefix >> 64
                if not self.routes.long_prefixes(command.vrf, upper):
                    return STATUS_OK if self.anchors.plan(command.vrf, upper).fits else STATUS_TABLE_FULL
            return STATUS_OK
        return STATUS_OK if present else STATUS_NOT_FOUND

    # Commands

    async def run(self, opcode, vrf, family, length, prefix, route=None, expect=None, host_bits=True):
        """Run one command and check its completion, the image and block ownership"""
        bench = self.bench
        width = trie.ADDRESS_BITS.get(family, 128)
        if host_bits and length < width:
            prefix |= self.rng.getrandbits(width - length)
        if route is None:
            route = self.next_route() if opcode != OP_ROUTE_DELETE else 0
        command = Command(opcode, vrf, family, length, prefix, route)
        expected = self.expected_status(command) if expect is None else expect
        command.expected = expected
        memory_before = [dict(table) for table in bench.memory]
        anchors_before = [list(words) for words in bench.anchor_words]
        owned_before = [dict(buddy.owned) for buddy in bench.buddies]
        deferred_before = list(bench.deferred)
        clean = host_prefix(family, prefix, length) if length <= width else prefix
        long_prefix = is_long(family, length) and EXTENSION
        self.watch_anchors(opcode, vrf, clean, length if long_prefix else None)

        await bench.run(command, limit=COMMAND_CYCLES)
        bench.anchor_watch = None
        self.commands += 1
        self.check_completion(command, expected)

        # Update the dictionary and the anchor placement, or check that nothing changed
        if command.status == STATUS_OK:
            upper = clean >> 64
            if opcode == OP_ROUTE_DELETE:
                self.routes.remove(vrf, family, clean, length)
                if long_prefix and not self.routes.long_prefixes(vrf, upper):
                    self.anchors.delete(vrf, upper)
            else:
                if long_prefix and not self.routes.long_prefixes(vrf, upper):
                    self.anchors.insert(vrf, upper, (0, 0))
                self.routes.put(vrf, family, clean, length, route)
            if long_prefix:
                self.check_anchor(vrf, upper)
        else:
            self.check_unchanged(command, memory_before, owned_before, deferred_before, anchors_before)
        self.statuses[command.status] = self.statuses.get(command.status, 0) + 1
        if command.status == STATUS_TABLE_FULL and opcode == OP_ROUTE_DELETE:
            self.full_deletes += 1

        # Walk the image
        full = self.commands % FULL_CHECK_EVERY == 0
        if 0 <= vrf < bench.geometry.vrf_count and family in trie.FAMILIES:
            self.touched.add((vrf, family))
        self.check_lookups(None if full else (vrf, family))
        try:
            check_ownership(self.walker, bench.buddies, bench.deferred, self.tables())
        except BankError as error:
            raise BankError(f"after {command.describe()}: {error}") from None
        return command

    def vrfs(self):
        """The first two VRFs and the last one"""
        return sorted({0, 1, self.bench.geometry.vrf_count - 1})

    def tables(self):
        geometry = self.bench.geometry
        if geometry.vrf_count * len(trie.FAMILIES) > ALL_TABLES_LIMIT:
            return sorted(self.touched)
        return [(vrf, family) for vrf in range(geometry.vrf_count) for family in trie.FAMILIES]

    def check_completion(self, command, expected):
        completion = command.completion
        status = command.status
        name = f"{command.describe()} (seq {command.seq})"
        assert completion & 0xFFFF == command.seq, f"{name}: completion seq {completion & 0xFFFF}"
        assert (completion >> 16) & 0xFF == command.opcode, f"{name}: completion opcode"
        assert completion >> 28 == 0, f"{name}: ecc, reserved or data bits set: {completion:#x}"
        if status == STATUS_TABLE_FULL and expected == STATUS_OK:
            assert command.full, f"{name}: TABLE_FULL with no allocator full"
        else:
            assert status == expected, (
                f"{name}: status {STATUS_NAMES.get(status, status)}, "
                f"expected {STATUS_NAMES.get(expected, expected)}"
            )
        if status == STATUS_OK:
            staged = 2 if command.restore else 1
            assert len(command.stages) == staged, f"{name}: {len(command.stages)} commit words staged"
            table = command.stages[0][0]
            assert command.commit_table == table, f"{name}: commit of table {command.commit_table}"
            if command.restore:
                assert command.stages[1][:2] == command.stages[0][:2], f"{name}: second commit moved"
            if command.opcode == OP_ROUTE_REPLACE:
                assert table in (trie.TABLE_RESULT,) + ANCHOR_TABLES, f"{name}: replace commits table {table}"
                assert not command.writes and not command.grants and not command.anchor_writes
                assert not command.frees, f"{name}: replace filed frees"
        else:
            assert command.commit_table == TABLE_NONE, f"{name}: failed command asked for a token"
            assert not command.stages and not command.writes, f"{name}: failed command wrote a bank"
            assert not command.anchor_writes, f"{name}: failed command moved an anchor"
            assert not command.grants, f"{name}: blocks not returned: {command.grants}"
            assert not command.frees, f"{name}: failed command filed frees"

    def check_unchanged(self, command, memory_before, owned_before, deferred_before, anchors_before=None):
        bench = self.bench
        assert [dict(table) for table in bench.memory] == memory_before, (
            f"{command.describe()}: {STATUS_NAMES[command.status]} changed the image"
        )
        if anchors_before is not None:
            assert [list(words) for words in bench.anchor_words] == anchors_before, (
                f"{command.describe()}: {STATUS_NAMES[command.status]} changed the anchor table"
            )
        released = {(entry[1], entry[2]) for entry in deferred_before} - {
            (entry[1], entry[2]) for entry in bench.deferred
        }
        for allocator in range(ALLOCATORS):
            before = {
                base: level
                for base, level in owned_before[allocator].items()
                if (allocator, base) not in released
            }
            assert bench.buddies[allocator].owned == before, (
                f"{command.describe()}: {STATUS_NAMES[command.status]} changed allocator {allocator}"
            )

    def watch_anchors(self, opcode, vrf, prefix, length):
        """Keep every anchor visible on every write of the command, except one it deletes"""
        watched = set(self.routes.anchors())
        if length is not None and opcode == OP_ROUTE_DELETE:
            held = self.routes.long_prefixes(vrf, prefix >> 64)
            if [(entry[0], entry[1]) for entry in held] == [(prefix, length)]:
                watched.discard((vrf, prefix >> 64))

        def check(bench):
            for key in watched:
                assert bench.anchor_find(*key) is not None, f"cycle {bench.cycle}: anchor {key} is visible nowhere"

        self.bench.anchor_watch = check if watched else None

    def check_anchor(self, vrf, upper):
        """The anchor of a /64 sits where the placement model puts it, in the form its prefixes need"""
        found = self.bench.anchor_find(vrf, upper)
        expected = self.anchors.find(vrf, upper)
        held = self.routes.long_prefixes(vrf, upper)
        if not held:
            assert found is None, f"anchor {vrf}/{upper:#x} left after its last long prefix"
            return
        assert found is not None, f"anchor {vrf}/{upper:#x} missing"
        location = found[0]
        if location[0] == 2:
            assert expected == ("stash", location[1]), f"anchor {vrf}/{upper:#x} in stash {location[1]}, model {expected}"
        else:
            assert expected == location, f"anchor {vrf}/{upper:#x} at {location}, model {expected}"
        trie_form = self.bench.anchor.fields(found[1])[1]
        if self.inline_expected:
            assert trie_form == (len(held) > 1), f"anchor {vrf}/{upper:#x} form {trie_form} with {len(held)} prefixes"

    def check_lookups(self, only=None):
        """Compare the image walk with the dictionary for every prefix and for random keys"""
        checked = 0
        for vrf, family in [only] if only else self.tables():
            width = trie.ADDRESS_BITS[family]
            addresses = []
            for prefix, length in self.routes.prefixes(vrf, family):
                addresses.append(prefix)
                if length < width:
                    addresses.append(prefix | self.rng.getrandbits(width - length))
            addresses += [self.rng.getrandbits(width) for _ in range(RANDOM_KEYS)]
            for address in addresses:
                expected = self.routes.longest_match(vrf, family, address)
                found = self.walker.lookup(vrf, family, address)
                assert found == expected, (
                    f"vrf {vrf} family {family} address {address:#x}: walk gives "
                    f"{found if found is None else hex(found)}, dictionary "
                    f"{expected if expected is None else hex(expected)}"
                )
                checked += 1
        return checked

    async def audit(self, opcode, table, address, data=0, lane=0, expect=STATUS_OK):
        """Run one audit command and check its completion, its commit and the image"""
        bench = self.bench
        command = Command(opcode, table, 0, 0, address)
        command.raw = audit_descriptor(opcode, table, address, data, lane)
        valid = (table <= trie.TABLE_RESULT or table in EXT_TABLES) and address < bench.depth(table)
        stored = bench.read_word(table, address) if valid else 0
        ecc = ECC_CLEAN
        if (table, address) in bench.corrected:
            ecc = ECC_CORRECTED
        if (table, address) in bench.uncorrectable:
            ecc = ECC_UNCORRECTABLE
        memory_before = [dict(words) for words in bench.memory]
        await bench.run(command, limit=COMMAND_CYCLES)
        self.commands += 1

        completion = command.completion
        name = f"{command.describe()} (seq {command.seq})"
        assert completion & 0xFFFF == command.seq, f"{name}: completion seq"
        assert (completion >> 16) & 0xFF == opcode, f"{name}: completion opcode"
        assert command.status == expect, (
            f"{name}: status {STATUS_NAMES.get(command.status)}, expected {STATUS_NAMES.get(expect)}"
        )
        assert not command.writes and not command.grants and not command.frees, f"{name}: wrote an array"
        if opcode == OP_AUDIT_READ and expect == STATUS_OK:
            assert (completion >> 28) & 3 == ecc, f"{name}: ecc {(completion >> 28) & 3}, expected {ecc}"
            assert completion >> 128 == stored, f"{name}: data {completion >> 128:#x}, stored {stored:#x}"
        else:
            assert completion >> 28 == 0, f"{name}: ecc or data set in {completion:#x}"
        if expect == STATUS_OK and opcode != OP_AUDIT_READ:
            width = bench.width(table)
            assert [stage[:3] for stage in command.stages] == [(table, address, data & ((1 << width) - 1))], (
                f"{name}: staged {command.stages}"
            )
            assert command.commit_table == table, f"{name}: commit of table {command.commit_table}"
        else:
            assert not command.stages and command.commit_table == TABLE_NONE, f"{name}: committed"
            assert [dict(words) for words in bench.memory] == memory_before, f"{name}: changed the image"
        self.statuses[command.status] = self.statuses.get(command.status, 0) + 1
        return command

    async def anchor_audit(self, opcode, table, index, data=0, lane=0, zero_lanes=False, expect=STATUS_OK):
        """Run one audit of an anchor way or the stash and return its completion"""
        bench = self.bench
        command = Command(opcode, table, 0, 0, index)
        command.raw = audit_descriptor(opcode, table, index, data, lane) | int(zero_lanes) << 8
        await bench.run(command, limit=COMMAND_CYCLES)
        self.commands += 1
        assert command.status == expect, (
            f"{command.describe()}: status {STATUS_NAMES.get(command.status)}, expected {STATUS_NAMES.get(expect)}"
        )
        committed = expect == STATUS_OK and opcode != OP_AUDIT_READ
        assert (command.commit_table == table) == committed, f"{command.describe()}: commit of {command.commit_table}"
        assert not command.writes and not command.grants and not command.frees
        self.statuses[command.status] = self.statuses.get(command.status, 0) + 1
        return command.completion

    async def insert(self, vrf, family, length, prefix, **options):
        return await self.run(OP_ROUTE_INSERT, vrf, family, length, prefix, **options)

    async def replace(self, vrf, family, length, prefix, **options):
        return await self.run(OP_ROUTE_REPLACE, vrf, family, length, prefix, **options)

    async def delete(self, vrf, family, length, prefix, **options):
        return await self.run(OP_ROUTE_DELETE, vrf, family, length, prefix, **options)

    async def delete_all(self):
        for vrf, family, prefix, length, _ in list(self.routes.items()):
            command = await self.delete(vrf, family, length, prefix, host_bits=False)
            assert command.status == STATUS_OK
        await self.bench.drain_frees()
        self.check_free_counts()

    def check_free_counts(self):
        for allocator, buddy in enumerate(self.bench.buddies):
            assert not buddy.owned, f"allocator {allocator}: blocks still owned {buddy.owned}"
            assert buddy.counts() == buddy.reset_counts(), (
                f"allocator {allocator}: free counts {buddy.counts()}, after reset {buddy.reset_counts()}"
            )
        self.log.info("cycle %d: every free count is back at its reset value", self.bench.cycle)

    def report(self, name):
        bench = self.bench
        latencies = bench.latencies
        occupancy = bench.occupancy
        statuses = ", ".join(
            f"{STATUS_NAMES[status]} {count}" for status, count in sorted(self.statuses.items())
        )
        free = bench.stats["free bank cycles"] / max(1, bench.stats["bank cycles"])
        self.log.info(
            "%s: %d commands (%s), %d cycles, %.1f%% free bank cycles",
            name, self.commands, statuses, bench.cycle, 100 * free,
        )
        if latencies:
            self.log.info(
                "%s: command to completion mean %.0f max %d cycles, command to commit written "
                "mean %.0f max %d cycles",
                name, statistics.mean(latencies), max(latencies), statistics.mean(occupancy), max(occupancy),
            )
        if self.full_deletes:
            self.log.info("%s: %d deletes found no block outside the reserve", name, self.full_deletes)
        self.log.info("%s: bench counts %s", name, dict(sorted(bench.stats.items())))


def cluster_prefix(rng, family, anchors, length):
    """A prefix near one of the anchors, so that prefixes share nodes"""
    width = trie.ADDRESS_BITS[family]
    address = rng.choice(anchors)
    for _ in range(rng.randint(0, 2)):
        if length:
            address ^= 1 << (width - rng.randint(max(1, length - 8), length))
    return host_prefix(family, address, length)


def random_length(rng, family):
    if family == trie.IPV6 and EXTENSION and rng.random() < 0.3:
        return rng.randint(65, 127)
    top = trie.MAX_LENGTH[family]
    if rng.random() < 0.05:
        return rng.randint(0, 7)
    if rng.random() < 0.2:
        return top
    return rng.randint(8, top)


# Directed cases


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_short_words(dut):
    """Default route and the short-A and short-B lengths in both families and VRFs"""
    test = RouteTest(dut, 11)
    await test.start()
    for vrf in test.vrfs():
        for family in trie.FAMILIES:
            width = trie.ADDRESS_BITS[family]
            await test.insert(vrf, family, 0, 0)
            for length in range(1, 8):
                await test.insert(vrf, family, length, test.rng.getrandbits(width))
            await test.insert(vrf, family, 0, 0, expect=STATUS_EXISTS)
            await test.replace(vrf, family, 0, 0)
    for vrf, family, prefix, length, _ in list(test.routes.items()):
        if length == 0:
            await test.delete(vrf, family, length, prefix)
            await test.delete(vrf, family, length, prefix, expect=STATUS_NOT_FOUND)
            await test.insert(vrf, family, length, prefix)
    await test.delete_all()
    test.report("short words")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_stage_depths(dut):
    """Every prefix length down one path, the full-length leaves, then deletes in random order"""
    test = RouteTest(dut, 12)
    await test.start()
    rng = test.rng
    for family in trie.FAMILIES:
        width = trie.ADDRESS_BITS[family]
        top = trie.MAX_LENGTH[family]
        address = rng.getrandbits(width)
        lengths = list(range(8, top + 1))
        rng.shuffle(lengths)
        for length in lengths:
            await test.insert(0, family, length, host_prefix(family, address, length), host_bits=False)
        # A leaf on another branch at every stage
        for length in range(12, top + 1, 4):
            other = address ^ (1 << (width - length))
            await test.insert(1, family, top, other, host_bits=False)
        rng.shuffle(lengths)
        for length in lengths:
            await test.delete(0, family, length, host_prefix(family, address, length), host_bits=False)
    await test.delete_all()
    test.report("stage depths")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_shared_nodes(dut):
    """Delete prefixes whose nodes are shared with siblings, and insert and delete alternately"""
    test = RouteTest(dut, 13)
    await test.start()
    rng = test.rng
    base4 = 0x0A010000
    siblings = [
        (16, base4),
        (24, base4 | 0x0100),
        (24, base4 | 0x0200),
        (25, base4 | 0x0280),
        (28, base4 | 0x0210),
        (32, base4 | 0x0211),
        (32, base4 | 0x0212),
        (20, base4 | 0x1000),
        (16, 0x0A020000),
        (12, 0x0A100000),
    ]
    for length, prefix in siblings:
        await test.insert(0, trie.IPV4, length, prefix, host_bits=False)
    for length, prefix in [(24, base4 | 0x0200), (32, base4 | 0x0211), (16, base4), (28, base4 | 0x0210)]:
        await test.delete(0, trie.IPV4, length, prefix, host_bits=False)
        await test.delete(0, trie.IPV4, length, prefix, host_bits=False, expect=STATUS_NOT_FOUND)

    # IPv6 siblings under one /48
    base6 = 0x20010DB8000100000000000000000000
    for length, offset in [(48, 0), (56, 0x0100), (56, 0x0200), (64, 0x0201), (64, 0x0202), (60, 0x0210)]:
        await test.insert(1, trie.IPV6, length, base6 | (offset << 64), host_bits=False)
    await test.delete(1, trie.IPV6, 56, base6 | (0x0200 << 64), host_bits=False)
    await test.delete(1, trie.IPV6, 64, base6 | (0x0201 << 64), host_bits=False)

    # Insert and delete alternately on one prefix and its neighbours
    for step in range(40):
        prefix = base4 | (rng.choice((0x0300, 0x0211, 0x0280)))
        length = rng.choice((24, 25, 32))
        await test.insert(0, trie.IPV4, length, prefix, host_bits=False)
        await test.delete(0, trie.IPV4, length, prefix, host_bits=False)
    await test.delete_all()
    test.report("shared nodes")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_replace_repeated(dut):
    """Replace one prefix many times in a row, faster than its frees drain"""
    test = RouteTest(dut, 14)
    await test.start()
    test.bench.drain = (800, 1600)
    await test.insert(0, trie.IPV4, 24, 0xC0A80100, host_bits=False)
    await test.insert(0, trie.IPV6, 64, 0x20010DB8000000010000000000000000, host_bits=False)
    for _ in range(40):
        await test.replace(0, trie.IPV4, 24, 0xC0A80100)
        await test.replace(0, trie.IPV6, 64, 0x20010DB8000000010000000000000000)
    await test.replace(0, trie.IPV4, 25, 0xC0A80100, host_bits=False, expect=STATUS_NOT_FOUND)
    await test.delete_all()
    test.report("replace")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_full_bank(dut):
    """Insert at a full node bank, then right after a delete while its free is pending"""
    test = RouteTest(dut, 15)
    await test.start()
    bench = test.bench
    bench.drain = (300, 600)
    stage1 = bench.buddies[0]
    usable = stage1.depth - (1 << stage1.top)
    roots = [(vrf, family, byte) for vrf in test.vrfs() for family in trie.FAMILIES for byte in range(256)]
    test.rng.shuffle(roots)
    placed = []
    for vrf, family, byte in roots[:usable]:
        width = trie.ADDRESS_BITS[family]
        command = await test.insert(vrf, family, 8, byte << (width - 8), host_bits=False)
        assert command.status == STATUS_OK
        placed.append((vrf, family, byte))
    vrf, family, byte = roots[usable]
    width = trie.ADDRESS_BITS[family]
    command = await test.insert(vrf, family, 8, byte << (width - 8), host_bits=False)
    assert command.status == STATUS_TABLE_FULL, "insert at a full bank did not fail"
    test.log.info("cycle %d: insert at a full stage-1 bank completed with TABLE_FULL", bench.cycle)

    # A deeper prefix needs no stage-1 block, so it still fits
    old_vrf, old_family, old_byte = placed[0]
    old_width = trie.ADDRESS_BITS[old_family]
    await test.insert(old_vrf, old_family, 16, (old_byte << (old_width - 8)) | (1 << (old_width - 16)),
                      host_bits=False)

    # The insert right after a delete waits for the stage-1 block in deferred free
    for index in range(1, 4):
        old_vrf, old_family, old_byte = placed[index]
        old_width = trie.ADDRESS_BITS[old_family]
        await test.delete(old_vrf, old_family, 8, old_byte << (old_width - 8), host_bits=False)
        vrf, family, byte = roots[usable + index]
        width = trie.ADDRESS_BITS[family]
        command = await test.insert(vrf, family, 8, byte << (width - 8), host_bits=False)
        assert command.status == STATUS_OK and command.pending, "insert after a delete did not wait"
        test.log.info(
            "cycle %d: insert after a delete waited through %d pending grants",
            bench.cycle, command.pending,
        )
    await test.delete_all()
    test.report("full bank")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_delete_at_full_bank(dut):
    """Deletes that shrink a child array at a full node bank take the reserve and restore it"""
    test = RouteTest(dut, 23)
    await test.start()
    bench = test.bench
    stage2 = bench.buddies[1]
    reserve_only = tuple([0] * stage2.top + [1])

    # Two stage-1 nodes with two children each, then single children until stage 2 is full
    pairs = [(0x01000000, 0x01100000), (0x02000000, 0x02100000)]
    for pair in pairs:
        for prefix in pair:
            await test.insert(0, trie.IPV4, 12, prefix, host_bits=False)
    for byte in range(3, 256):
        command = await test.insert(0, trie.IPV4, 12, byte << 24, host_bits=False)
        if command.status == STATUS_TABLE_FULL:
            break
    await bench.drain_frees()
    assert stage2.counts() == reserve_only, f"stage-2 free counts {stage2.counts()}"
    test.log.info("cycle %d: stage 2 holds only its reserve after %d inserts", bench.cycle, byte)

    # Each delete needs a new one-node array, takes it from the reserve and gives it back
    for number, (_, prefix) in enumerate(pairs):
        command = await test.delete(0, trie.IPV4, 12, prefix, host_bits=False)
        assert command.status == STATUS_OK and command.reserve_used, "the delete did not take the reserve"
        assert command.restore and command.trims, "the delete did not restore the reserve"
        await bench.drain_frees()
        assert stage2.top_free() == 1, f"reserve not whole after the delete: {stage2.counts()}"
        test.log.info(
            "cycle %d: delete %d at a full stage-2 bank restored the reserve in %d cycles, free counts %s",
            bench.cycle, number + 1, command.done - command.accepted, stage2.counts(),
        )

        # Fill the piece of the old block that came back, so the next delete needs the reserve again
        if number == 0:
            await test.insert(0, trie.IPV4, 12, byte << 24, host_bits=False)
            await bench.drain_frees()
            assert stage2.counts() == reserve_only, f"stage-2 free counts {stage2.counts()}"
    await test.delete_all()
    test.report("delete at a full bank")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_busy_banks(dut):
    """Hold the banks busy while the arrays are written and while the commit word is staged"""
    test = RouteTest(dut, 16)
    await test.start()
    bench = test.bench
    base = 0x0A000000
    for length in (16, 24):
        await test.insert(0, trie.IPV4, length, base, host_bits=False)
    for delay in (20, 60, 120, 200):
        for table in range(trie.TABLE_RESULT + 1):
            bench.forced_busy[table] = bench.cycle + delay + test.rng.randint(100, 400)
        command = await test.insert(0, trie.IPV4, 32, base | test.rng.getrandbits(8), host_bits=False)
        if command.status == STATUS_OK:
            assert command.requested > max(cycle for _, _, cycle in command.writes)
        for table in range(trie.TABLE_RESULT + 1):
            bench.forced_busy[table] = bench.cycle + delay + test.rng.randint(100, 400)
        await test.delete(0, trie.IPV4, 24, base, host_bits=False)
        await test.insert(0, trie.IPV4, 24, base, host_bits=False)
    await test.delete_all()
    test.report("busy banks")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_ecc_errors(dut):
    """Uncorrectable words on the path and in a copied array end the command with ECC_ERROR"""
    test = RouteTest(dut, 17)
    await test.start()
    bench = test.bench
    geometry = bench.geometry
    base = 0x0A0B0000
    await test.insert(0, trie.IPV4, 16, base, host_bits=False)
    await test.insert(0, trie.IPV4, 24, base | 0x0100, host_bits=False)
    await test.insert(0, trie.IPV4, 24, base | 0x0200, host_bits=False)
    await test.insert(0, trie.IPV4, 3, 0x20000000, host_bits=False)

    # Name each word when its case runs, because every commit moves arrays
    def path(address):
        return test.walker.path(0, trie.IPV4, address)

    def root_word():
        return path(base | 0x0100)[0][:2]

    def stage3_node():
        return path(base | 0x0100)[3][:2]

    def sibling_node():
        # The /24 nodes at stage 5 are siblings in the child array of the stage-4 node
        return trie.node_table(5), geometry.split_node(path(base | 0x0100)[4][2])[2] + 1

    def result_entry():
        return trie.TABLE_RESULT, geometry.split_node(path(base)[3][2])[3]

    def short_word():
        return trie.TABLE_SHORT_A, trie.short_a_address(0, trie.IPV4)

    cases = [
        (root_word, OP_ROUTE_INSERT, 24, base | 0x0300),
        (stage3_node, OP_ROUTE_DELETE, 24, base | 0x0100),
        (sibling_node, OP_ROUTE_INSERT, 24, base | 0x0400),
        (result_entry, OP_ROUTE_INSERT, 17, base),
        (short_word, OP_ROUTE_REPLACE, 3, 0x20000000),
    ]
    for name, opcode, length, prefix in cases:
        word = name()
        bench.uncorrectable.add(word)
        await test.run(opcode, 0, trie.IPV4, length, prefix, host_bits=False, expect=STATUS_ECC_ERROR)
        bench.uncorrectable.discard(word)
        await test.run(opcode, 0, trie.IPV4, length, prefix, host_bits=False)

    # A replace reads no result entry, so it rewrites an uncorrectable one
    stage5 = geometry.split_node(test.walker.path(0, trie.IPV4, base | 0x0200)[-1][2])
    bench.uncorrectable.add((trie.TABLE_RESULT, stage5[3]))
    await test.replace(0, trie.IPV4, 24, base | 0x0200, host_bits=False)
    assert (trie.TABLE_RESULT, stage5[3]) not in bench.uncorrectable
    await test.delete_all()
    test.report("ECC errors")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_refused(dut):
    """Bad fields and unsupported IPv6 lengths complete without touching a bank"""
    test = RouteTest(dut, 18)
    await test.start()
    geometry = test.bench.geometry
    await test.insert(0, trie.IPV4, 20, 0x0A000000, host_bits=False)
    for opcode in (OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE):
        await test.run(opcode, geometry.vrf_count, trie.IPV4, 8, 0x0A000000)
        await test.run(opcode, 0x1FF, trie.IPV6, 8, 0)
        await test.run(opcode, 0, trie.IPV4, 33, 0x0A000000)
        await test.run(opcode, 0, trie.IPV6, 129, 0)
        await test.run(opcode, 0, trie.IPV6, 255, 0)
        for length in (65, 100, 127):
            await test.run(opcode, 0, trie.IPV6, length, 1 << 127)
        await test.run(opcode, 0, trie.IPV4, 20, 0x0A000000, route=NEXT_HOP_DEPTH[test.build])
        await test.run(opcode, 0, trie.IPV4, 20, 0x0A000000, route=(1 << 16) | ECMP_GROUPS[test.build])
    await test.delete_all()
    test.report("refused")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_reset_mid_command(dut):
    """Reset while a command writes its arrays, then take a command in the first cycle after reset"""
    test = RouteTest(dut, 19)
    await test.start()
    bench = test.bench
    for length in (8, 16, 24):
        await test.insert(0, trie.IPV4, length, 0x0A141E00, host_bits=False)
    for wait in (3, 9, 25, 60, 110):
        bench.offer(Command(OP_ROUTE_INSERT, 1, trie.IPV6, 64, 0x20010DB8 << 96, route=5))
        for _ in range(wait):
            await bench.step()
        await bench.reset(cycles=2)
        test.restart()
        test.log.info("cycle %d: reset %d cycles into an insert", bench.cycle, wait)
        await test.insert(0, trie.IPV4, 32, 0x0A141E01, host_bits=False)
        await test.insert(1, trie.IPV6, 64, 0x20010DB8 << 96, host_bits=False)

    # Reset while a second long prefix turns its anchor into a trie
    if EXTENSION:
        for wait in (5, 30, 90, 200):
            await test.insert(0, trie.IPV6, 100, LONG_BASE | 0x1234_5678 << 28, host_bits=False)
            bench.offer(Command(OP_ROUTE_INSERT, 0, trie.IPV6, 120, LONG_BASE | 0x1234_5678_9A << 8, route=6))
            for _ in range(wait):
                await bench.step()
            await bench.reset(cycles=2)
            test.restart()
            test.log.info("cycle %d: reset %d cycles into a long-prefix insert", bench.cycle, wait)
            await test.insert(0, trie.IPV6, 127, LONG_BASE | 0x42, host_bits=False)
            await test.delete_all()
    await test.delete_all()
    test.report("reset")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_audits(dut):
    """Audit reads, writes and repairs of the route tables"""
    test = RouteTest(dut, 20)
    await test.start()
    bench = test.bench
    geometry = bench.geometry
    base = 0x0A0B0000
    await test.insert(0, trie.IPV4, 3, 0x20000000, host_bits=False)
    await test.insert(0, trie.IPV4, 6, 0x24000000, host_bits=False)
    await test.insert(0, trie.IPV4, 16, base, host_bits=False)
    await test.insert(0, trie.IPV4, 24, base | 0x0100, host_bits=False)
    await test.insert(1, trie.IPV6, 64, 0x20010DB8 << 96, host_bits=False)

    # Read every word on a path, the short words and a result entry
    words = [word[:2] for word in test.walker.path(0, trie.IPV4, base | 0x0100)]
    words += [word[:2] for word in test.walker.path(1, trie.IPV6, 0x20010DB8 << 96)]
    words.append((trie.TABLE_SHORT_A, trie.short_a_address(0, trie.IPV4)))
    words.append((trie.TABLE_SHORT_B, trie.short_b_address(0, trie.IPV4, 2)))
    pointer = test.walker.result_pointer(0, trie.IPV4, base | 0x0100)
    words.append((trie.TABLE_RESULT, pointer))
    words.append((trie.node_table(9), geometry.depth(trie.node_table(9)) - 1))
    for table, address in words:
        await test.audit(OP_AUDIT_READ, table, address)

    # Corrected and uncorrectable words
    node = words[2]
    bench.corrected.add(node)
    await test.audit(OP_AUDIT_READ, *node)
    await test.audit(OP_AUDIT_REPAIR, *node, data=bench.read_word(*node), expect=STATUS_NOT_REPAIRED)
    bench.corrected.discard(node)
    bench.uncorrectable.add(node)
    await test.audit(OP_AUDIT_READ, *node)
    await test.audit(OP_AUDIT_REPAIR, *node, data=bench.read_word(*node))
    assert node not in bench.uncorrectable
    await test.audit(OP_AUDIT_REPAIR, *node, data=bench.read_word(*node), expect=STATUS_NOT_REPAIRED)

    # Rewrite a result entry, with bits above its width ignored
    route = (1 << 16) | 3
    await test.audit(OP_AUDIT_WRITE, trie.TABLE_RESULT, pointer, data=route | (0x5A << 40))
    test.routes.put(0, trie.IPV4, base | 0x0100, 24, route)
    test.check_lookups()
    bench.uncorrectable.add((trie.TABLE_RESULT, pointer))
    await test.audit(OP_AUDIT_WRITE, trie.TABLE_RESULT, pointer, data=route)
    test.check_lookups()

    # Another engine's table and a second lane
    await test.audit(OP_AUDIT_READ, 20, 0, expect=STATUS_BAD_COMMAND)
    await test.audit(OP_AUDIT_WRITE, 20, 0, expect=STATUS_BAD_COMMAND)
    await test.audit(OP_AUDIT_READ, trie.TABLE_RESULT, 0, lane=1, expect=STATUS_BAD_COMMAND)
    await test.delete_all()
    test.report("audits")


# Long prefixes

LONG_BASE = 0x20010DB8_00A0_0000 << 64


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_long_prefixes(dut):
    """A /127 alone, then /65, /96 and /127 on one /64 in every insert and delete order"""
    test = RouteTest(dut, 31)
    await test.start()
    ipv6 = trie.IPV6
    await test.insert(0, ipv6, 48, LONG_BASE, host_bits=False)
    await test.insert(0, ipv6, 64, LONG_BASE, host_bits=False)

    # One /127 is held inline in its anchor
    await test.insert(0, ipv6, 127, LONG_BASE | 0x1234, host_bits=False)
    await test.insert(0, ipv6, 127, LONG_BASE | 0x1234, host_bits=False)
    await test.replace(0, ipv6, 127, LONG_BASE | 0x1234, host_bits=False)
    await test.replace(0, ipv6, 126, LONG_BASE | 0x1234, host_bits=False)
    await test.delete(0, ipv6, 127, LONG_BASE | 0x1234, host_bits=False)
    await test.delete(0, ipv6, 127, LONG_BASE | 0x1234, host_bits=False)
    test.log.info("cycle %d: a /127 inserted, replaced and deleted inline", test.bench.cycle)

    # Every order of inserts and deletes of three prefixes under one /64
    prefixes = [(65, LONG_BASE | 0x8000_0000_0000_0000), (96, LONG_BASE | 0x8000_0000_0005_0000),
                (127, LONG_BASE | 0x8000_0000_0005_0abc)]
    orders = list(itertools.permutations(range(3)))
    for number, inserts in enumerate(orders):
        for index in inserts:
            await test.insert(0, ipv6, *prefixes[index], host_bits=False)
        await test.replace(0, ipv6, *prefixes[inserts[1]], host_bits=False)
        for index in orders[(number + len(orders) // 2) % len(orders)]:
            await test.delete(0, ipv6, *prefixes[index], host_bits=False)
    test.check_lookups()
    await test.delete_all()
    test.report("long prefixes")


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_long_many(dut):
    """Many long prefixes under one /64, inline to trie and back to inline, then gone"""
    test = RouteTest(dut, 32)
    await test.start()
    rng = test.rng
    ipv6 = trie.IPV6
    await test.insert(0, ipv6, 56, LONG_BASE, host_bits=False)
    await test.insert(0, ipv6, 64, LONG_BASE, host_bits=False)
    prefixes = set()
    while len(prefixes) < 40:
        length = rng.choice((65, 68, 72, 80, 96, 100, 112, 120, 126, 127) + tuple(range(65, 128)))
        prefixes.add((length, host_prefix(ipv6, LONG_BASE | rng.choice((0x8000, 0x8001, 0xFFFF)) << 48 |
                                          rng.getrandbits(48), length)))
    order = sorted(prefixes)
    rng.shuffle(order)
    for number, (length, prefix) in enumerate(order):
        await test.insert(0, ipv6, length, prefix, host_bits=False)
        if number == 0:
            test.log.info("cycle %d: first long prefix held inline", test.bench.cycle)
    test.log.info("cycle %d: %d long prefixes under one /64 in a trie", test.bench.cycle, len(order))
    for length, prefix in rng.sample(order, 8):
        await test.replace(0, ipv6, length, prefix, host_bits=False)

    # Delete down to one, which the anchor holds inline again, then the last
    rng.shuffle(order)
    for length, prefix in order:
        await test.delete(0, ipv6, length, prefix, host_bits=False)
    test.check_lookups()
    await test.delete_all()
    test.report("many long prefixes")


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_long_full(dut):
    """TABLE_FULL with no anchor place and with a full extension bank, changing nothing"""
    test = RouteTest(dut, 33)
    await test.start()
    bench = test.bench
    ipv6 = trie.IPV6

    def counts():
        return [buddy.counts() for buddy in bench.buddies]

    # Fill the anchor table with one /127 per /64 until the placement model finds no place
    number = 0
    refused = 0
    while refused < 2:
        number += 1
        prefix = (0x20010DB8_0B00_0000 + number) << 64 | 0x10
        command = await test.insert(1, ipv6, 127, prefix, host_bits=False)
        if command.status == STATUS_TABLE_FULL:
            refused += 1
            test.log.info("cycle %d: anchor table full with %d anchors, insert refused with free counts "
                          "unchanged", bench.cycle, len(test.routes.anchors()))
    assert test.anchors.stash_count() == ANCHOR_STASH_ENTRIES, "stimulus: the stash never filled"

    # A /64 anchored in the stash turns into a trie, grows, and shrinks back to inline form
    vrf, upper = next(entry.key for entry in test.anchors.stash if entry is not None)
    for length, low in ((100, 0x1234_5678 << 28), (112, 0x1234_5678_9A << 16), (68, 0x3 << 60)):
        await test.insert(vrf, ipv6, length, upper << 64 | low, host_bits=False)
    assert bench.anchor_find(vrf, upper)[0][0] == 2, "stimulus: the anchor left the stash"
    for length, low in ((112, 0x1234_5678_9A << 16), (68, 0x3 << 60)):
        await test.delete(vrf, ipv6, length, upper << 64 | low, host_bits=False)
    test.log.info("cycle %d: a stash anchor went from inline to trie form and back", bench.cycle)
    await test.delete_all()
    assert counts() == [buddy.reset_counts() for buddy in bench.buddies]

    # Three /68s under one /64 take a block of four nodes in extension bank 2, then two /68s under
    # each further /64 a block of two, until the bank is full
    stage2 = bench.buddies[EXT_ALLOCATOR]
    triple = 0x20010DB8_0CFF_0000 << 64
    for nibble in (1, 5, 9):
        await test.insert(0, ipv6, 68, triple | nibble << 60, host_bits=False)
    placed = 0
    while True:
        upper = (0x20010DB8_0C00_0000 + placed) << 64
        await test.insert(0, ipv6, 68, upper | 1 << 60, host_bits=False)
        before = counts()
        command = await test.insert(0, ipv6, 68, upper | 9 << 60, host_bits=False)
        if command.status == STATUS_TABLE_FULL:
            assert counts() == before, "a refused insert changed the free counts"
            break
        placed += 1
    test.log.info("cycle %d: extension bank 2 full after %d tries, free counts %s", bench.cycle, placed,
                  stage2.counts())
    assert stage2.counts() == tuple([0] * stage2.top + [1]), f"bank 2 holds more than its reserve: {stage2.counts()}"

    # A delete that shrinks the first node's child array takes the reserve, commits at the anchor,
    # then restores the reserve with a second commit of the anchor
    command = await test.delete(0, ipv6, 68, triple | 5 << 60, host_bits=False)
    assert command.reserve_used and command.restore and command.trims, "the delete did not restore the reserve"
    assert command.commit_table in TABLE_ANCHOR_WAYS + (TABLE_ANCHOR_STASH,), f"commit of {command.commit_table}"
    await bench.drain_frees()
    assert stage2.top_free() == 1, f"reserve not whole after the delete: {stage2.counts()}"
    test.log.info("cycle %d: delete at a full extension bank restored the reserve with two anchor commits",
                  bench.cycle)
    await test.delete_all()
    test.report("long prefixes at full tables")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_long_ecc(dut):
    """Uncorrectable anchor buckets and extension nodes on the path end the command with ECC_ERROR"""
    test = RouteTest(dut, 34)
    await test.start()
    bench = test.bench
    ipv6 = trie.IPV6
    upper = LONG_BASE >> 64
    prefixes = [(72, LONG_BASE | 0x12 << 56), (96, LONG_BASE | 0x1234_5678 << 32), (120, LONG_BASE | 0x1234_5678_9ABC << 8)]
    for length, prefix in prefixes:
        await test.insert(0, ipv6, length, prefix, host_bits=False)
    path = test.walker.ext_path(0, prefixes[2][1])
    assert len(path) >= 5, "stimulus: the path is too short"

    # A node on the path of an insert and of a delete
    for word, opcode, length, prefix in (
        (path[2][:2], OP_ROUTE_INSERT, 112, prefixes[2][1]),
        (path[-1][:2], OP_ROUTE_DELETE, *prefixes[2]),
    ):
        bench.uncorrectable.add(word)
        await test.run(opcode, 0, ipv6, length, prefix, host_bits=False, expect=STATUS_ECC_ERROR)
        bench.uncorrectable.discard(word)
        await test.run(opcode, 0, ipv6, length, prefix, host_bits=False)

    # Both home buckets of the anchor
    for way in range(2):
        bucket = anchor_home(way, 0, upper)
        bench.anchor_lost[(way, bucket)] = {way + 1}
        await test.run(OP_ROUTE_DELETE, 0, ipv6, *prefixes[0], host_bits=False, expect=STATUS_ECC_ERROR)
        await test.run(OP_ROUTE_INSERT, 0, ipv6, 99, LONG_BASE, host_bits=False, expect=STATUS_ECC_ERROR)
        bench.anchor_lost.clear()

    # A node of the other prefix's chain when a delete leaves one prefix
    await test.delete(0, ipv6, *prefixes[0], host_bits=False)
    await test.insert(0, ipv6, 112, prefixes[2][1], host_bits=False)
    chain = test.walker.ext_path(0, prefixes[2][1])
    bench.uncorrectable.add(chain[-1][:2])
    await test.run(OP_ROUTE_DELETE, 0, ipv6, *prefixes[1], host_bits=False, expect=STATUS_ECC_ERROR)
    bench.uncorrectable.clear()
    await test.delete(0, ipv6, *prefixes[1], host_bits=False)
    assert not test.bench.anchor.fields(bench.anchor_find(0, upper)[1])[1], "the anchor is not inline"
    await test.delete_all()
    test.report("long-prefix ECC errors")


def lane_of(word, widths, lane):
    return word >> sum(widths[:lane]) & mask(widths[lane])


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_long_audits(dut):
    """Audits of the anchor ways, the anchor stash and the extension banks"""
    test = RouteTest(dut, 35)
    await test.start()
    bench = test.bench
    ipv6 = trie.IPV6
    layout = bench.anchor
    prefixes = [(80, LONG_BASE | 0xABCD << 48), (100, LONG_BASE | 0xABCD_1234_5 << 28), (127, LONG_BASE | 0x5000 << 48)]
    for length, prefix in prefixes:
        await test.insert(0, ipv6, length, prefix, host_bits=False)
    await test.insert(0, ipv6, 127, (LONG_BASE + (1 << 64)) | 0x20, host_bits=False)

    # Read, write and repair extension bank words, tables 47 to 61
    path = test.walker.ext_path(0, prefixes[1][1])
    for table, address, _ in path:
        await test.audit(OP_AUDIT_READ, table, address)
    table, address, word = path[0]
    bench.corrected.add((table, address))
    await test.audit(OP_AUDIT_READ, table, address)
    await test.audit(OP_AUDIT_REPAIR, table, address, data=word, expect=STATUS_NOT_REPAIRED)
    bench.corrected.clear()
    bench.uncorrectable.add((table, address))
    await test.audit(OP_AUDIT_REPAIR, table, address, data=word)
    assert (table, address) not in bench.uncorrectable
    await test.audit(OP_AUDIT_WRITE, TABLE_EXT2 + 14, 5, data=bench.read_word(TABLE_EXT2 + 14, 5))
    for table in EXT_TABLES:
        await test.audit(OP_AUDIT_READ, table, bench.depth(table) - 1)
    test.check_lookups()

    # Read every lane of an inline anchor's bucket, then write one lane: the word commits with
    # every entry invalid whatever the lane data. A trie anchor's blocks would stay lost until reset.
    location, _ = bench.anchor_find(0, (LONG_BASE >> 64) + 1)
    port, bucket, _ = location
    assert port < 2, "stimulus: the anchor sits in the stash"
    assert bench.anchor_find(0, LONG_BASE >> 64)[0][:2] != (port, bucket), "stimulus: the trie shares the bucket"
    widths = secded.lane_widths(layout.bucket_bits)
    word = bench.anchor_words[port][bucket]
    for lane in range(len(widths)):
        completion = await test.anchor_audit(OP_AUDIT_READ, TABLE_ANCHOR_WAYS[port], bucket, lane=lane)
        assert completion >> 128 == lane_of(word, widths, lane), f"lane {lane}: {completion >> 128:#x}"
    other = bench.anchor_words[1 - port][3]
    completion = await test.anchor_audit(OP_AUDIT_READ, TABLE_ANCHOR_WAYS[1 - port], 3, lane=5)
    assert completion >> 128 == lane_of(other, widths, 5), f"other way lane 5: {completion >> 128:#x}"
    await test.anchor_audit(OP_AUDIT_REPAIR, TABLE_ANCHOR_WAYS[port], bucket, lane=0,
                            data=lane_of(word, widths, 0), expect=STATUS_NOT_REPAIRED)
    data = lane_of(word, widths, 1)
    await test.anchor_audit(OP_AUDIT_WRITE, TABLE_ANCHOR_WAYS[port], bucket, lane=1, data=data)
    written = bench.anchor_words[port][bucket]
    for slot in range(ANCHOR_SLOTS):
        assert not layout.fields(layout.slot(written, slot))[0], f"slot {slot} still valid after the audit write"
    valid_bits = sum(1 << (slot * layout.entry_bits + layout.entry_bits - 1) for slot in range(ANCHOR_SLOTS))
    assert written == word & ~valid_bits, "the audit write changed more than the valid bits"
    test.log.info("cycle %d: audit write of anchor table %d bucket %d left every entry invalid",
                  bench.cycle, TABLE_ANCHOR_WAYS[port], bucket)

    # Software re-adds the long prefixes of every /64 homed in the bucket
    lost = {(vrf, upper) for vrf, upper in test.routes.anchors() if bench.anchor_find(vrf, upper) is None}
    for vrf, upper in lost:
        held = test.routes.long_prefixes(vrf, upper)
        for prefix, length, _ in held:
            test.routes.remove(vrf, ipv6, prefix, length)
        test.anchors.delete(vrf, upper)
        for prefix, length, route in held:
            await test.insert(vrf, ipv6, length, prefix, route=route, host_bits=False)
    test.check_lookups()

    # An uncorrectable lane, repaired with the bucket invalidated
    bench.anchor_lost[(port, bucket)] = {3}
    completion = await test.anchor_audit(OP_AUDIT_READ, TABLE_ANCHOR_WAYS[port], bucket, lane=3)
    assert (completion >> 28) & 3 == ECC_UNCORRECTABLE
    await test.anchor_audit(OP_AUDIT_REPAIR, TABLE_ANCHOR_WAYS[port], bucket, lane=3, data=0, zero_lanes=True)
    assert bench.anchor_words[port][bucket] == 0 and (port, bucket) not in bench.anchor_lost
    for vrf, upper in {(vrf, upper) for vrf, upper in test.routes.anchors() if bench.anchor_find(vrf, upper) is None}:
        held = test.routes.long_prefixes(vrf, upper)
        for prefix, length, _ in held:
            test.routes.remove(vrf, ipv6, prefix, length)
        test.anchors.delete(vrf, upper)
        for prefix, length, route in held:
            await test.insert(vrf, ipv6, length, prefix, route=route, host_bits=False)

    # The stash is read only
    entry = layout.inline(1, 0x1234, 127, 0x42, 7)
    bench.anchor_words[2][5] = entry
    stash_widths = secded.lane_widths(layout.entry_bits)
    for lane in range(2):
        completion = await test.anchor_audit(OP_AUDIT_READ, TABLE_ANCHOR_STASH, 5, lane=lane)
        assert completion >> 128 == lane_of(entry, stash_widths, lane)
    await test.anchor_audit(OP_AUDIT_WRITE, TABLE_ANCHOR_STASH, 5, lane=0, expect=STATUS_BAD_COMMAND)
    bench.anchor_words[2][5] = 0
    await test.delete_all()
    test.report("long-prefix audits")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_anchor_audit_turn(dut):
    """A route command offered right behind an anchor audit is taken two cycles after the audit ends"""
    test = RouteTest(dut, 37)
    await test.start()
    bench = test.bench
    if not EXTENSION:
        return
    prefix = 0x0A000000
    for opcode, table in ((OP_AUDIT_READ, TABLE_ANCHOR_WAYS[0]), (OP_AUDIT_WRITE, TABLE_ANCHOR_WAYS[1]),
                          (OP_AUDIT_READ, TABLE_ANCHOR_STASH)):
        await test.anchor_audit(opcode, table, 3, lane=0)
        ended = bench.cycle
        prefix += 1 << 8
        command = await test.insert(0, trie.IPV4, 24, prefix, host_bits=False)
        assert command.status == STATUS_OK, command.describe()
        assert command.accepted == ended + 2, (
            f"audit of table {table} ended in cycle {ended}, next command taken in cycle {command.accepted}"
        )
        test.log.info("cycle %d: audit of table %d ended, next command taken in cycle %d", ended, table,
                      command.accepted)
    await test.delete_all()
    test.report("anchor audit turn")


@cocotb.test(timeout_time=20, timeout_unit="sec")
async def test_long_rate(dut):
    """Cycles per long-prefix change with lookups on 83% of the slots of every bank"""
    test = RouteTest(dut, 36)
    await test.start()
    bench = test.bench
    bench.turn_delay = (0, 2)
    bench.long_turn_rate = 0.0
    bench.busy_rate = 0.0
    rng = test.rng
    uppers = [LONG_BASE + (number << 64) for number in range(4)]
    start = len(bench.latencies)
    for _ in range(300):
        live = [(prefix, length) for prefix, length in test.routes.prefixes(0, trie.IPV6) if length > 64]
        if live and (len(live) > 30 or rng.random() < 0.4):
            prefix, length = rng.choice(live)
            await test.delete(0, trie.IPV6, length, prefix, host_bits=False)
        else:
            length = rng.choice((65, 72, 96, 112, 120, 126, 127, 127))
            await test.insert(0, trie.IPV6, length, host_prefix(trie.IPV6, rng.choice(uppers) |
                                                               rng.getrandbits(64), length))
    occupancy = bench.occupancy[start:]
    test.report("long-prefix rate")
    test.log.info(
        "long-prefix rate: %d changes, command to commit written mean %.0f max %d cycles, target %d",
        len(occupancy), statistics.mean(occupancy), max(occupancy), RATE_TARGET,
    )
    assert statistics.mean(occupancy) < RATE_TARGET, "long-prefix changes are slower than the target"
    assert max(occupancy) < RATE_TARGET, "a long-prefix change took longer than the target"
    await test.delete_all()


DIRECTED_TESTS = [
    "test_audits",
    "test_short_words",
    "test_stage_depths",
    "test_shared_nodes",
    "test_replace_repeated",
    "test_busy_banks",
    "test_ecc_errors",
    "test_refused",
    "test_reset_mid_command",
    "test_rate",
    "test_long_prefixes",
    "test_long_many",
    "test_long_ecc",
    "test_long_audits",
    "test_anchor_audit_turn",
    "test_long_rate",
]

# A build without the extension keeps UNSUPPORTED_LENGTH for /65 to /127
NO_EXTENSION_TESTS = ["test_refused", "test_short_words", "test_stage_depths"]


# Random commands


async def random_commands(test, count, live_limit, spread=6):
    rng = test.rng
    anchors = {
        family: [rng.getrandbits(trie.ADDRESS_BITS[family]) for _ in range(spread)]
        for family in trie.FAMILIES
    }
    for step in range(count):
        vrf = rng.choice(test.vrfs())
        family = rng.choice(trie.FAMILIES)
        live = list(test.routes.prefixes(vrf, family))
        roll = rng.random()
        if live and (roll < 0.3 or (test.routes.count() > live_limit and roll < 0.7)):
            prefix, length = rng.choice(live)
            await test.delete(vrf, family, length, prefix)
        elif live and roll < 0.45:
            prefix, length = rng.choice(live)
            await test.replace(vrf, family, length, prefix)
        elif live and roll < 0.5:
            prefix, length = rng.choice(live)
            await test.insert(vrf, family, length, prefix)
        elif roll < 0.52:
            length = rng.choice((33, 65, 99, 129)) if family == trie.IPV6 else 33
            await test.run(rng.choice(list(OP_NAMES)), vrf, family, length, rng.getrandbits(32))
        else:
            length = random_length(rng, family)
            prefix = cluster_prefix(rng, family, anchors[family], length)
            opcode = OP_ROUTE_INSERT
            if rng.random() < 0.1:
                opcode = rng.choice((OP_ROUTE_REPLACE, OP_ROUTE_DELETE))
            await test.run(opcode, vrf, family, length, prefix)
        if (step + 1) % 250 == 0:
            test.log.info(
                "cycle %d: %d random commands, %d prefixes live, statuses %s",
                test.bench.cycle, step + 1, test.routes.count(),
                {STATUS_NAMES[status]: total for status, total in sorted(test.statuses.items())},
            )


@cocotb.test(timeout_time=20, timeout_unit="sec")
async def test_random(dut):
    """Mixed commands over every VRF and both families, then everything deleted"""
    test = RouteTest(dut, 21)
    await test.start()
    await random_commands(test, 2400, live_limit=70)
    test.check_lookups()

    # Fill the banks with prefixes that share less, until inserts find them full
    await random_commands(test, 600, live_limit=400, spread=40)
    test.check_lookups()
    assert test.statuses.get(STATUS_TABLE_FULL), "the random commands never filled a bank"
    await test.delete_all()
    test.report("random")


@cocotb.test(timeout_time=20, timeout_unit="sec")
async def test_rate(dut):
    """Cycles per route change with lookups on 83% of the slots of every bank"""
    test = RouteTest(dut, 22)
    await test.start()
    bench = test.bench
    bench.turn_delay = (0, 2)
    bench.long_turn_rate = 0.0
    bench.busy_rate = 0.0
    rng = test.rng
    anchors = [rng.getrandbits(32) for _ in range(4)]
    start = len(bench.latencies)
    for _ in range(400):
        live = list(test.routes.prefixes(0, trie.IPV4))
        if live and (len(live) > 40 or rng.random() < 0.4):
            prefix, length = rng.choice(live)
            await test.delete(0, trie.IPV4, length, prefix, host_bits=False)
        else:
            length = rng.choice((16, 20, 24, 24, 28, 32, 32))
            await test.insert(0, trie.IPV4, length, cluster_prefix(rng, trie.IPV4, anchors, length))
    latencies = bench.latencies[start:]
    occupancy = bench.occupancy[start:]
    test.report("rate")
    free = bench.stats["free bank cycles"] / bench.stats["bank cycles"]
    test.log.info(
        "rate: %d IPv4 changes with %.1f%% of bank cycles free, command to completion mean %.0f max %d "
        "cycles, command to commit written mean %.0f max %d cycles, target %d",
        len(latencies), 100 * free, statistics.mean(latencies), max(latencies),
        statistics.mean(occupancy), max(occupancy), RATE_TARGET,
    )
    assert statistics.mean(occupancy) < RATE_TARGET, "route changes are slower than the target"
    await test.delete_all()


# The random run needs the small build's tight banks, the others run on both extremes
BUILD_TESTS = {"small": None, "default": DIRECTED_TESTS, "small-no-extension": NO_EXTENSION_TESTS}


@pytest.mark.parametrize("variant", sorted(BUILD_TESTS))
def test_route_engine(variant, monkeypatch):
    build = variant.split("-")[0]
    defines = {}
    monkeypatch.setenv("APL_BUILD", build)
    if variant.endswith("no-extension"):
        monkeypatch.setenv("APL_EXT_DEPTH", "0")
        defines["APL_EXT_DEPTH"] = 0
    apl_sim.run(
        "apl_route_engine_tb",
        "test_route_engine",
        build=build,
        sources=route_sources() + ["dv/tests/unit/route/apl_route_engine_tb.sv"],
        defines=defines,
        seed=5,
        name=f"route/engine_{variant}",
        testcase=BUILD_TESTS[variant],
    )


def route_sources():
    """Engine sources and checkers that the shared file lists do not name yet"""
    root = HERE.parents[3]
    listed = (root / "rtl" / "apl_sources.f").read_text()
    checkers = (root / "dv" / "sva" / "apl_sva.f").read_text()
    sources = []
    for name in (
        "apl_route_pkg",
        "apl_route_port",
        "apl_route_issue",
        "apl_route_path",
        "apl_route_plan",
        "apl_route_copy",
        "apl_route_alloc",
        "apl_route_control",
        "apl_route_engine",
    ):
        if f"{name}.sv" not in listed:
            sources.append(f"rtl/update/{name}.sv")
    for name in ("apl_route_engine_chk", "apl_route_binds"):
        if f"{name}.sv" not in checkers:
            sources.append(f"dv/sva/{name}.sv")
    return sources
