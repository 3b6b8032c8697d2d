"""Top-level IPv6 host table tests"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import host_table  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import secded  # noqa: E402
import trie_image as trie  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from apl_model import IPV4, IPV6, KIND_GROUP, STATUS_ECC_ERROR, STATUS_OK  # noqa: E402
from route_commands import delete, fence, insert, replace  # noqa: E402
from test_top_routes import RouteTest, check_offered  # noqa: E402

SEED = 6121
HOST_TABLES = host_table.TABLE_WAYS + (host_table.TABLE_STASH,)


class HostTest(RouteTest):
    """Route test whose model places /128 routes and whose runner takes audits and injections"""

    audits_host = True
    # Lanes that hold an injected single-bit error, which audits report as corrected until a
    # commit rewrites the word (scrub is off, SCRUB_INTERVAL 0)
    corrected = frozenset()

    def make_model(self):
        return host.HostRouteModel(self.build)

    async def body(self):
        self.rng = random.Random(self.seed + self.seed_offset)
        self.runner = host.HostRunner(self, self.window)
        self.runner.start()
        self.traffic = host.HostTraffic(self.build, self.seed + self.seed_offset + 1)
        self.reset_counts = commands.reset_free_counts(self.build)
        await self.env.registers.probe()
        await self.check_free_counts("after init")

        # Load next hops and groups under traffic
        self.driver.set_load(self.load)
        self.consumer.set_ready(self.ready)
        traffic = self.start_traffic(self.traffic)
        await self.runner.run_all(stimulus.setup_commands(), strict=True)
        self.logger.info(f"{self.runner.next_seq} next-hop and group commands done in cycle {self.cycle}")

        await self.scenario()

        # Delete everything, fence, then compare the free counts with their reset values
        await self.clear_tables()
        if self.audits_host:
            await self.audit_host_table("after every route was deleted")
        await self.stop_traffic(traffic)
        await self.check_free_counts("after every route and group was deleted and a fence completed")
        for name in ("ACL_RULES_USED", "ACL_OVERFLOW_USED"):
            used = await self.env.registers.read(name)
            if used:
                self.runner.fail(f"read {name} after everything was deleted", "0 (reset value)", f"{used}")
        self.logger.info(f"commands: {self.runner.status_summary()}")
        self.logger.info(f"commands: {self.runner.room_summary()}")

    # Host routes
    def fresh_hosts(self, count, vrf=None, homes=(None, None)):
        """Host routes not yet present, in one VRF or spread over the VRFs"""
        routes = []
        while len(routes) < count:
            chosen = self.rng.randrange(self.build.vrf_count) if vrf is None else vrf
            address = host.addresses_with_homes(self.rng, chosen, self.build.host_buckets, *homes)[0]
            route = host.host_route(chosen, address)
            if self.model.tables().route(chosen, IPV6, address, 128) is None and route not in routes:
                routes.append(route)
        return routes

    async def insert_hosts(self, routes, hops=None):
        """Insert host routes in windows and return the tickets, heating the newest"""
        tickets = []
        for first in range(0, len(routes), self.window):
            batch = routes[first : first + self.window]
            for number, route in enumerate(batch):
                hop = hops[first + number] if hops else self.rng.choice(stimulus.FORWARD_HOPS)
                tickets.append(self.runner.submit(insert(*route, hop), strict=True))
            self.traffic.heat(batch + routes[max(0, first - 16) : first])
            await self.runner.settle()
        return tickets

    # Audits
    async def audit_host_table(self, when, tables=HOST_TABLES):
        """Read every lane of the ways and the stash and compare them with the placement"""
        placement = self.model.placement
        reads = []
        for table in tables:
            if table == host_table.TABLE_STASH:
                depth, lanes = host_table.STASH_ENTRIES, len(host_table.STASH_LANES)
            else:
                depth, lanes = self.build.host_buckets, len(host_table.BUCKET_LANES)
            for address in range(depth):
                for lane in range(lanes):
                    reads.append(host.audit(model.OP_AUDIT_READ, table, address, lane))
        for first in range(0, len(reads), 32):
            await self.runner.run_all(reads[first : first + 32])
        wrong = refused = 0
        for command in reads:
            fields = command.fields
            completion = command.completion
            if completion is None or completion.status != STATUS_OK:
                refused += 1
                continue
            value, care = placement.lane(fields["table"], fields["address"], fields["lane"])
            broken = self.host_word(fields["table"], fields["address"]) in self.model.tables().broken
            allowed = (host.ECC_CLEAN,)
            if (fields["table"], fields["address"], fields["lane"]) in self.corrected:
                allowed = (host.ECC_CLEAN, host.ECC_CORRECTED)
            if completion.ecc not in allowed and not broken:
                wrong += 1
                expected = " or ".join(f"ecc {ecc}" for ecc in allowed)
                self.runner.fail(f"{host.audit_text(command)} {when}", expected, f"ecc {completion.ecc}")
            elif not broken and completion.data & care != value:
                wrong += 1
                self.runner.fail(
                    f"{host.audit_text(command)} {when}",
                    f"lane data {value:#x} under mask {care:#x}",
                    f"{completion.data:#x}",
                )
        self.logger.info(
            f"audit {when}: {len(reads)} lanes of the ways and stash read, {refused} not OK, {wrong} differ from the placement, "
            f"{sum(1 for _ in placement.entries())} entries with {placement.stash_count()} in the stash"
        )

    @staticmethod
    def host_word(table, address):
        if table == host_table.TABLE_STASH:
            return None
        return model.word_host(host_table.TABLE_WAYS.index(table), address)

    async def check_logged(self, table, address):
        registers = self.env.registers
        double = await registers.read("ECC_DOUBLE_COUNT")
        irq = await registers.read("IRQ_STATUS")
        entries = await host.error_log(registers)
        self.logger.info(
            f"ECC_DOUBLE_COUNT {double}, IRQ_STATUS {irq:#x}, log: "
            + host.log_text(entries)
        )
        if not double or not irq & host.IRQ_ECC_DOUBLE:
            self.runner.fail("double-bit error read by lookups", "ECC_DOUBLE_COUNT above 0 and IRQ bit 3", f"{double}, {irq:#x}")
        if not entries or entries[0][:2] != (table, address):
            self.runner.fail(
                "double-bit error read by lookups, then ERRLOG_HEAD",
                f"first entry table {table} address {address}",
                "; ".join(host.entry_text(entry) for entry in entries) or "empty log",
            )

    async def host_lookups(self, routes, each=2):
        """Aim the background traffic at the routes' own addresses for about each lookups apiece"""
        hot = self.traffic.hot
        self.traffic.heat(routes)
        await self.cycles(3 * each * len(routes) + 100)
        self.traffic.hot = hot
        self.logger.info(f"lookups aimed at {len(routes)} host routes, {self.scoreboard.figures.checked} results checked")


@pyuvm.test()
class HostPrecedenceTest(HostTest):
    """A /128 over covering /64 and /0 routes, deletes that re-expose them, statuses and replace bursts"""

    seed_offset = 110
    window = 16

    async def scenario(self):
        rng = self.rng
        runner = self.runner
        vrfs = list(range(min(self.build.vrf_count, 2)))
        hosts = [self.fresh_hosts(1, vrf)[0] for vrf in vrfs]
        covers = [(vrf, IPV6, stimulus.top_bits(IPV6, address, 64), 64) for vrf, _, address, _ in hosts]
        defaults = [(vrf, IPV6, 0, 0) for vrf in vrfs]
        neighbours = [host.host_route(vrf, address ^ 1) for vrf, _, address, _ in hosts]
        self.traffic.heat(hosts + covers + neighbours)

        # Add and remove the host route and its covering routes in three orders
        hops = {"host": 5, "cover": 3, "default": 1}
        sets = {"host": hosts, "cover": covers, "default": defaults}
        rounds = (
            (("insert", "default"), ("insert", "cover"), ("insert", "host"), ("delete", "host"),
             ("delete", "cover"), ("delete", "default")),
            (("insert", "host"), ("insert", "cover"), ("insert", "default"), ("delete", "cover"),
             ("delete", "host"), ("delete", "default")),
            (("insert", "host"), ("insert", "default"), ("delete", "default"), ("insert", "cover"),
             ("delete", "host"), ("delete", "cover")),
        )
        for number, steps in enumerate(rounds):
            for action, name in steps:
                batch = []
                for vrf, route in zip(vrfs, sets[name]):
                    batch.append(insert(*route, hops[name] + vrf) if action == "insert" else delete(*route))
                await self.one_by_one(batch)
                await self.host_lookups(hosts + neighbours)
            self.logger.info(f"precedence: round {number} done in cycle {self.cycle}")

        # Point host routes at every kind of next hop and at the groups
        targets = [
            (stimulus.DROP_HOP, 0),
            (stimulus.TRAP_HOP, 0),
            (stimulus.INVALID_HOP, 0),
            (stimulus.UNWRITTEN_HOP, 0),
            (0, KIND_GROUP),
            (1, KIND_GROUP),
            (stimulus.ABSENT_GROUP, KIND_GROUP),
        ]
        kinds = self.fresh_hosts(len(targets))
        await runner.run_all(
            [insert(*route, index, kind) for route, (index, kind) in zip(kinds, targets)], strict=True
        )
        self.traffic.heat(kinds)
        await self.host_lookups(kinds, each=6)

        # Check the statuses of present, absent, bad and unsupported host commands
        present, absent = hosts[0], self.fresh_hosts(1)[0]
        await runner.run(insert(*present, 7), strict=True)
        checks = [
            insert(*present, 8),
            replace(*absent, 8),
            delete(*absent),
            insert(self.build.vrf_count, IPV6, present[2], 128, 8),
            insert(*present[:3], 129, 8),
            insert(*present, self.build.next_hop_depth),
            insert(*present, self.build.ecmp_groups, KIND_GROUP),
            insert(0, IPV4, present[2], 128, 8),
        ]
        for length in (65, 66, 96, 112, 127):
            checks.append(commands.route(rng.choice(commands.ROUTE_OPS), 0, IPV6, present[2], length, 8))
        await runner.run_all(checks, strict=True)

        # Replace one host route, and insert and delete another, faster than epochs drain
        burst = [replace(*present, rng.choice(stimulus.FORWARD_HOPS)) for _ in range(24)]
        toggled = hosts[-1]
        for _ in range(12):
            burst += [insert(*toggled, rng.choice(stimulus.FORWARD_HOPS)), delete(*toggled)]
        self.traffic.heat([present, toggled])
        tickets = [runner.submit(command, strict=True) for command in burst]
        await runner.settle()
        count, mean, worst = runner.latency_figures(tickets)
        self.logger.info(
            f"host burst: {count} replaces, inserts and deletes back to back, push to completion mean "
            f"{mean:.0f} max {worst} cycles"
        )

    async def one_by_one(self, batch):
        for command in batch:
            await self.runner.run(command, strict=True)
            await self.cycles(self.rng.randint(30, 90))


@pyuvm.test()
class HostChainTest(HostTest):
    """Fill the ways until a chain fails at its bound, then the stash, then TABLE_FULL changing nothing"""

    seed_offset = 120
    window = 8
    watchdog_cycles = 600000

    async def scenario(self):
        placement = self.model.placement
        routes = self.fill_order()
        self.logger.info(f"fill: {len(routes)} host routes planned for {2 * self.build.host_buckets * 4} way slots")

        # Insert until the first chain fails at its bound, checking where each route went
        bounded = None
        placed = []
        for first in range(0, len(routes), self.window):
            batch = routes[first : first + self.window]
            stash_before = placement.stash_count()
            await self.insert_hosts(batch)
            placed += batch
            if placement.stash_count() > stash_before and bounded is None:
                bounded = batch
                await self.audit_host_table("after a chain failed at its bound")
            if placement.stash_count() == host_table.STASH_ENTRIES:
                break
        moves = placement.moves
        chains = {length: moves.count(length) for length in sorted(set(moves))}
        self.logger.info(
            f"fill: {len(placed)} inserted, chain lengths {chains}, stash {placement.stash_count()} entries"
        )
        if bounded is None or placement.stash_count() < host_table.STASH_ENTRIES:
            self.runner.fail("host fill", "a failed chain and a full stash", f"stash {placement.stash_count()}")
            return
        await self.host_lookups(placed, each=1)

        # Refuse inserts at the full table and check that nothing moved
        before = await self.fence_and_counts("with the host table full")
        refused = []
        while len(refused) < 4:
            route = self.fresh_hosts(1)[0]
            if not placement.plan(route[0], route[2]).fits and route not in refused:
                refused.append(route)
        tickets = await self.insert_hosts(refused)
        statuses = [commands.status_name(ticket.status) for ticket in tickets]
        self.logger.info(f"full host table: further inserts answered {statuses}")
        after = await self.fence_and_counts("after refused host inserts")
        differences = commands.count_differences(before, after)
        if differences:
            self.runner.fail("host inserts refused with TABLE_FULL", "free counts unchanged", "; ".join(differences[:4]))
        await self.audit_host_table("after TABLE_FULL")
        await self.host_lookups(placed, each=1)

        # Free a stash entry and a way slot, and fill them again
        in_stash = [host.host_route(*entry.key) for entry in placement.stash if entry is not None]
        in_ways = [route for route in placed if route not in in_stash]
        gone = [self.rng.choice(in_stash), self.rng.choice(in_ways)]
        await self.runner.run_all([delete(*route) for route in gone], strict=True)
        await self.insert_hosts(self.fresh_hosts(2))
        await self.audit_host_table("after deletes and inserts at the full table")

    def fill_order(self):
        """Random host routes in an order whose first stash placement follows a chain that ran past its bound"""
        for attempt in range(200):
            rng = random.Random(self.seed + attempt)
            trial = host_table.HostTable(self.build.host_buckets)
            routes = []
            while True:
                vrf = rng.randrange(self.build.vrf_count)
                address = host.HOST_ANCHOR | rng.getrandbits(64)
                routes.append(host.host_route(vrf, address))
                placement = trial.insert(vrf, address, (0, 1))
                if placement.stash is not None:
                    if placement.failures[0] != "bound":
                        break
                    while trial.stash_count() < host_table.STASH_ENTRIES:
                        vrf = rng.randrange(self.build.vrf_count)
                        address = host.HOST_ANCHOR | rng.getrandbits(64)
                        routes.append(host.host_route(vrf, address))
                        trial.insert(vrf, address, (0, 1))
                    self.logger.info(f"fill: order {attempt} has its first stash placement after a bounded chain")
                    return routes
        raise AssertionError("stimulus: no fill order with a chain that fails at its bound")


@pyuvm.test()
class HostEccTest(HostTest):
    """A double-bit error in a way bucket traps its lookups, is logged, refuses inserts and is repaired"""

    seed_offset = 130
    window = 8

    async def scenario(self):
        rng = self.rng
        runner = self.runner
        registers = self.env.registers
        buckets = self.build.host_buckets
        placement = self.model.placement
        routes = self.fresh_hosts(24)
        await self.insert_hosts(routes)
        await registers.write("IRQ_STATUS", 0xFFFFFFFF)
        await error_counts_clear(registers)

        # Break a way-0 bucket that holds routes, with lookups on it
        bucket = max(range(buckets), key=lambda index: sum(entry is not None for entry in placement.ways[0][index]))
        word = model.word_host(0, bucket)
        victims = [host.host_route(*entry.key) for entry in placement.ways[0][bucket] if entry is not None]
        if not victims:
            runner.fail(f"{len(routes)} host route inserts", "routes placed in way 0", "an empty way 0")
            return
        self.traffic.heat(victims)
        await self.cycles(200)
        await runner.inject(host_table.TABLE_WAYS[0], bucket, 0, 2, word)
        await self.host_lookups(victims, each=4)

        # Refuse an insert that reads the bucket, and commit one that does not, under traffic
        blocked = self.fresh_hosts(1, 0, (bucket, None))[0]
        clear_bucket = [route for route in self.fresh_hosts(6, 0) if placement.homes(*route[0:3:2])[0] != bucket][0]
        await runner.run_all([insert(*blocked, 9), insert(*clear_bucket, 10), delete(*victims[0])], strict=True)
        await self.host_lookups(victims + [clear_bucket], each=2)

        # Check the counts, the interrupt status and the log
        await self.check_logged(host_table.TABLE_WAYS[0], bucket)

        # Audit the broken lane and a clean one, repair it from the placement, then repair again
        lane_read = host.audit(model.OP_AUDIT_READ, host_table.TABLE_WAYS[0], bucket, 0)
        clean_read = host.audit(model.OP_AUDIT_READ, host_table.TABLE_WAYS[0], bucket, 1)
        await runner.run_all([lane_read, clean_read])
        if lane_read.completion.ecc != host.ECC_UNCORRECTABLE:
            runner.fail(host.audit_text(lane_read), "ecc 2 (uncorrectable)", f"ecc {lane_read.completion.ecc}")
        value, care = placement.lane(host_table.TABLE_WAYS[0], bucket, 1)
        if clean_read.completion.ecc != host.ECC_CLEAN or clean_read.completion.data & care != value:
            runner.fail(
                host.audit_text(clean_read),
                f"ecc 0 and data {value:#x}",
                f"ecc {clean_read.completion.ecc} data {clean_read.completion.data:#x}",
            )
        value, _ = placement.lane(host_table.TABLE_WAYS[0], bucket, 0)
        repair = host.audit(model.OP_AUDIT_REPAIR, host_table.TABLE_WAYS[0], bucket, 0, value, repairs=word)
        again = host.audit(
            model.OP_AUDIT_REPAIR, host_table.TABLE_WAYS[0], bucket, 0, value, expect=(model.STATUS_NOT_REPAIRED,)
        )
        await runner.run_all([repair, again])
        await runner.run_all([insert(*blocked, 9)], strict=True)
        await self.host_lookups(victims + [blocked], each=3)

        # Correct a single-bit error in way 1, which stays in the word until a write reaches it
        target = rng.randrange(buckets)
        lane = rng.randrange(5)
        await runner.inject(host_table.TABLE_WAYS[1], target, lane, 1, None)
        self.corrected = frozenset({(host_table.TABLE_WAYS[1], target, lane)})
        await self.host_lookups(routes, each=1)
        single = await registers.read("ECC_SINGLE_COUNT")
        self.logger.info(f"single-bit error in way 1 bucket {target}: ECC_SINGLE_COUNT {single}")
        await self.audit_host_table("after the repair")


@pyuvm.test()
class HostAuditTest(HostTest):
    """Audits of way buckets and stash entries: reads, refused stash writes, writes that change a
    route and clear a bucket, and a double-bit error repaired by an audit write"""

    seed_offset = 140
    window = 8

    async def scenario(self):
        rng = self.rng
        runner = self.runner
        registers = self.env.registers
        placement = self.model.placement
        buckets = self.build.host_buckets
        way0, way1 = host_table.TABLE_WAYS
        stash = host_table.TABLE_STASH
        bad = (model.STATUS_BAD_COMMAND,)

        # Give ten routes the same two homes, so that two of them go to the stash
        homes = (3, 5)
        crowded = [host.host_route(0, address) for address in host.addresses_with_homes(rng, 0, buckets, *homes, count=10)]
        await self.insert_hosts(crowded)
        await self.insert_hosts(self.fresh_hosts(12))
        in_stash = [index for index, entry in enumerate(placement.stash) if entry is not None]
        self.logger.info(f"audit: {sum(1 for _ in placement.entries())} host routes in, stash entries {in_stash}")
        if len(in_stash) < 2:
            runner.fail("ten host route inserts with the same two homes", "two stash entries in use", f"{in_stash}")
            return
        await self.host_lookups(crowded, each=3)
        await self.audit_host_table("with routes in the stash")

        # Refuse stash writes and repairs and audits outside the tables
        entry = in_stash[0]
        value, _ = placement.lane(stash, entry, 0)
        refused = [
            host.audit(model.OP_AUDIT_WRITE, stash, entry, 0, value ^ 1, expect=bad),
            host.audit(model.OP_AUDIT_WRITE, stash, entry, 1, 0, host.ZERO_LANES, expect=bad),
            host.audit(model.OP_AUDIT_REPAIR, stash, entry, 0, value, expect=bad),
            host.audit(model.OP_AUDIT_READ, stash, host_table.STASH_ENTRIES, 0, expect=bad),
            host.audit(model.OP_AUDIT_READ, stash, entry, len(host_table.STASH_LANES), expect=bad),
            host.audit(model.OP_AUDIT_READ, way0, buckets, 0, expect=bad),
            host.audit(model.OP_AUDIT_READ, way1, 0, len(host_table.BUCKET_LANES), expect=bad),
        ]
        await runner.run_all(refused)
        await self.host_lookups([host.host_route(*placement.stash[entry].key)], each=6)
        await self.audit_host_table("after refused stash writes", (stash,))

        # Point one way-0 entry at another next hop by rewriting its lane, with no update running
        slot = rng.choice([slot for slot, entry in enumerate(placement.ways[0][homes[0]]) if entry is not None])
        target = placement.ways[0][homes[0]][slot]
        lane, shift = route_lane(slot)
        read = host.audit(model.OP_AUDIT_READ, way0, homes[0], lane)
        await runner.run(read)
        if read.completion is None or read.completion.status != STATUS_OK:
            runner.fail(host.audit_text(read), "status OK", f"{read.completion}")
            return
        hop = rng.choice([hop for hop in stimulus.FORWARD_HOPS if (model.KIND_NEXT_HOP, hop) != target.route])
        data = read.completion.data & ~(model.mask(host_table.ENTRY_ROUTE[1]) << shift) | hop << shift
        location = (0, homes[0], slot)
        changes = self.rewrite([(location, target, (model.KIND_NEXT_HOP, hop))])
        await runner.run(host.audit(model.OP_AUDIT_WRITE, way0, homes[0], lane, data, changes=changes))
        await self.host_lookups([host.host_route(*target.key)], each=8)

        # Clear a full way-1 bucket with ZERO_LANES, then find its routes absent and insert them again
        cleared = list(placement.ways[1][homes[1]])
        changes = self.rewrite([((1, homes[1], slot), entry, None) for slot, entry in enumerate(cleared)])
        await runner.run(host.audit(model.OP_AUDIT_WRITE, way1, homes[1], 0, 0, host.ZERO_LANES, changes=changes))
        gone = [host.host_route(*entry.key) for entry in cleared if entry is not None]
        await self.host_lookups(gone, each=4)
        await self.audit_host_table("after a bucket was cleared by audit write", (way1,))
        await runner.run_all([delete(*gone[0]), replace(*gone[-1], 3)], strict=True)
        await self.insert_hosts(gone)
        value, _ = placement.lane(way1, homes[1], 0)
        await runner.run(host.audit(model.OP_AUDIT_REPAIR, way1, homes[1], 0, value, expect=(model.STATUS_NOT_REPAIRED,)))

        # Break a lane of the way-1 bucket and read the trap results and the log
        await registers.write("IRQ_STATUS", 0xFFFFFFFF)
        await error_counts_clear(registers)
        bucket = homes[1]
        word = model.word_host(1, bucket)
        victims = [host.host_route(*entry.key) for entry in placement.ways[1][bucket] if entry is not None]
        victims += [host.host_route(*entry.key) for entry in placement.stash if entry is not None]
        await runner.inject(way1, bucket, 2, 2, word)
        await self.host_lookups(victims, each=3)
        await self.check_logged(way1, bucket)

        # Refuse a write of another lane, then repair the broken lane with an audit write
        other, _ = placement.lane(way1, bucket, 0)
        value, _ = placement.lane(way1, bucket, 2)
        blocked = host.audit(model.OP_AUDIT_WRITE, way1, bucket, 0, other, expect=(model.STATUS_ECC_ERROR,))
        broken = host.audit(model.OP_AUDIT_READ, way1, bucket, 2)
        await runner.run_all([blocked, broken])
        if broken.completion is not None and broken.completion.ecc != host.ECC_UNCORRECTABLE:
            runner.fail(host.audit_text(broken), "ecc 2 (uncorrectable)", f"ecc {broken.completion.ecc}")
        repair = host.audit(model.OP_AUDIT_WRITE, way1, bucket, 2, value, repairs=word)
        again = host.audit(model.OP_AUDIT_REPAIR, way1, bucket, 2, value, expect=(model.STATUS_NOT_REPAIRED,))
        await runner.run_all([repair, again])
        await self.host_lookups(victims, each=3)
        await self.audit_host_table("after the audit write repaired way 1")

    def rewrite(self, changes):
        """Model change of an audit write: (location, entry, new route or None) per slot"""
        placement = self.model.placement

        def change(tables):
            for location, entry, route in changes:
                if entry is None:
                    continue
                placement._put(location, None if route is None else host_table.HostEntry(entry.vrf, entry.address, route))
                tables = tables.with_route(entry.vrf, IPV6, entry.address, host.HOST_LENGTH, route)
            return tables

        return change


def route_lane(slot):
    """(lane, bit within the lane) of the route field of one bucket slot"""
    low = slot * host_table.ENTRY_BITS
    start = 0
    for lane, width in enumerate(host_table.BUCKET_LANES):
        if start <= low and low + host_table.ENTRY_ROUTE[1] <= start + width:
            return lane, low - start
        start += width
    raise AssertionError(f"stimulus: the route field of slot {slot} spans two lanes")


@pyuvm.test()
class HostChurnTest(HostTest):
    """Random /128 inserts, replaces and deletes mixed with shorter route changes under traffic"""

    seed_offset = 150
    window = 16
    ready = 0.6
    watchdog_cycles = 1500000
    host_commands = 400

    async def scenario(self):
        rng = self.rng
        runner = self.runner
        placement = self.model.placement
        churn = stimulus.Churn(rng, self.build, self.traffic, 20)
        hosts = host.HostChurn(rng, self.build)
        covers = set()
        recent = []
        stash_peak = 0
        figures = self.scoreboard.figures
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()
        start = self.cycle

        for number in range(self.host_commands):
            command, target = hosts()
            runner.submit(command, strict=True)
            self.traffic.aim(*target)
            recent = (recent + [target])[-24:]

            # Mix in shorter route changes and /64 routes over live host routes
            if rng.random() < 0.4:
                runner.submit(churn())
            if hosts.live and rng.random() < 0.1:
                owner = rng.choice(sorted(hosts.live))
                cover = (owner[0], IPV6, stimulus.top_bits(IPV6, owner[2], 64), 64)
                if cover in covers:
                    covers.discard(cover)
                    runner.submit(delete(*cover))
                else:
                    covers.add(cover)
                    runner.submit(insert(*cover, rng.choice(stimulus.FORWARD_HOPS)))
                self.traffic.aim(*cover)

            if number % 8 == 7:
                self.traffic.heat(recent)
            if number % 50 == 49:
                await runner.settle()
                stash_peak = max(stash_peak, placement.stash_count())
                self.logger.info(
                    f"host churn: {number + 1} /128 commands in cycle {self.cycle}, "
                    f"{sum(1 for _ in placement.entries())} host routes placed, stash {placement.stash_count()}, "
                    f"{self.scoreboard.figures.checked} results checked"
                )
        await runner.settle()

        moves = placement.moves
        chains = {length: moves.count(length) for length in sorted(set(moves))}
        low = figures.tready_low_while_ready - low_before
        self.logger.info(
            f"host churn: {self.host_commands} /128 commands and the route churn in {self.cycle - start} cycles, "
            f"chain lengths {chains}, stash peak {stash_peak}, lost {figures.lost}, checked {figures.checked}, "
            f"s_axis_req_tready low while m_axis_res_tready high in {low} cycles"
        )
        if low:
            runner.fail(
                f"/128 churn with the output ready on {self.ready:.0%} of cycles",
                "s_axis_req_tready never low while the output is ready",
                f"low in {low} cycles",
            )
        check_offered(self, mark, "/128 churn")
        await self.audit_host_table("after the churn")


@pyuvm.test()
class HostAliasTest(HostTest):
    """IPv4 lookups whose address field equals a /128, and lookups with a VRF past the last, never hit
    the host table"""

    seed_offset = 160

    async def scenario(self):
        rng = self.rng
        runner = self.runner
        build = self.build
        vrfs = list(range(min(build.vrf_count, 2)))

        # Place /128 routes at IPv4-mapped, IPv4-compatible and ordinary addresses in every VRF
        ipv4 = [stimulus.ANCHORS[IPV4][0] | rng.getrandbits(16) for _ in range(3)]
        addresses = [0xFFFF << 32 | address for address in ipv4] + ipv4
        addresses += [host.HOST_ANCHOR | rng.getrandbits(64) for _ in range(3)]
        hosts = [host.host_route(vrf, address) for vrf in vrfs for address in addresses]
        covers = [(vrf, IPV4, stimulus.top_bits(IPV4, address, 24), 24) for vrf in vrfs for address in ipv4]
        covers += [(vrf, IPV4, 0, 0) for vrf in vrfs]

        # Send the aliases of every host route along with the normal traffic
        aliases = []
        for vrf, _, address, _ in hosts:
            aliases.append((vrf, IPV4, address))
            aliases += host.vrf_aliases(build, vrf, address)
        self.traffic.aliases = aliases
        self.logger.info(f"aliases: {len(aliases)} lookups that must miss {len(hosts)} host routes")

        # Add and remove the host routes and the IPv4 routes under the aliases
        steps = (
            [insert(*route, stimulus.FORWARD_HOPS[number % 24]) for number, route in enumerate(hosts)],
            [insert(*route, stimulus.DROP_HOP if route[3] else stimulus.TRAP_HOP) for route in covers],
            [replace(*route, 0, KIND_GROUP) for route in hosts[::2]],
            [delete(*route) for route in covers],
            [delete(*route) for route in hosts[1::2]],
        )
        for number, batch in enumerate(steps):
            await runner.run_all(batch, strict=True)
            await self.cycles(600)
            self.logger.info(
                f"aliases: step {number} done in cycle {self.cycle}, {self.traffic.aliases_sent} aliases sent, "
                f"{self.scoreboard.figures.checked} results checked"
            )

        # Break both homes of one /128, whose aliases must neither read them nor trap
        vrf, _, address, _ = hosts[0]
        words = []
        for way, bucket in enumerate(self.model.placement.homes(vrf, address)):
            words.append((host_table.TABLE_WAYS[way], bucket, model.word_host(way, bucket)))
        for table, bucket, word in words:
            await runner.inject(table, bucket, 0, 2, word)
        self.traffic.aliases = [alias for alias in aliases if alias[2] == address]
        sent = self.traffic.aliases_sent
        await self.cycles(800)
        self.logger.info(f"aliases: {self.traffic.aliases_sent - sent} aliases of {host.host_text(hosts[0])} sent with both homes broken")

        # Repair both homes by audit write
        for table, bucket, word in words:
            value, _ = self.model.placement.lane(table, bucket, 0)
            await runner.run(host.audit(model.OP_AUDIT_WRITE, table, bucket, 0, value, repairs=word))
        self.traffic.aliases = []


@pyuvm.test()
class HostFreeEndErrorTest(HostTest):
    """The free end of a /128 chain broken after the plan and before the first move, for chains of 1 and 3 moves.

    A /128 that needs no move stages its word at once, and an injection waits for a staged word's
    commit, so that insert has no window to break."""

    seed_offset = 160
    window = 8
    chain_moves = (1, 3)

    async def scenario(self):
        banks = (self.dut.u_host_table.u_way0_bank, self.dut.u_host_table.u_way1_bank)
        self.ways = [trie.BankBackdoor(bank, host_table.BUCKET_BITS) for bank in banks]
        self.plan = self.dut.u_route_engine.u_host.u_plan
        await error_counts_clear(self.env.registers)
        for moves in self.chain_moves:
            await self.free_end_case(moves)
            routes = [route for route in self.model.present()]
            await self.runner.run_all([delete(*route) for route in routes], strict=True)
            await self.runner.run(fence(), strict=True)

    async def fill_until_chain(self, moves):
        """Insert host routes until a fresh one needs exactly this many moves; returns that route"""
        placement = self.model.placement
        placed = []
        for _ in range(60):
            batch = []
            for route in self.fresh_hosts(32):
                plan = placement.plan(route[0], route[2])
                if plan.slot is None:
                    continue
                if len(plan.chain) == moves:
                    return route, placed
                if len(plan.chain) < moves and len(batch) < self.window:
                    batch.append(route)
            await self.insert_hosts(batch)
            placed += batch
        return None, placed

    async def free_end_case(self, moves):
        placement = self.model.placement
        target, placed = await self.fill_until_chain(moves)
        if target is None:
            self.runner.fail(f"host inserts until a /128 needs {moves} moves", "such a route", "none found")
            return
        vrf, address = target[0], target[2]
        plan = placement.plan(vrf, address)
        way, bucket, slot = plan.free if plan.chain else plan.slot
        table = host_table.TABLE_WAYS[way]
        lane = self.lane_of(slot)
        watched = sorted(set(plan.reads))
        self.logger.info(
            f"free end: {len(placed)} host routes in, then {host.host_text(target)} with {moves} moves, free end "
            f"way {way} bucket {bucket} slot {slot} (lane {lane}), buckets read {watched}"
        )
        self.traffic.heat(placed[-16:] + [target])
        await self.cycles(300)

        # Break the free end's lane in the cycle the plan reports a placement, before any move is written
        before = {location: self.ways[location[0]].read(location[1]) for location in watched}
        ticket = self.runner.submit(insert(*target, stimulus.FORWARD_HOPS[0]), strict=True)
        broken_at, written = await self.break_free_end(ticket, (way, bucket), lane, before)
        self.logger.info(
            f"free end: insert gave {commands.status_name(ticket.status)} {ticket.latency} cycles after its push, "
            f"free end broken in cycle {broken_at}, buckets written afterwards: {written or 'none'}"
        )
        if broken_at is None:
            self.runner.fail(
                f"insert of {host.host_text(target)} with {moves} moves",
                "plan_found before the completion, with no bucket of the search written yet",
                "no such cycle",
            )
            return
        if written:
            self.runner.fail(
                f"insert of {host.host_text(target)} with its free end way {way} bucket {bucket} broken after the plan",
                "nothing written to any bucket the search read (the mover reads the free end first)",
                f"written in cycles {written}",
            )

        # Check the log and every lane against the placement, which the refused insert left alone
        entries = await host.error_log(self.env.registers)
        text = host.log_text(entries)
        self.logger.info(f"free end: error log {text}")
        if (table, bucket, 1) not in entries:
            self.runner.fail(
                f"insert of {host.host_text(target)} with its free end broken, then the error log",
                f"an entry table {table} address {bucket} source maintenance",
                text,
            )
        await self.audit_host_table(f"after the refused insert with {moves} moves")
        await self.host_lookups(placed[-16:] + [target], each=2)

        # Repair the lane from the placement and insert the route again
        value, _ = placement.lane(table, bucket, lane)
        word = model.word_host(way, bucket)
        await self.runner.run(host.audit(model.OP_AUDIT_REPAIR, table, bucket, lane, value, repairs=word))
        await host.error_log(self.env.registers)
        await self.runner.run(insert(*target, stimulus.FORWARD_HOPS[0]), strict=True)
        await self.audit_host_table(f"after the repair and the insert with {moves} moves")
        await self.host_lookups(placed[-16:] + [target], each=2)

    @staticmethod
    def lane_of(slot):
        """SECDED lane of a bucket word that holds the first bit of the slot"""
        first = slot * host_table.ENTRY_BITS
        for lane in range(len(host_table.BUCKET_LANES)):
            if first < sum(host_table.BUCKET_LANES[: lane + 1]):
                return lane
        raise AssertionError(f"slot {slot} past the last lane")

    def flip_two(self, way, bucket, lane):
        """Invert data bits 0 and 1 of one lane, as a two-bit ECC_INJECT does; returns the new code word"""
        widths = host_table.BUCKET_LANES
        low = sum(width + secded.check_bits(width) for width in widths[:lane])
        return self.ways[way].flip(bucket, (low, low + 1))

    async def break_free_end(self, ticket, free, lane, before):
        """Flip the free end's lane once the plan is done; returns that cycle and the cycles of later writes"""
        broken_at = None
        flipped = None
        written = []
        way, bucket = free
        while not ticket.done.is_set():
            await RisingEdge(self.dut.clk)
            current = {location: self.ways[location[0]].read(location[1]) for location in before}
            if broken_at is None:
                if current != before:
                    return None, []
                if int(self.plan.done.value) and int(self.plan.plan_found.value):
                    broken_at = self.cycle
                    number = self.scoreboard.command_pushed(broken_at)
                    self.model.publish(self.model.tables().with_broken(model.word_host(way, bucket)))
                    flipped = dict(current)
                    flipped[free] = self.flip_two(way, bucket, lane)
                    self.scoreboard.command_completed(number, broken_at)
                continue
            written += [self.cycle for location in before if current[location] != flipped[location]]
            flipped = current
        return broken_at, sorted(set(written))


@pyuvm.test()
class HostFreeEndLongestTest(HostFreeEndErrorTest):
    """The free end of a /128 chain of eight moves, laid out by hand, broken after the plan and before the first move"""

    seed_offset = 170
    chain_moves = (host_table.CHAIN_LIMIT,)

    async def fill_until_chain(self, moves):
        """Insert the laid-out routes but the last, and check that the model plans its chain"""
        vrf = self.rng.randrange(self.build.vrf_count)
        routes = host.longest_chain_hosts(self.rng, self.build, vrf)
        if routes is None:
            return None, []
        await self.insert_hosts(routes[:-1])
        target = routes[-1]
        plan = self.model.placement.plan(target[0], target[2])
        if len(plan.chain) != moves:
            self.runner.fail(
                f"{len(routes) - 1} laid-out host routes, then the plan of {host.host_text(target)}",
                f"a chain of {moves} moves",
                host.placement_text(plan),
            )
            return None, routes[:-1]
        return target, routes[:-1]


@pyuvm.test()
class HostFreeEndFirstHomeTest(HostFreeEndErrorTest):
    """The free end of a /128 chain of eight moves from the first home, laid out by hand with a
    delete, broken after the plan and before the first move"""

    seed_offset = 180
    chain_moves = (host_table.CHAIN_LIMIT,)

    async def fill_until_chain(self, moves):
        """Insert the laid-out routes but the last, delete one, and check that the model plans the chain"""
        vrf = self.rng.randrange(self.build.vrf_count)
        setup = host.first_home_chain_hosts(self.rng, self.build, vrf)
        if setup is None:
            return None, []
        routes, removed = setup
        await self.insert_hosts(routes[:-1])

        # Free the first slot of E, which only a delete can do
        await self.runner.run(delete(*removed), strict=True)
        placed = [route for route in routes[:-1] if route != removed]
        target = routes[-1]
        plan = self.model.placement.plan(target[0], target[2])
        if plan.failures or len(plan.chain) != moves or plan.chain[0][0] != 0:
            self.runner.fail(
                f"{len(placed)} laid-out host routes after deleting {host.host_text(removed)}, then the plan of "
                f"{host.host_text(target)}",
                f"a chain of {moves} moves from way 0",
                host.placement_text(plan),
            )
            return None, placed
        return target, placed


async def error_counts_clear(registers):
    for name in ("ECC_SINGLE_COUNT", "ECC_DOUBLE_COUNT", "ERRLOG_STATUS"):
        await registers.write(name, 0)
    await host.error_log(registers)


SMALL_TESTS = ["HostPrecedenceTest", "HostChainTest", "HostEccTest"]


def run(testcase, name):
    os.environ["APL_BUILD"] = "small"
    apl_sim.run("apl_top", "test_top_host", build="small", seed=SEED, name=f"top_host/{name}", testcase=testcase)


def test_top_host_small():
    run(SMALL_TESTS, "top_host_small")


def test_top_host_audit_small():
    run(["HostAuditTest"], "top_host_audit_small")


def test_top_host_churn_small():
    run(["HostChurnTest"], "top_host_churn_small")


def test_top_host_alias_small():
    run(["HostAliasTest"], "top_host_alias_small")


def test_top_host_free_end_small():
    run(["HostFreeEndErrorTest"], "top_host_free_end_small")


def test_top_host_free_end_longest_small():
    run(["HostFreeEndLongestTest"], "top_host_free_end_longest_small")


def test_top_host_free_end_first_home_small():
    run(["HostFreeEndFirstHomeTest"], "top_host_free_end_first_home_small")


def test_host_placement_on_model():
    """The placement helper against hand-worked cases of the rule placement procedure"""
    buckets = model.BUILDS["small"].host_buckets
    rng = random.Random(SEED)
    table = host_table.HostTable(buckets)

    # Eight routes with the same two homes fill both buckets, then both chains repeat a slot
    same = host.addresses_with_homes(rng, 0, buckets, 3, 5, count=17)
    for number, address in enumerate(same[:8]):
        placement = table.insert(0, address, (0, number))
        expected = (0, 3, number) if number < 4 else (1, 5, number - 4)
        assert placement.slot == expected and not placement.chain, (number, placement)
    for number, address in enumerate(same[8:16]):
        placement = table.insert(0, address, (0, 8 + number))
        assert placement.stash == number and placement.failures == ["repeat", "repeat"], placement
    assert not table.insert(0, same[16], (0, 16)).fits
    assert table.find(0, same[16]) is None
    print("host placement: shared homes fill both buckets, the stash, then refuse")

    # A one-move chain: the first victim's way-1 home has room
    table = host_table.HostTable(buckets)
    victims = host.addresses_with_homes(rng, 1, buckets, 7, 9, count=4)
    for address in victims:
        table.insert(1, address, (0, 1))
    blockers = host.addresses_with_homes(rng, 1, buckets, 12, 11, count=4)
    table.ways[1][11] = [host_table.HostEntry(1, address, (0, 2)) for address in blockers]
    item = host.addresses_with_homes(rng, 1, buckets, 7, 11, count=1)[0]
    placement = table.insert(1, item, (0, 3))
    assert placement.chain == [(0, 7, 0)] and placement.free == (1, 9, 0), placement
    assert table.find(1, victims[0]) == (1, 9, 0) and table.find(1, item) == (0, 7, 0)
    print(f"host placement: {host.placement_text(placement)}")

    # The entry word holds the route, address, VRF and valid bit
    entry = host_table.HostEntry(3, 0x20010DB8 << 96 | 0x1234, (1, 0x00AB))
    word = entry.word()
    assert word & 0x1FFFF == 0x100AB and word >> 17 & model.mask(128) == entry.address
    assert word >> 145 & 0x3FF == 3 and word >> 155 == 1
    assert host_table.BUCKET_LANES == (125, 125, 125, 125, 124) and host_table.STASH_LANES == (78, 78)


def test_host_longest_chain_on_model():
    """The laid-out /128 routes whose last insert needs eight moves, placed by the route model"""
    build = model.BUILDS["small"]
    routes = host.longest_chain_hosts(random.Random(SEED), build, 1)
    assert routes is not None
    reference = host.HostRouteModel(build)
    for command in stimulus.setup_commands():
        assert reference.execute(command) == STATUS_OK, commands.describe(command)
    for route in routes[:-1]:
        assert reference.decide(insert(*route, stimulus.FORWARD_HOPS[0]), STATUS_OK, strict=True) == STATUS_OK
    placement = reference.placement

    # Check that each victim lands in the next victim's old slot and the last one in the free slot
    plan = placement.plan(routes[-1][0], routes[-1][2])
    victims = [placement.ways[way][bucket][slot] for way, bucket, slot in plan.chain]
    assert reference.decide(insert(*routes[-1], stimulus.FORWARD_HOPS[0]), STATUS_OK, strict=True) == STATUS_OK
    targets = plan.chain[1:] + [plan.free]
    for entry, target in zip(victims, targets):
        assert placement.find(*entry.key) == target, (entry, target)
    assert placement.find(routes[-1][0], routes[-1][2]) == plan.chain[0]
    assert placement.moves[-1] == 8
    print(f"host placement: {host.placement_text(plan)}, free end {plan.free}")


def test_host_first_home_chain_on_model():
    """The laid-out /128 routes whose last insert needs eight moves from way 0 after one delete"""
    build = model.BUILDS["small"]
    routes, removed = host.first_home_chain_hosts(random.Random(SEED), build, 1)
    reference = host.HostRouteModel(build)
    for command in stimulus.setup_commands():
        assert reference.execute(command) == STATUS_OK, commands.describe(command)
    for route in routes[:-1]:
        assert reference.decide(insert(*route, stimulus.FORWARD_HOPS[0]), STATUS_OK, strict=True) == STATUS_OK
    placement = reference.placement
    vacated = placement.find(removed[0], removed[2])
    assert reference.decide(delete(*removed), STATUS_OK, strict=True) == STATUS_OK

    # Check that the chain starts in way 0 and ends in the slot the delete freed
    plan = placement.plan(routes[-1][0], routes[-1][2])
    assert plan.chain[0][0] == 0 and plan.free == vacated and not plan.failures
    assert reference.decide(insert(*routes[-1], stimulus.FORWARD_HOPS[0]), STATUS_OK, strict=True) == STATUS_OK
    assert placement.moves[-1] == 8
    print(f"host placement: {host.placement_text(plan)}, free end {plan.free}")


def test_trie_errors_on_model():
    """ECC_ERROR of trie route commands with one stage-3 node broken: required on its path and for
    a sibling insert that copies it, and refused elsewhere in the VRF and family"""
    build = model.BUILDS["small"]
    reference = host.HostRouteModel(build)
    for command in stimulus.setup_commands():
        assert reference.execute(command) == STATUS_OK, commands.describe(command)
    chain = 0x0A1B2C3D
    routes = [(0, IPV4, stimulus.top_bits(IPV4, chain, length), length) for length in (8, 16, 20, 24, 28, 32)]
    routes += [(0, IPV4, stimulus.top_bits(IPV4, chain ^ 0x2000, 20), 20), (0, IPV4, 0xC0A80100, 24)]
    for number, route in enumerate(routes):
        assert reference.decide(insert(*route, 1 + number), STATUS_OK, strict=True) == STATUS_OK
    broken = model.word_node(0, IPV4, 3, chain >> 16)
    reference.publish(reference.tables().with_broken(broken))

    # Check each case with the device answering ECC_ERROR and then OK
    walks = [insert(0, IPV4, stimulus.top_bits(IPV4, chain, 22), 22, 7), replace(*routes[3], 8), delete(*routes[4])]
    copies = [insert(0, IPV4, stimulus.top_bits(IPV4, chain ^ 0x70000, 16), 16, 9)]
    elsewhere = [insert(0, IPV4, stimulus.top_bits(IPV4, chain, 12), 12, 9)]
    elsewhere += [replace(*routes[-1], 3), delete(*routes[-1])]
    for command in walks + copies + elsewhere:
        text = commands.describe(command)
        expected = STATUS_OK if command in elsewhere else STATUS_ECC_ERROR
        for device in (STATUS_ECC_ERROR, STATUS_OK):
            assert reference.decide(command, device, strict=True) == expected, text
            reference.versions.pop()
        print(f"trie errors: {text}: ECC_ERROR {'refused' if expected == STATUS_OK else 'required'}")


def test_host_churn_on_model():
    """Dry run of the host churn against the model alone"""
    build = model.BUILDS["small"]
    reference = host.HostRouteModel(build)
    for command in stimulus.setup_commands():
        assert reference.execute(command) == STATUS_OK, commands.describe(command)

    # Check that the churn reaches every status and fills the table past where chains start
    churn = host.HostChurn(random.Random(SEED + HostChurnTest.seed_offset), build)
    statuses = {}
    stash_peak = 0
    for _ in range(HostChurnTest.host_commands):
        command, _ = churn()
        status = reference.decide(command, STATUS_OK, strict=True)
        name = (commands.OP_NAMES[command.opcode], commands.status_name(status))
        statuses[name] = statuses.get(name, 0) + 1
        stash_peak = max(stash_peak, reference.placement.stash_count())
    moves = reference.placement.moves
    print(f"host churn: statuses {sorted(statuses.items())}, stash peak {stash_peak}, chains {sorted(moves)[-4:]}")
    for name in (("insert", "OK"), ("replace", "OK"), ("delete", "OK")):
        assert statuses.get(name, 0) >= 50, name
    for name in (("insert", "EXISTS"), ("replace", "NOT_FOUND"), ("delete", "NOT_FOUND")):
        assert statuses.get(name, 0) >= 5, name
    assert stash_peak >= 1 and max(moves) >= 1
    present = set(reference.present())
    assert all(host.host_route(*entry.key) in present for entry in reference.placement.entries())
