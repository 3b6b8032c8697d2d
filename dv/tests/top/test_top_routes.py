"""Top-level route update tests"""

import os
import random
import sys
from collections import Counter
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]
sys.path.append(str(DV / "tests" / "unit" / "alloc"))

import cocotb  # noqa: E402
import pytest  # noqa: E402
import pyuvm  # noqa: E402
from pyuvm import ConfigDB  # noqa: E402

import acl_model  # noqa: E402
import acl_rule_set  # noqa: E402
import acl_stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import build_variants  # noqa: E402
import dc_prefix_mix  # noqa: E402
import ecmp_group_set  # noqa: E402
import host_stimulus as host  # noqa: E402
import host_table  # noqa: E402
import long_stimulus  # noqa: E402
import route_commands as commands  # noqa: E402
import route_fill  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import trie_image as trie  # noqa: E402
import trie_shape  # noqa: E402
from apl_env import AplTest  # noqa: E402
from apl_model import IPV4, IPV6, KIND_GROUP  # noqa: E402
from apl_scoreboard import LINE_RATE_SHARE, ResultPairs  # noqa: E402
from route_commands import delete, fence, insert, next_hop, replace  # noqa: E402

SEED = 7321
ROUTE_CHANGE_BUDGET = 1800
CAPACITY_TARGET = {IPV4: 8192, IPV6: 2048}

# Depth over demand that the 1/16-scale banks keep for the data-center mix
DEMAND_MARGIN = 1.4

# Churn at full occupancy: a second mix over every VRF tops the tables up to their first TABLE_FULL,
# and a third gives the new prefixes that take the place of deleted ones
TOP_UP_SEED = 5003
SPARE_SEED = 5011
TOP_UP_BATCH = 48
HOST_BATCH = 24
CHURN_WINDOW = 16
CHURN_READY = 0.7
CHURN_ROUNDS = 100
ROUND_REPLACES = 5
ROUND_PAIRS = 4
ROUND_HOST_PAIRS = 1
REFUSED_INSERTS = 4
CHURN_TARGETS = 3000
RULE_SEED = 5021
MEMBER_ROUNDS = 3
RULE_FLOW_SHARE = 0.15

# A /64 tail shared by the fill routes, so that a walk through a reused node ends on a route
FILL_TAIL = 0x5A_C3C3_0F0F_9669
PAIR_BYTES = (0x21, 0x22, 0x23, 0x24)


def fill_prefix(first_byte, tail=FILL_TAIL):
    return (first_byte << 120) | (tail << 64)


def route_text(route):
    if route is None:
        return "none"
    vrf, family, prefix, length = route
    return f"vrf {vrf} {commands.prefix_text(family, prefix, length)}"


COMPLETION_QUEUE_DEPTH = 64


def check_offered(test, mark, name):
    """Fail a target run whose stimulus offered fewer requests than the worst-case lookup rate"""
    share, cycles = test.scoreboard.offered_since(mark)
    test.logger.info(f"targets: {name}: requests offered in {share:.2%} of {cycles} cycles")
    if share < LINE_RATE_SHARE:
        test.runner.fail(
            f"{name} at 83% offered load, {cycles} cycles",
            f"requests offered in at least {LINE_RATE_SHARE:.2%} of cycles (297.6 Mpps at 360 MHz)",
            f"{share:.2%}",
        )


def check_intake(test, mark, low, name):
    """Fail a rate run that offered too few requests or held s_axis_req_tready low with the output ready"""
    check_offered(test, mark, name)
    if low:
        test.runner.fail(
            f"{name} at 83% offered load with m_axis_res_tready held high",
            "s_axis_req_tready never low",
            f"low in {low} cycles",
        )


class RouteTest(commands.CaseReport, AplTest):
    """Next hops and groups loaded by command, lookups running, every table cleared at the end"""

    window = 8
    load = 0.83
    ready = 0.7
    watchdog_cycles = 400000
    seed_offset = 0
    clears = True
    background = True

    def build_phase(self):
        super().build_phase()
        self.model = self.make_model()
        ConfigDB().set(None, "*", "model", self.model)

    def make_model(self):
        return commands.RouteModel(self.build)

    async def body(self):
        self.rng = random.Random(self.seed + self.seed_offset)
        self.runner = commands.CommandRunner(self, self.window)
        self.runner.start()
        self.traffic = stimulus.RouteTraffic(self.build, self.seed + self.seed_offset + 1)
        self.reset_counts = commands.reset_free_counts(self.build)
        await self.env.registers.probe()
        await self.check_build_registers()
        await self.check_free_counts("after init")

        # Load next hops and groups under traffic
        self.driver.set_load(self.load)
        self.consumer.set_ready(self.ready)
        traffic = self.start_traffic(self.traffic) if self.background else None
        await self.runner.run_all(stimulus.setup_commands(), strict=True)
        self.logger.info(f"{self.runner.next_seq} next-hop and group commands done in cycle {self.cycle}")

        await self.scenario()

        # Delete everything, fence, then compare the free counts with their reset values
        if self.clears:
            await self.clear_tables()
        if traffic is not None:
            await self.stop_traffic(traffic)
        if self.clears:
            await self.check_free_counts("after every route and group was deleted and a fence completed")
        self.logger.info(f"commands: {self.runner.status_summary()}")
        self.logger.info(f"commands: {self.runner.dating_summary()}")
        self.logger.info(f"commands: {self.runner.room_summary()}")

    async def scenario(self):
        raise NotImplementedError

    # Registers
    async def check_build_registers(self):
        registers = self.env.registers
        for stage, depth in enumerate(commands.NODE_DEPTHS[self.build.name], start=1):
            seen = await registers.master.read_dword(commands.node_depth_address(stage))
            if seen != depth:
                self.runner.fail(f"read BUILD_NODE_DEPTH{stage}", f"{depth}", f"{seen}")
        seen = await registers.read("BUILD_RESULT_DEPTH")
        if seen != commands.RESULT_DEPTHS[self.build.name]:
            depth = commands.RESULT_DEPTHS[self.build.name]
            self.runner.fail("read BUILD_RESULT_DEPTH", f"{depth}", f"{seen}")

    async def hold_completions(self, count=COMPLETION_QUEUE_DEPTH):
        """Stop completion reads and queue count NOP completions, by default a full queue"""
        self.runner.reading.clear()
        for _ in range(count):
            self.runner.submit(model.Command(model.OP_NOP))
        await self.until_register("CPL_COUNT", count)

    def resume_completions(self):
        self.runner.reading.set()
        self.runner.wake_poller.set()

    async def until_register(self, name, value, limit=20000):
        start = self.cycle
        while await self.env.registers.read(name) != value:
            if self.cycle - start > limit:
                raise AssertionError(f"{name} did not reach {value} within {limit} cycles")
            await self.cycles(20)
        self.logger.info(f"{name} reads {value} in cycle {self.cycle}")

    def check_counts_unchanged(self, stimulus_text, before, after):
        differences = commands.count_differences(before, after)
        if differences:
            self.runner.fail(stimulus_text, "free counts unchanged", "; ".join(differences[:6]))

    async def check_free_counts(self, when, expected=None, expected_text="the reset values"):
        seen = await commands.read_free_counts(self.env.registers, self.build)
        differences = commands.count_differences(expected or self.reset_counts, seen)
        lost = await self.env.registers.read("ALLOC_LOST")
        if differences:
            self.runner.fail(
                f"read every FREE_COUNT {when} (ALLOC_LOST {lost:#x})",
                expected_text,
                f"{len(differences)} differ: " + "; ".join(differences[:8]),
            )
        else:
            self.logger.info(f"free counts {when}: all {len(seen)} as expected")
        return seen

    async def fence_and_counts(self, when):
        """Fence so that every deferred free has reached its allocator, then read the counts"""
        await self.runner.run(fence(), strict=True)
        status = await self.env.registers.read("STATUS")
        epoch = await self.env.registers.read("EPOCH")
        level = epoch >> commands.EPOCH_LEVEL_SHIFT & commands.EPOCH_LEVEL_MASK
        if level:
            self.runner.fail(f"fence, then read EPOCH {when}", "deferred-free level 0", f"level {level}")
        if not status & commands.STATUS_IDLE and not self.runner.open:
            self.runner.fail(f"fence, then read STATUS {when}", "IDLE set", f"STATUS {status:#x}")
        return await commands.read_free_counts(self.env.registers, self.build)

    # Routes
    async def clear_tables(self):
        routes = list(self.model.present())
        groups = sorted(self.model.tables().groups)
        self.rng.shuffle(routes)
        deletes = [delete(*route) for route in routes] + [commands.group_delete(group) for group in groups]
        await self.runner.run_all(deletes, strict=True)
        await self.runner.run(fence(), strict=True)
        self.logger.info(
            f"deleted {len(routes)} routes and {len(groups)} groups, fence done in cycle {self.cycle}"
        )


@pyuvm.test()
class RouteChurnTest(RouteTest):
    """Random inserts, replaces and deletes of both families in several VRFs, bad commands included"""

    seed_offset = 10
    ready = 0.6
    commands_small = 160

    async def scenario(self):
        live_target = 26 if self.build.name == "small" else 80
        count = self.commands_small if self.build.name == "small" else 200
        churn = stimulus.Churn(self.rng, self.build, self.traffic, live_target)
        figures = self.scoreboard.figures
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()
        start = self.cycle
        for number in range(count):
            self.runner.submit(churn())
            if number % 50 == 49:
                intended = len(churn.shadow)
                self.logger.info(f"churn: {number + 1} commands submitted, {intended} routes intended")
                await self.runner.settle()
        await self.runner.settle()
        low = figures.tready_low_while_ready - low_before
        self.logger.info(
            f"churn: {count} commands in {self.cycle - start} cycles, "
            f"{len(list(self.model.present()))} routes present, lost {figures.lost}, "
            f"s_axis_req_tready low while m_axis_res_tready high in {low} cycles"
        )
        if low:
            self.runner.fail(
                f"route churn with the output ready on {self.ready:.0%} of cycles",
                "s_axis_req_tready never low while the output is ready",
                f"low in {low} cycles",
            )
        check_offered(self, mark, "route churn")


@pyuvm.test()
class DefaultRouteTest(RouteTest):
    """A /0 default route added, replaced and removed in both families over chains of every length"""

    seed_offset = 20

    async def scenario(self):
        rng = self.rng
        vrfs = list(range(min(self.build.vrf_count, 2)))

        # Add a chain with a prefix of every length on one address per family, /1 to /32 and /1 to /64
        specifics = []
        for family, top in ((IPV4, 32), (IPV6, 64)):
            address = stimulus.ANCHORS[family][0] | rng.getrandbits(model.ADDRESS_BITS[family] - 16)
            for length in range(1, top + 1):
                specifics.append((0, family, stimulus.top_bits(family, address, length), length))
        specifics.append((vrfs[-1], IPV6, stimulus.top_bits(IPV6, stimulus.ANCHORS[IPV6][0], 48), 48))
        hops = stimulus.FORWARD_HOPS
        await self.runner.run_all(
            [insert(*target, hops[number % len(hops)]) for number, target in enumerate(specifics)], strict=True
        )
        self.logger.info(f"default route: {len(specifics)} chain routes in by cycle {self.cycle}")
        defaults = [(vrf, family, 0, 0) for vrf in vrfs for family in (IPV4, IPV6)]
        self.traffic.heat(defaults + specifics)

        for round_number in range(6):
            hops = [rng.choice(stimulus.FORWARD_HOPS) for _ in defaults]
            garbage = round_number % 2

            # Add every default, some with prefix bits set that a /0 ignores
            batch = []
            for (vrf, family, _, _), hop in zip(defaults, hops):
                prefix = rng.getrandbits(model.ADDRESS_BITS[family]) if garbage else 0
                batch.append(insert(vrf, family, prefix, 0, hop))
            batch.append(insert(*defaults[0], stimulus.TRAP_HOP))
            batch.append(replace(*defaults[1], 0, KIND_GROUP))
            await self.submit_round(batch, round_number)

            # Remove them, the second delete of each finding nothing
            batch = [delete(*default) for default in defaults] + [delete(*defaults[0])]
            await self.submit_round(batch, round_number)
        self.logger.info(f"default route: 6 rounds done in cycle {self.cycle}")

    async def submit_round(self, batch, round_number):
        """Back to back on odd rounds, one at a time with lookups in between on even ones"""
        if round_number % 2:
            await self.runner.run_all(batch, strict=True)
            await self.cycles(200)
            return
        for command in batch:
            await self.runner.run(command, strict=True)
            await self.cycles(self.rng.randint(20, 120))


@pyuvm.test()
class SharedNodeTest(RouteTest):
    """Deleting prefixes whose nodes are shared with siblings, in both families and two VRFs"""

    seed_offset = 30

    async def scenario(self):
        rng = self.rng
        routes = stimulus.family_tree(self.build.vrf_count)
        hops = {route: rng.choice(stimulus.FORWARD_HOPS) for route in routes}
        self.traffic.heat(routes)

        # Delete one at a time in random order, then back to back with covering routes first
        for round_number in range(2):
            await self.runner.run_all([insert(*route, hops[route]) for route in routes], strict=True)
            await self.cycles(150)
            order = list(routes)
            if round_number == 0:
                rng.shuffle(order)
                self.logger.info(f"shared nodes: deleting {len(order)} routes one at a time in random order")
                for route in order:
                    await self.runner.run(delete(*route), strict=True)
                    await self.cycles(rng.randint(10, 40))
                continue
            order.sort(key=lambda route: route[3])
            self.logger.info(f"shared nodes: deleting {len(order)} routes back to back, shortest first")
            await self.runner.run_all([delete(*route) for route in order], strict=True)
            await self.cycles(150)


@pyuvm.test()
class ReplaceBurstTest(RouteTest):
    """One prefix replaced, and inserted and deleted in turn, faster than epochs drain"""

    seed_offset = 40
    window = 16
    ready = 0.8

    async def scenario(self):
        rng = self.rng
        anchor4, anchor6 = stimulus.ANCHORS[IPV4][2], stimulus.ANCHORS[IPV6][2]
        cover4 = (0, IPV4, anchor4, 16)
        target4 = (0, IPV4, anchor4 | 0x0A50, 28)
        target6 = (0, IPV6, anchor6 | 0x77 << 72, 56)
        setup = [insert(*cover4, 9), insert(*target4, 10), insert(*target6, 11)]
        await self.runner.run_all(setup, strict=True)
        self.traffic.heat([target4, target6])
        self.epoch_samples = []

        # Replace the same prefixes back to back
        batch = []
        for step in range(24):
            target = target6 if step % 3 == 2 else target4
            batch.append(replace(*target, rng.choice(stimulus.FORWARD_HOPS)))
        await self.burst("replace", batch)

        # Alternate insert and delete of one prefix, each delete advancing the epoch
        batch = []
        for step in range(20):
            target = target6 if step % 5 == 4 else target4
            batch.append(delete(*target))
            batch.append(insert(*target, rng.choice(stimulus.FORWARD_HOPS)))
        level = await self.burst("insert and delete", batch)
        if not level:
            self.runner.fail(
                "20 deletes and inserts of one prefix in turn, queued at once under lookups",
                "frees of a delete still pending while the next commands run (deferred-free level above 0)",
                "level 0 in every EPOCH sample",
            )

        # Mix all three on one prefix, with deletes of the cover
        batch = []
        for _ in range(6):
            hop = rng.choice(stimulus.FORWARD_HOPS)
            batch += [replace(*target4, hop), delete(*target4), delete(*cover4), insert(*cover4, hop)]
            batch += [insert(*target4, hop + 1), replace(*target4, stimulus.DROP_HOP)]
        await self.burst("mixed", batch)

    async def burst(self, name, batch):
        start = self.cycle
        tickets = [self.runner.submit(command, strict=True) for command in batch]
        sampler = cocotb.start_soon(self.sample_epoch())
        await self.runner.settle()
        sampler.cancel()
        count, mean, worst = self.runner.latency_figures(tickets)
        holds = sum(1 for value in self.epoch_samples if value & commands.EPOCH_HOLD)
        shift, level_mask = commands.EPOCH_LEVEL_SHIFT, commands.EPOCH_LEVEL_MASK
        levels = [value >> shift & level_mask for value in self.epoch_samples]
        level = max(levels, default=0)
        busy = [value >> commands.EPOCH_BUSY_SHIFT & commands.EPOCH_BUSY_MASK for value in self.epoch_samples]
        busiest = max((bin(bits).count("1") for bits in busy), default=0)
        self.logger.info(
            f"{name} burst: {count} commands in {self.cycle - start} cycles, push to completion mean "
            f"{mean:.0f} max {worst}, EPOCH.HOLD in {holds} of {len(self.epoch_samples)} samples, "
            f"deferred-free level up to {level}, up to {busiest} epochs busy at once"
        )
        self.epoch_samples = []
        return level

    async def sample_epoch(self):
        while True:
            self.epoch_samples.append(await self.env.registers.read("EPOCH"))
            await self.cycles(16)


@pyuvm.test()
class CrossEngineTest(RouteTest):
    """Next-hop and group commands meeting route commands, and a delete followed by a reusing insert"""

    seed_offset = 50

    async def scenario(self):
        rng = self.rng
        hops = iter(stimulus.FRESH_HOPS)
        cover = (0, IPV4, stimulus.top_bits(IPV4, stimulus.ANCHORS[IPV4][1], 20), 20)
        await self.runner.run(insert(*cover, 12), strict=True)

        # Write a next hop, then at once a route to it, and undo both the other way round
        for step in range(10):
            hop = next(hops)
            family = IPV4 if step % 2 == 0 else IPV6
            if family == IPV4:
                target = (0, IPV4, cover[2] | step << 8 | 0x40, 26)
            else:
                target = (step % self.build.vrf_count, IPV6, fill_prefix(0x30 + step), 64)
            self.traffic.heat([target])
            await self.runner.run_all([next_hop(hop), insert(*target, hop)], strict=True)
            await self.cycles(rng.randint(40, 160))
            await self.runner.run_all([delete(*target), next_hop(hop, valid=0)], strict=True)
            await self.cycles(rng.randint(40, 160))
        self.logger.info(f"next hop then route: 10 pairs done in cycle {self.cycle}")

        # Remove a member, then at once move a route onto the group
        group_route = (0, IPV4, stimulus.top_bits(IPV4, cover[2] | 0x0C00, 22), 22)
        await self.runner.run(insert(*group_route, 20), strict=True)
        self.traffic.heat([group_route])
        for member in stimulus.GROUP_MEMBERS[1][:3]:
            await self.runner.run_all(
                [commands.member_remove(1, member), replace(*group_route, 1, KIND_GROUP)], strict=True
            )
            await self.runner.run(replace(*group_route, 20), strict=True)
            await self.cycles(100)

        # Commit a next hop, delete a route with lookups on it, and insert a route that may reuse its nodes
        deleted = (0, IPV6, fill_prefix(0x40), 64)
        await self.runner.run(insert(*deleted, 13), strict=True)
        for step in range(8):
            hop = next(hops)
            reused = ((step + 1) % self.build.vrf_count, IPV6, fill_prefix(0x41 + step), 64)
            self.traffic.heat([deleted, reused])
            await self.cycles(100)
            await self.runner.run_all([next_hop(hop), delete(*deleted), insert(*reused, hop)], strict=True)
            await self.cycles(rng.randint(60, 200))
            deleted = reused
        self.logger.info(f"commit, delete, reusing insert: 8 rounds done in cycle {self.cycle}")


@pyuvm.test()
class FullTableTest(RouteTest):
    """Fill the node banks until TABLE_FULL, then delete and insert at the full table"""

    seed_offset = 60
    window = 4
    fill_limit = 120

    async def scenario(self):
        rng = self.rng
        build = self.build
        vrfs = list(range(min(build.vrf_count, 2)))

        # Add sibling pairs that diverge deep in the trie, so that deleting one copies shared nodes
        pairs = []
        for first_byte in PAIR_BYTES:
            low = (0, IPV6, fill_prefix(first_byte), 64)
            high = (0, IPV6, fill_prefix(first_byte) ^ 1 << 87, 64)
            pairs.append((low, high))
        await self.runner.run_all([insert(*route, 14) for pair in pairs for route in pair], strict=True)

        # Fill with /64 routes on a fresh first byte each, every one taking a node in all 14 banks
        self.free_bytes = [(vrf, byte) for vrf in vrfs for byte in range(0x30, 0x100)]
        rng.shuffle(self.free_bytes)
        self.filled = []
        full = await self.fill()
        self.logger.info(f"fill: {len(self.filled)} routes in, first TABLE_FULL at {route_text(full)}")
        if full is None:
            self.runner.fail(
                f"{len(self.filled)} inserts of /64 routes on fresh first bytes",
                "TABLE_FULL once the node banks are full",
                "no TABLE_FULL",
            )
            return
        counts = await self.fence_and_counts("at the full table")
        for line in commands.usage_lines(build, counts)[:14]:
            self.logger.info(f"full table: {line}")

        await self.failed_insert_changes_nothing(counts)
        await self.replace_at_full()
        await self.delete_then_insert()
        await self.delete_with_reserve(pairs)

    async def fill(self):
        """Insert fresh /64 routes until one is refused; returns the refused route"""
        full = None
        while self.free_bytes and full is None and len(self.filled) < self.fill_limit:
            batch = []
            for _ in range(self.window):
                vrf, first_byte = self.free_bytes.pop()
                route = (vrf, IPV6, fill_prefix(first_byte), 64)
                hop = self.rng.choice(stimulus.FORWARD_HOPS)
                batch.append((route, self.runner.submit(insert(*route, hop))))
            await self.runner.settle()
            for route, ticket in batch:
                if ticket.status == model.STATUS_OK:
                    self.filled.append(route)
                elif ticket.status == model.STATUS_TABLE_FULL and full is None:
                    full = route
            self.traffic.heat(self.filled[-8:])
        return full

    async def failed_insert_changes_nothing(self, before):
        vrf, first_byte = self.free_bytes.pop()
        route = (vrf, IPV6, fill_prefix(first_byte), 64)
        self.traffic.heat([route])
        ticket = await self.runner.run(insert(*route, 15))
        after = await self.fence_and_counts("after a failed insert")
        if ticket.status == model.STATUS_TABLE_FULL:
            self.check_counts_unchanged(f"insert {route_text(route)} answered TABLE_FULL at the full table", before, after)
        else:
            status = commands.status_name(ticket.status)
            self.logger.warning(f"insert {route_text(route)} at the full table: {status}")

    async def replace_at_full(self):
        """A replace allocates nothing, so it works at a full table"""
        routes = self.rng.sample(self.filled, 6)
        self.traffic.heat(routes)
        await self.runner.run_all([replace(*route, stimulus.DROP_HOP) for route in routes], strict=True)
        self.logger.info(f"full table: 6 replaces done in cycle {self.cycle}")

    async def delete_then_insert(self):
        """Write a next hop, delete a route with lookups on it, and insert at once into its nodes"""
        rng = self.rng
        hops = iter(stimulus.FRESH_HOPS)
        for step in range(8):
            deleted = self.filled.pop(rng.randrange(len(self.filled)))
            vrf, first_byte = self.free_bytes.pop()
            inserted = (vrf, IPV6, fill_prefix(first_byte), 64)
            hop = next(hops)
            self.traffic.heat([deleted, inserted])
            await self.cycles(80)
            await self.runner.run_all([next_hop(hop), delete(*deleted), insert(*inserted, hop)], strict=True)
            self.filled.append(inserted)
            await self.cycles(rng.randint(40, 120))
        self.logger.info(f"full table: 8 delete and insert pairs done in cycle {self.cycle}")

    async def delete_with_reserve(self, pairs):
        """Delete one route of a pair at the full table, so that it copies shared nodes with the
        reserve, check that the reserve is whole again, and refill before the next delete"""
        self.traffic.heat([route for pair in pairs for route in pair])
        for number, (route, _) in enumerate(pairs):
            await self.runner.run(delete(*route), strict=True)
            counts = await self.fence_and_counts("after a delete at the full table")
            broken = [bank for bank in range(1, 15) if counts[(bank - 1, 4)] == 0]
            if broken:
                self.runner.fail(
                    f"delete {route_text(route)} at the full table, then a fence",
                    "a free class-4 block in every node bank (the reserve is whole again)",
                    f"none in node banks {broken}",
                )
            refused = await self.fill()
            self.logger.info(
                f"full table: paired delete {number + 1} done, refilled up to {route_text(refused)}"
            )


@pyuvm.test()
class RouteRateTest(RouteTest):
    """IPv4 route change rate at 83% offered load with the output ready, and latency of both families"""

    seed_offset = 70
    ready = 1
    serial_changes = 30
    sustained_changes = 200

    async def scenario(self):
        rng = self.rng
        figures = self.scoreboard.figures
        vrfs = list(range(min(self.build.vrf_count, 4)))
        pool = stimulus.PrefixPool(rng, vrfs, families=(IPV4,))
        prefixes = set()
        while len(prefixes) < 24:
            target = pool.prefix()
            if target[3] >= 8:
                prefixes.add(target)
        self.prefixes = sorted(prefixes)
        self.present = set()
        deep = (0, IPV6, fill_prefix(0x2A), 64)
        await self.runner.run(insert(*deep, 16), strict=True)
        self.traffic.heat(self.prefixes + [deep])
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()

        # Time each change alone, then keep the queue fed
        serial = await self.change_run(self.serial_changes, window=1)
        sustained = await self.change_run(self.sustained_changes, window=16)
        low = figures.tready_low_while_ready - low_before

        count, mean, worst = self.runner.latency_figures(serial[0])
        self.logger.info(
            f"targets: {count} IPv4 route changes one at a time, push to completion mean {mean:.0f} "
            f"max {worst} cycles"
        )
        count, mean, worst = self.runner.latency_figures(sustained[0])
        rate = ROUTE_CHANGE_BUDGET * count / sustained[1]
        self.logger.info(
            f"targets: {count} IPv4 route changes with up to 16 queued in {sustained[1]} cycles, "
            f"{rate:.2f} changes per {ROUTE_CHANGE_BUDGET} cycles, push to completion mean {mean:.0f} "
            f"max {worst} cycles"
        )
        accepted = 100 * figures.accepted_cycles / max(1, figures.active_cycles)
        self.logger.info(
            f"targets: s_axis_req_tready low while m_axis_res_tready high in {low} cycles, "
            f"requests accepted in {accepted:.1f}% of cycles"
        )
        if rate < 1:
            self.runner.fail(
                f"{count} IPv4 route changes at 83% offered load",
                f"at least one change per {ROUTE_CHANGE_BUDGET} cycles",
                f"{rate:.2f} changes per {ROUTE_CHANGE_BUDGET} cycles",
            )
        count, _, worst = self.runner.latency_figures(serial[0])
        if worst > ROUTE_CHANGE_BUDGET:
            self.runner.fail(
                f"{count} IPv4 route changes one at a time at 83% offered load",
                f"every change completed within {ROUTE_CHANGE_BUDGET} cycles of its push",
                f"{worst} cycles",
            )
        check_intake(self, mark, low, "route changes")

    async def change_run(self, count, window):
        """Successful IPv4 inserts, replaces and deletes; returns the tickets and the cycles taken"""
        rng = self.rng
        self.runner.window = window
        start = self.cycle
        tickets = []
        for _ in range(count):
            absent = [target for target in self.prefixes if target not in self.present]
            present = sorted(self.present)
            choice = rng.random()
            if present and (choice < 0.35 or not absent):
                target = rng.choice(present)
                self.present.discard(target)
                command = delete(*target)
            elif present and choice < 0.6:
                command = replace(*rng.choice(present), rng.choice(stimulus.FORWARD_HOPS))
            else:
                target = rng.choice(absent)
                self.present.add(target)
                command = insert(*target, rng.choice(stimulus.FORWARD_HOPS))
            tickets.append(self.runner.submit(command, strict=True))
        await self.runner.settle()
        self.runner.window = self.window
        return tickets, self.cycle - start

    def final_phase(self):
        figures = self.scoreboard.figures
        latency = {family: figures.idle_latency.get(family) for family in (IPV4, IPV6)}
        self.logger.info(
            f"targets: latency with the output idle IPv4 {latency[IPV4]}, IPv6 {latency[IPV6]}, "
            f"lost {figures.lost}, checked {figures.checked} of {figures.results} results"
        )
        expected = (self.build.lookup_latency,) * 2
        if latency[IPV4] != expected or latency[IPV6] != expected:
            self.runner.fail(
                "lookups of both families with the output idle", f"latency {expected}", f"{latency}"
            )
        super().final_phase()


class CapacityModel(long_stimulus.LongRouteModel, commands.LatestModel):
    """Newest version only while the tables fill, every version once lookups run beside commands,
    with /128 routes placed in the host table and anchors in the anchor table"""

    keeps_versions = False

    def publish(self, tables):
        if self.keeps_versions:
            return commands.RouteModel.publish(self, tables)
        return super().publish(tables)

    def tables(self, version=None):
        if self.keeps_versions:
            return commands.RouteModel.tables(self, version)
        return super().tables(version)


class WindowTally(ResultPairs):
    """Results whose version window holds a change, and those whose expected value it changes"""

    def build_phase(self):
        super().build_phase()
        self.recording = False

    def count(self, test):
        """Count the recorded results, once every command in their windows has completed"""
        versions = test.scoreboard.versions
        for request, seen in self.waiting:
            low = versions.lower(request.cycle)
            high = max(low, min(versions.upper(seen.cycle), test.model.version))
            if high == low:
                self.single += 1
                continue
            self.spanning += 1
            outcomes = {test.model.lookup(request.request, version).pack() for version in range(low, high + 1)}
            self.deciding += len(outcomes) > 1
        self.waiting = []


def full_classes(counts, build):
    """Lowest size class from which each full allocator has no free block outside its reserve"""
    full = {}
    for allocator in commands.allocator_depths(build):
        top = trie_shape.top_class(allocator)
        if counts[(allocator, top)] > 1:
            continue
        wanted = top
        while wanted and not counts[(allocator, wanted - 1)]:
            wanted -= 1
        full[allocator] = wanted
    return full


class FullTraffic:
    """Route lookups, with a share of flows aimed at the rules being changed"""

    def __init__(self, routes, seed):
        self.routes = routes
        self.rng = random.Random(seed)
        self.rules = []

    def __call__(self):
        if self.rules and self.rng.random() < RULE_FLOW_SHARE:
            return acl_stimulus.rule_flow(self.rng, self.rng.choice(self.rules))
        return self.routes()


def loose_rule(rng, rule_id):
    """A rule on DSCP and family only, which no group pattern covers, so it can only go to the overflow array"""
    mask = acl_rule_set.field(acl_rule_set.DSCP) | acl_rule_set.field(acl_rule_set.FAMILY)
    value = acl_rule_set.put(acl_rule_set.DSCP, rng.randrange(64))
    value |= acl_rule_set.put(acl_rule_set.FAMILY, rng.getrandbits(1))
    return rule_id, rng.randrange(64), value, mask, rng.choice((model.ACL_PERMIT, model.ACL_DENY))


def route_kind_name(kind, route):
    """Command kind as the churn counts it, /128 routes apart"""
    return f"/128 {kind}" if route[3] == model.HOST_LENGTH else kind


def route_address(route):
    """(vrf, family, prefix, length) of a route key, the prefix as an address"""
    vrf, family, bits, length = route
    return vrf, family, bits << (model.ADDRESS_BITS[family] - length) if length else 0, length


@pyuvm.test()
class CapacityTest(RouteTest):
    """Data-center prefix mix inserted by command until the targets or the first TABLE_FULL, then
    every table topped up to its full point and changed there under lookups"""

    seed_offset = 80
    window = 24
    ready = 1
    clears = False
    background = False
    watchdog_cycles = 6000000

    def make_model(self):
        return CapacityModel(self.build)

    def build_phase(self):
        super().build_phase()
        self.tally = WindowTally("tally", self)

    def connect_phase(self):
        super().connect_phase()
        self.tally.attach(self.env.monitor)

    async def scenario(self):
        await self.fill()
        await self.churn_at_full()

    async def fill(self):
        mix = dc_prefix_mix.generate(self.build.vrf_count)
        inserted = {IPV4: 0, IPV6: 0}
        before_full = None
        refused = None
        start = self.cycle

        # Insert in batches and stop after the batch that saw the first TABLE_FULL
        for first in range(0, len(mix), 256):
            batch = [(entry, self.runner.submit(insert(*entry))) for entry in mix[first : first + 256]]
            await self.runner.settle()
            for (vrf, family, prefix, length, _, _), ticket in batch:
                if ticket.status == model.STATUS_OK:
                    inserted[family] += 1
                elif ticket.status == model.STATUS_TABLE_FULL and refused is None:
                    refused = commands.describe(ticket.command)
                    before_full = dict(inserted)
            self.logger.info(
                f"capacity: {first + len(batch)} inserts done in {self.cycle - start} cycles, "
                f"{inserted[IPV4]} IPv4 and {inserted[IPV6]} IPv6 in"
            )
            if refused is not None:
                break
        counts = await self.fence_and_counts("after the capacity fill")
        before_full = before_full or inserted
        self.logger.info(
            f"capacity: {inserted[IPV4]} IPv4 and {inserted[IPV6]} IPv6 prefixes in after "
            f"{self.cycle - start} cycles, {before_full[IPV4]} and {before_full[IPV6]} before the first "
            f"TABLE_FULL ({refused or 'none'})"
        )
        for line in commands.usage_lines(self.build, counts):
            self.logger.info(f"capacity: {line}")
        placement = self.model.placement
        slots = host_table.WAYS * self.build.host_buckets * host_table.SLOTS
        hosts = sum(1 for _ in placement.entries())
        self.logger.info(
            f"capacity: {hosts} /128 routes in the host table, {hosts - placement.stash_count()} of {slots} "
            f"way slots and {placement.stash_count()} stash entries in use"
        )
        self.logger.info(f"capacity: {long_stimulus.anchor_text(self.model, self.build)}")

        # Look up a sample of the routes against the final version
        rng = self.rng
        routes = list(self.model.present())
        sample = rng.sample(routes, min(3000, len(routes)))
        requests = [
            stimulus.request(rng, vrf, family, stimulus.inside(rng, family, prefix, length))
            for vrf, family, prefix, length in sample
        ]
        await self.send(requests)
        await self.drain()
        self.logger.info(f"capacity: {len(requests)} lookups of inserted prefixes checked")
        for family, name in ((IPV4, "IPv4"), (IPV6, "IPv6")):
            if before_full[family] < CAPACITY_TARGET[family]:
                self.runner.fail(
                    f"data-center mix inserted on the {self.build.name} build",
                    f"{CAPACITY_TARGET[family]} {name} prefixes before the first TABLE_FULL",
                    f"{before_full[family]} ({refused})",
                )

    # Churn at full occupancy
    async def churn_at_full(self):
        """Top the tables up to TABLE_FULL, then change routes, rules and groups there under lookups"""
        figures = self.scoreboard.figures
        self.model.keeps_versions = True
        self.runner.window = CHURN_WINDOW
        self.kinds = Counter()
        present = set(self.model.present())
        extra = dc_prefix_mix.generate(self.build.vrf_count, seed=TOP_UP_SEED, spread=True)
        extra = [entry for entry in extra if entry[:4] not in present]
        taken = present | {entry[:4] for entry in extra}
        self.spare = {}
        for entry in dc_prefix_mix.generate(self.build.vrf_count, seed=SPARE_SEED, spread=True):
            if entry[:4] not in taken:
                self.spare.setdefault((entry[1], entry[3]), []).append(entry[:4])

        # Fill both ID spaces of groups and rules, then insert the second mix until the trie refuses
        # and its /128 routes until the host table does
        await self.fill_groups_and_rules()
        trie_extra = [entry for entry in extra if entry[3] != model.HOST_LENGTH]
        host_extra = [entry for entry in extra if entry[3] == model.HOST_LENGTH]
        await self.insert_until_full("trie top-up", trie_extra, TOP_UP_BATCH, strict=False)
        await self.insert_until_full("host top-up", host_extra, HOST_BATCH, strict=True)
        self.log_occupancy("at the full point")

        # Start lookups and the window tally
        self.route_traffic = stimulus.RouteTraffic(self.build, self.seed + self.seed_offset + 1)
        self.full_traffic = FullTraffic(self.route_traffic, self.seed + self.seed_offset + 2)
        for route in self.rng.sample(list(self.model.present()), CHURN_TARGETS):
            self.route_traffic.aim(*route)
        self.driver.set_load(self.load)
        self.consumer.set_ready(CHURN_READY)
        self.tally.recording = True
        names = ("checked", "lost", "mismatches", "tready_low_while_ready", "accepted_cycles", "active_cycles")
        start = {name: getattr(figures, name) for name in names}
        start_cycle = self.cycle
        traffic = self.start_traffic(self.full_traffic)

        await self.fill_overflow()
        await self.refused_inserts("at the full point")
        before = await self.fence_and_counts("before the churn")
        await self.churn()
        after = await self.fence_and_counts("after the churn")
        await self.refused_inserts("after the churn")

        # Stop the lookups and count what they saw
        await self.stop_traffic(traffic)
        await self.drain()
        self.tally.recording = False
        self.tally.count(self)
        self.log_occupancy("after the churn")
        self.report_counts(before, after)
        seen = {name: getattr(figures, name) - value for name, value in start.items()}
        text = ", ".join(
            f"{kind} {commands.status_name(status)} {count}" for (kind, status), count in sorted(self.kinds.items())
        )
        self.logger.info(f"churn at full: commands {text}")
        self.logger.info(
            f"churn at full: {seen['checked']} lookups checked in {self.cycle - start_cycle} cycles, requests "
            f"accepted in {100 * seen['accepted_cycles'] / max(1, seen['active_cycles']):.1f}% of cycles, lost "
            f"{seen['lost']}, mismatches {seen['mismatches']}, {self.tally.spanning} results whose window "
            f"held a change ({self.tally.deciding} of them with different results across it), "
            f"{self.tally.single} with one version, s_axis_req_tready low while m_axis_res_tready high in "
            f"{seen['tready_low_while_ready']} cycles"
        )
        if seen["tready_low_while_ready"]:
            self.runner.fail(
                f"route churn at full occupancy with the output ready on {CHURN_READY:.0%} of cycles",
                "s_axis_req_tready never low while the output is ready",
                f"low in {seen['tready_low_while_ready']} cycles",
            )

    async def insert_until_full(self, name, entries, batch_size, strict):
        """Insert entries a batch at a time, and stop after the batch that saw the first TABLE_FULL"""
        start = self.cycle
        inserted = 0
        refused = None
        for first in range(0, len(entries), batch_size):
            batch = [
                (entry, self.runner.submit(insert(*entry), strict)) for entry in entries[first : first + batch_size]
            ]
            await self.runner.settle()
            for entry, ticket in batch:
                self.kinds[(name, ticket.status)] += 1
                inserted += ticket.status == model.STATUS_OK
                if ticket.status == model.STATUS_TABLE_FULL and refused is None:
                    refused = commands.describe(ticket.command)
            if refused is not None:
                break
        self.logger.info(
            f"churn at full: {name}, {inserted} inserted in {self.cycle - start} cycles, first TABLE_FULL "
            f"{refused or 'none'}"
        )
        if refused is None:
            self.runner.fail(f"{name} with {len(entries)} routes", "a TABLE_FULL", "none")

    def log_occupancy(self, when):
        routes = Counter(
            "/128" if length == model.HOST_LENGTH else "long" if length > 64 else "IPv6" if family == IPV6 else "IPv4"
            for _, family, _, length in self.model.present()
        )
        placement = self.model.placement
        self.logger.info(
            f"churn at full: {when}, {routes['IPv4']} IPv4, {routes['IPv6']} IPv6 trie, {routes['long']} long and "
            f"{routes['/128']} /128 routes, stash {placement.stash_count()}, "
            f"{long_stimulus.anchor_text(self.model, self.build)}"
        )

    def report_counts(self, before, after):
        for label, counts in (("before", before), ("after", after)):
            full = full_classes(counts, self.build)
            self.logger.info(f"churn at full: {label} the churn, {self.full_text(full)}")
            for line in commands.usage_lines(self.build, counts):
                self.logger.info(f"churn at full: {label}: {line}")
        differences = commands.count_differences(before, after)
        self.logger.info(f"churn at full: {len(differences)} free counts differ after the churn")

    # Inserts that must be refused
    async def refused_inserts(self, when):
        """Inserts that a full allocator or the host placement must refuse, changing nothing"""
        before = await self.fence_and_counts(f"before the refused inserts {when}")
        full = full_classes(before, self.build)
        routes = [(route, False) for route in self.trie_refused(full)]
        routes += [(route, True) for route in self.host_refused()]
        for name, strict in (("trie", False), ("/128", True)):
            if sum(1 for _, host in routes if host == strict) < REFUSED_INSERTS:
                self.runner.fail(
                    f"search for {name} inserts that must be refused {when} ({self.full_text(full)})",
                    f"{REFUSED_INSERTS} routes",
                    f"{sum(1 for _, host in routes if host == strict)}",
                )
        self.route_traffic.heat([route for route, _ in routes])
        await self.cycles(200)
        for route, strict in routes:
            ticket = await self.runner.run(insert(*route, self.rng.choice(stimulus.FORWARD_HOPS)), strict)
            self.kinds[("refused insert", ticket.status)] += 1
            if ticket.status != model.STATUS_TABLE_FULL:
                self.runner.fail(
                    f"{commands.describe(ticket.command)} {when}, with the free counts {self.full_text(full)}",
                    "TABLE_FULL",
                    f"status {commands.status_name(ticket.status)}",
                )
        await self.refused_rule(when)
        after = await self.fence_and_counts(f"after the refused inserts {when}")
        self.check_counts_unchanged(f"{len(routes)} refused inserts {when}, then a fence", before, after)
        self.logger.info(
            f"churn at full: {len(routes)} inserts {when} ({self.full_text(full)}), "
            f"{sum(1 for _, strict in routes if strict)} of them /128 routes"
        )

    @staticmethod
    def full_text(full):
        text = ", ".join(
            f"{commands.allocator_name(allocator)} full from class {wanted}" for allocator, wanted in sorted(full.items())
        )
        return text or "no allocator full"

    def trie_refused(self, full):
        """New trie routes that add a child to a node whose larger child array cannot be allocated"""
        shape = self.runner.shape
        shape.sync(self.model.tables().routes)
        nodes = {node for node, below in shape.below.items() if below}
        found = []
        for parent in sorted(nodes):
            vrf, family, stage, bits = parent
            children = shape.children[parent]
            if stage not in full or stage >= model.LAST_STAGE[family] or children >= 16:
                continue
            if trie_shape.size_class(children + 1) < full[stage]:
                continue
            free = [nibble for nibble in range(16) if (vrf, family, stage + 1, bits << 4 | nibble) not in nodes]
            route = (vrf, family, bits << 4 | self.rng.choice(free), 4 * stage + 8)
            if any(wanted >= full.get(allocator, 99) for allocator, wanted in shape.needs(route)):
                found.append(route_address(route))
        return self.rng.sample(found, min(REFUSED_INSERTS, len(found)))

    def host_refused(self):
        """New /128 routes inside present /64 subnets for which the placement finds no room"""
        rng = self.rng
        tables = self.model.tables()
        subnets = [route for route in self.model.present() if route[1] == IPV6 and route[3] == 64]
        found = []
        for _ in range(20000):
            vrf, _, prefix, _ = rng.choice(subnets)
            address = prefix | rng.getrandbits(64)
            if (vrf, address) not in tables.hosts and not self.model.placement.plan(vrf, address).fits:
                found.append((vrf, IPV6, address, model.HOST_LENGTH))
            if len(found) == REFUSED_INSERTS:
                break
        return found

    # Changes at the full point
    async def churn(self):
        rng = self.rng
        retry = []
        start = self.cycle
        spare_rules = {rule[0]: rule for rule in acl_rule_set.generate(self.build.vrf_count, seed=RULE_SEED)}
        for round_number in range(CHURN_ROUNDS):
            tables = self.model.tables()
            present = list(self.model.present())
            trie_routes = [route for route in present if route[3] != model.HOST_LENGTH]
            host_routes = [route for route in present if route[3] == model.HOST_LENGTH]
            chosen = rng.sample(trie_routes, ROUND_REPLACES + ROUND_PAIRS)
            chosen += rng.sample(host_routes, ROUND_HOST_PAIRS + 1)
            replaced = chosen[: ROUND_REPLACES - 1] + chosen[-1:]
            paired = chosen[ROUND_REPLACES - 1 : -1]
            steps = [[(kind, command, command)] for kind, command in retry]
            touched = [route for route in replaced + paired]

            # Replace with another next hop or group
            for route in replaced[1:]:
                index, kind = stimulus.route_index(rng)
                while (kind, index) == tables.route(*route):
                    index, kind = stimulus.route_index(rng)
                steps.append([(route_kind_name("replace", route), replace(*route, index, kind), None)])

            # Point a route at a group, and on some rounds change the group's members behind it
            group = rng.choice(sorted(tables.groups))
            step = [("replace", replace(*replaced[0], group, KIND_GROUP), None)]
            if round_number % MEMBER_ROUNDS == 0:
                step.append(self.member_command(group, tables.groups[group]))
            steps.append(step)

            # Delete and insert the same or a new prefix, putting the old one back if that is refused
            for route in paired:
                new = self.new_prefix(route) if rng.random() < 0.5 else route
                kind = route_kind_name("reinsert" if new == route else "new insert", route)
                index, route_kind = stimulus.route_index(rng)
                back = insert(*route, index, route_kind)
                first = (route_kind_name("delete", route), delete(*route), None)
                steps.append([first, (kind, insert(*new, index, route_kind), back)])
                touched.append(new)

            # Swap one rule for the same rule or another one under its ID
            rule_id = rng.choice(sorted(tables.rules))
            rule = tables.rules[rule_id]
            back = acl_stimulus.rule_insert(rule_id, rule.priority, rule.value, rule.mask, rule.action)
            other = acl_stimulus.generated_rule_insert(spare_rules[rule_id])
            new = back if rng.random() < 0.5 else other
            kind = "rule reinsert" if new is back else "rule new insert"
            steps.append([("rule delete", acl_stimulus.rule_delete(rule_id), None), (kind, new, back)])
            self.full_traffic.rules = [rule.value, new.fields["value"]]

            # Queue the round in a random order, each step's commands in turn
            rng.shuffle(steps)
            self.route_traffic.heat(touched)
            tickets = []
            for step in steps:
                for kind, command, back in step:
                    strict = command.opcode != model.OP_ROUTE_INSERT or command.fields["length"] == model.HOST_LENGTH
                    tickets.append((kind, back, self.runner.submit(command, strict)))
            await self.runner.settle()
            retry = []
            for kind, back, ticket in tickets:
                self.kinds[(kind, ticket.status)] += 1
                if ticket.status == model.STATUS_TABLE_FULL and back is not None:
                    label = "rule" if kind.startswith("rule") else "/128" if kind.startswith("/128") else None
                    retry.append((f"{label} put back" if label else "put back", back))
            if round_number % 10 == 9:
                self.logger.info(
                    f"churn at full: {round_number + 1} rounds done in {self.cycle - start} cycles, "
                    f"{len(retry)} refused inserts to put back"
                )
        if retry:
            tickets = await self.runner.run_all([command for _, command in retry], strict=False)
            for (kind, _), ticket in zip(retry, tickets):
                self.kinds[(kind, ticket.status)] += 1

    def member_command(self, group, members_of):
        """A member add, remove or swap on one group, with next hops from outside the group"""
        rng = self.rng
        members = members_of.members()
        outside = rng.randrange(self.build.next_hop_depth)
        while outside in members:
            outside = rng.randrange(self.build.next_hop_depth)
        kind = rng.choice(("member add", "member remove", "member swap") if len(members) > 1 else ("member add",))
        if kind == "member add":
            return kind, commands.member_add(group, outside), None
        if kind == "member remove":
            return kind, commands.member_remove(group, rng.choice(members)), None
        return kind, commands.member_swap(group, rng.choice(members), outside), None

    # Groups and rules
    async def fill_groups_and_rules(self):
        """Create every ECMP group and insert the 512-rule set, so that both ID spaces are full"""
        start = self.cycle
        groups = ecmp_group_set.generate(self.build.ecmp_groups, self.build.next_hop_depth)
        created = self.model.tables().groups
        setup = [
            commands.group_create(group, members, wide) for group, wide, members in groups if group not in created
        ]
        setup += acl_stimulus.port_region_setup()
        setup += [acl_stimulus.group_pattern(group, pattern) for group, pattern in enumerate(acl_rule_set.PATTERNS)]
        setup += [acl_stimulus.generated_rule_insert(rule) for rule in acl_rule_set.generate(self.build.vrf_count)]
        tickets = await self.runner.run_all(setup, strict=True)
        for ticket in tickets:
            self.kinds[(commands.OP_NAMES[ticket.command.opcode], ticket.status)] += 1
        use = await self.read_use_counts("after the group and rule fill")
        tables = self.model.tables()
        wide = sum(1 for group in tables.groups.values() if group.wide)
        self.logger.info(
            f"churn at full: {len(tables.groups)} ECMP groups ({wide} of 256 buckets) and {len(tables.rules)} rules "
            f"in {self.cycle - start} cycles, ACL_RULES_USED {use['ACL_RULES_USED']}, ACL_OVERFLOW_USED "
            f"{use['ACL_OVERFLOW_USED']}"
        )

    async def read_use_counts(self, when):
        """Fence, then read the ACL use counts and compare them with the model"""
        await self.runner.run(fence(), strict=True)
        seen = {}
        for name, offset in acl_stimulus.ACL_USE_REGISTERS.items():
            seen[name] = await self.env.registers.master.read_dword(offset)
        expected = acl_stimulus.expected_use_counts(self.model.tables(), self.build)
        for name, value in expected.items():
            if seen[name] != value:
                self.runner.fail(f"fence, then read {name} {when}", f"{value}", f"{seen[name]}")
        return seen

    def bucket_rules(self):
        tables = self.model.tables()
        overflow = {entry.rule_id for entry in acl_model.state_of(tables, self.build).overflow if entry is not None}
        return sorted(set(tables.rules) - overflow), len(overflow)

    async def fill_overflow(self):
        """Give the IDs of bucket rules to loose rules until the overflow array is full"""
        rules, used = self.bucket_rules()
        batch = []
        for rule_id in self.rng.sample(rules, self.build.acl_overflow - used):
            batch += [acl_stimulus.rule_delete(rule_id), acl_stimulus.generated_rule_insert(loose_rule(self.rng, rule_id))]
        tickets = await self.runner.run_all(batch, strict=True)
        for ticket in tickets:
            self.kinds[("overflow fill " + commands.OP_NAMES[ticket.command.opcode], ticket.status)] += 1
        use = await self.read_use_counts("after the overflow fill")
        self.logger.info(
            f"churn at full: {len(batch) // 2} bucket rules swapped for loose rules, ACL_OVERFLOW_USED "
            f"{use['ACL_OVERFLOW_USED']} of {self.build.acl_overflow}"
        )

    async def refused_rule(self, when):
        """Swap a bucket rule for a loose rule, which a full overflow array must refuse, and put it back"""
        rules, used = self.bucket_rules()
        if used < self.build.acl_overflow:
            await self.fill_overflow()
            rules, used = self.bucket_rules()
        before = await self.read_use_counts(f"before the refused rule insert {when}")
        rule_id = self.rng.choice(rules)
        rule = self.model.tables().rules[rule_id]
        loose = loose_rule(self.rng, rule_id)
        self.full_traffic.rules = [rule.value, loose[2]]
        batch = [
            acl_stimulus.rule_delete(rule_id),
            acl_stimulus.generated_rule_insert(loose),
            acl_stimulus.rule_insert(rule_id, rule.priority, rule.value, rule.mask, rule.action),
        ]
        tickets = await self.runner.run_all(batch, strict=True)
        self.kinds[("refused rule insert", tickets[1].status)] += 1
        if tickets[1].status != model.STATUS_TABLE_FULL:
            self.runner.fail(
                f"{acl_stimulus.describe(batch[1])} {when} with the overflow array full",
                "TABLE_FULL",
                f"status {commands.status_name(tickets[1].status)}",
            )
        after = await self.read_use_counts(f"after the refused rule insert {when}")
        if after != before:
            self.runner.fail(f"refused rule insert {when}, then a fence", f"use counts {before}", f"{after}")

    def new_prefix(self, route):
        """A prefix of the same family and length that no version has held, or the route itself"""
        _, family, _, length = route
        pool = self.spare.get((family, length))
        if length == model.HOST_LENGTH:
            vrf, _, prefix, _ = route
            return vrf, IPV6, prefix ^ self.rng.getrandbits(48), length
        return pool.pop() if pool else route


SMALL_TESTS = [
    "RouteChurnTest",
    "DefaultRouteTest",
    "SharedNodeTest",
    "ReplaceBurstTest",
    "CrossEngineTest",
    "FullTableTest",
]
SCALE16_TESTS = ["RouteChurnTest", "RouteRateTest"]


def run(build, testcase, name):
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top",
        "test_top_routes",
        build=build,
        seed=SEED,
        name=f"top_routes/{name}",
        testcase=testcase,
    )


def test_top_routes_small():
    run("small", [test for test in SMALL_TESTS if test != "FullTableTest"], "top_routes_small")


def test_top_routes_full_table_small():
    run("small", ["FullTableTest"], "top_routes_full_table_small")


@pytest.mark.scale16
def test_top_routes_scale16():
    run("scale16", SCALE16_TESTS, "top_routes_scale16")


@pytest.mark.capacity
def test_top_routes_capacity_scale16():
    run("scale16", ["CapacityTest"], "top_capacity_scale16")


def test_route_stimulus_on_model():
    """Dry run of the route stimulus against the model alone"""
    build = model.BUILDS["small"]
    reference = commands.RouteModel(build)
    rng = random.Random(SEED)
    print("route stimulus: next hops, groups and the shared-node tree on the model")
    for command in stimulus.setup_commands():
        assert reference.execute(command) == model.STATUS_OK, commands.describe(command)

    # Check that every delete of the tree changes the result of an address that ends on it
    routes = stimulus.family_tree(build.vrf_count)
    hops = stimulus.FORWARD_HOPS
    for number, route in enumerate(routes):
        assert reference.execute(insert(*route, hops[number % len(hops)])) == model.STATUS_OK
    rng.shuffle(routes)
    for route in routes:
        vrf, family, prefix, length = route
        for _ in range(200):
            address = stimulus.inside(rng, family, prefix, length)
            match = reference.tables().longest_match(vrf, family, address)
            if match[0] == length:
                break
        request = model.Request(vrf=vrf, family=family, dst_addr=address)
        before = reference.lookup(request)
        assert reference.execute(delete(*route)) == model.STATUS_OK
        assert reference.lookup(request) != before, f"deleting {route} changes nothing at {address:#x}"

    # Check that the churn reaches every status the model decides, with and without the extension
    build_variants.register("small_ext0")
    for name in ("small", "small_ext0"):
        build = model.BUILDS[name]
        reference = commands.RouteModel(build)
        traffic = stimulus.RouteTraffic(build, SEED)
        churn = stimulus.Churn(rng, build, traffic, 26)
        statuses = {}
        long_inserts = 0
        for _ in range(2000):
            command = churn()
            status = reference.decide(command, model.STATUS_OK, strict=True)
            statuses[status] = statuses.get(status, 0) + 1
            long_inserts += status == model.STATUS_OK and command.fields["length"] in model.LONG_LENGTHS
        print(f"route stimulus: churn statuses on the {name} build {sorted(statuses.items())}, {long_inserts} long")
        expected = [model.STATUS_OK, model.STATUS_EXISTS, model.STATUS_NOT_FOUND, model.STATUS_BAD_COMMAND]
        if build.ext_depth:
            assert long_inserts >= 20 and model.STATUS_UNSUPPORTED_LENGTH not in statuses
        else:
            expected.append(model.STATUS_UNSUPPORTED_LENGTH)
        for status in expected:
            assert statuses.get(status, 0) >= 20, f"status {status} seen {statuses.get(status, 0)} times"


def test_trie_shape_on_model():
    """The trie arrays that the room check counts agree with the buddy replay of the route fill,
    and removing routes leaves the arrays of the routes that stay"""
    rng = random.Random(SEED)
    geometry = trie.Geometry(2, (1 << 16,) * trie.STAGES, 1 << 18)
    fill = route_fill.TrieFill(geometry, model.BUILDS["small"].host_buckets)
    shape = trie_shape.TrieShape()
    pool = stimulus.PrefixPool(rng, [0, 1])
    routes = []
    for _ in range(3000):
        vrf, family, prefix, length = pool.prefix()
        route = trie_shape.route_key(vrf, family, prefix, length)
        if route in shape.routes:
            continue

        # Check the blocks of each insert before placing it
        fill.marked = []
        changes = fill._changes(vrf, family, trie.walk_key(family, prefix), length)
        fill._undo()
        allocators = [trie_shape.RESULTS if owner == route_fill.RESULTS else owner - 1 for _, _, owner in changes]
        expected = sorted(zip(allocators, [trie_shape.size_class(count) for _, count, _ in changes]))
        assert sorted(shape.needs(route)) == expected, route
        assert fill.insert(vrf, family, prefix, length) is None
        shape.add(route)
        routes.append(route)

    # Compare the arrays with the replay's blocks
    blocks = {allocator: Counter() for allocator in shape.arrays}
    for array, (_, count) in fill.blocks.items():
        kind, path = array
        allocator = {"root": 0, "results": trie_shape.RESULTS}.get(kind, len(path) - 2)
        blocks[allocator][trie_shape.size_class(count)] += 1
    assert {key: +value for key, value in shape.arrays.items()} == {key: +value for key, value in blocks.items()}

    # Remove half of the routes and compare with a shape built from the rest
    rng.shuffle(routes)
    rest = trie_shape.TrieShape()
    for route in routes[: len(routes) // 2]:
        shape.remove(route)
    for route in routes[len(routes) // 2 :]:
        rest.add(route)
    assert {key: +value for key, value in shape.arrays.items()} == {key: +value for key, value in rest.arrays.items()}
    print(f"trie shape: {len(routes)} routes, needs and arrays agree with the buddy replay")


def test_dc_prefix_mix():
    """The data-center mix has its counts, unique prefixes and its usual length peaks"""
    routes = dc_prefix_mix.generate(16)
    assert routes == dc_prefix_mix.generate(16)
    keys = {(vrf, family, prefix, length) for vrf, family, prefix, length, _, _ in routes}
    assert len(keys) == len(routes)
    for line in dc_prefix_mix.summary(routes):
        print(f"dc mix: {line}")
    hosts = [route for route in routes if route[3] == model.HOST_LENGTH]
    assert all(route[1] == IPV6 for route in hosts)
    assert abs(len(hosts) / CAPACITY_TARGET[IPV6] - dc_prefix_mix.HOST_SHARE) < 0.01
    for family, peak, limit in ((IPV4, 24, 32), (IPV6, 48, 127)):
        lengths = [route[3] for route in routes if route[1] == family]
        assert len(lengths) == CAPACITY_TARGET[family]
        assert max(length for length in lengths if length != model.HOST_LENGTH) <= limit
        assert max(set(lengths), key=lengths.count) == peak

    # Check the long share: links from their own /64s, links in shared /64s, /80 and /96
    long_routes = [route for route in routes if route[1] == IPV6 and route[3] in model.LONG_LENGTHS]
    subnets = Counter((vrf, prefix >> 64) for vrf, _, prefix, _, _, _ in long_routes)
    lengths = Counter(route[3] for route in long_routes)
    print(f"dc mix: {len(long_routes)} long prefixes under {len(subnets)} /64s, lengths {sorted(lengths.items())}")
    assert abs(len(long_routes) / (CAPACITY_TARGET[IPV6] - len(hosts)) - dc_prefix_mix.LONG_SHARE) < 0.01
    assert set(lengths) == {80, 96, 126, 127}
    assert sum(1 for count in subnets.values() if count == 1) > len(subnets) // 2
    assert max(subnets.values()) >= 8
    for vrf, family, prefix, length, _, _ in routes:
        assert prefix == stimulus.top_bits(family, prefix, length)


def test_dc_prefix_mix_demand():
    """Every 1/16-scale node bank, extension bank and the result table hold the data-center mix with
    margin, and the anchor table places every /64 that holds a long prefix.

    The demand of a table is the mix's arrays at their buddy block sizes, plus the reserve and one
    block of the largest class for the path in flight."""
    geometry = trie.BUILDS["scale16"]
    build = model.BUILDS["scale16"]
    prefixes = {}
    shape = trie_shape.TrieShape()
    for vrf, family, prefix, length, _, _ in dc_prefix_mix.generate(geometry.vrf_count):
        if family == IPV6 and length in model.LONG_LENGTHS:
            shape.add(trie_shape.route_key(vrf, family, prefix, length))
        elif length != model.HOST_LENGTH:
            prefixes.setdefault((vrf, family), {})[(prefix, length)] = 1
    image = trie.build_image(prefixes, geometry)

    # Add the extension arrays to the image's
    words = Counter(image.buddy_words)
    for allocator, arrays in shape.arrays.items():
        table = trie.TABLE_RESULT if allocator == trie_shape.RESULTS else ("extension", allocator)
        words[table] += sum(count << size_class for size_class, count in arrays.items())
    tables = [
        (f"node bank {stage}", trie.node_table(stage), 16, geometry.depth(trie.node_table(stage)))
        for stage in range(1, trie.STAGES + 1)
    ]
    tables.append(("result table", trie.TABLE_RESULT, 32, geometry.depth(trie.TABLE_RESULT)))
    tables += [
        (commands.allocator_name(allocator), ("extension", allocator), 16, build.ext_depth)
        for allocator in trie_shape.EXTENSION_ALLOCATORS
    ]
    short = []
    for name, table, largest, depth in tables:
        arrays = words[table]
        demand = arrays + 2 * largest
        print(f"dc mix demand: {name}: arrays {arrays}, demand {demand}, depth {depth} ({depth / demand:.2f}x)")
        if depth < DEMAND_MARGIN * demand:
            short.append(name)
    assert not short, f"below {DEMAND_MARGIN} times the mix's demand: {', '.join(short)}"

    # Place the anchors of the /64s
    anchors = long_stimulus.AnchorTable(build.anchor_buckets)
    refused = [key for key in shape.long_sets if not anchors.insert(*key, None).fits]
    slots = host_table.WAYS * build.anchor_buckets * host_table.SLOTS
    print(f"dc mix demand: {len(shape.long_sets)} anchors in {slots} way slots, stash {anchors.stash_count()}")
    assert not refused, f"{len(refused)} anchors without a place"


def test_dc_prefix_mix_hosts():
    """The mix's /128 routes placed by the host table model at the 1/16-scale bucket count"""
    buckets = model.BUILDS["scale16"].host_buckets
    table = host_table.HostTable(buckets)
    hosts = [route for route in dc_prefix_mix.generate(16) if route[3] == model.HOST_LENGTH]
    refused = [route for route in hosts if not table.insert(route[0], route[2], (route[5], route[4])).fits]
    slots = host_table.WAYS * buckets * host_table.SLOTS
    placed = sum(1 for _ in table.entries())
    chains = {length: table.moves.count(length) for length in sorted(set(table.moves))}
    print(
        f"dc mix hosts: {placed} of {len(hosts)} /128 routes placed in {slots} way slots "
        f"({100 * (placed - table.stash_count()) / slots:.1f}% full), stash {table.stash_count()}, "
        f"chain lengths {chains}"
    )
    assert not refused, f"{len(refused)} /128 routes refused, the first {refused[0]}"
    for vrf, _, prefix, _, index, kind in hosts:
        assert table.find(vrf, prefix) is not None


@pytest.mark.parametrize(
    "node_depth, host_share, long_share, reaches",
    [
        (trie.BUILDS["scale16"].node_depth, dc_prefix_mix.HOST_SHARE, dc_prefix_mix.LONG_SHARE, True),
        (trie.BUILDS["scale16"].node_depth, 0, dc_prefix_mix.LONG_SHARE, True),
        ((1024, 1024, 2048, 2048, 8192, 4096) + (1024,) * 8, 0, 0, False),
    ],
)
def test_dc_prefix_mix_fill(node_depth, host_share, long_share, reaches):
    """Replay of the mix through buddy models of the allocators, the host table and the anchor
    table, in the capacity test's order.

    The last case, the mix without /128 routes and long prefixes and bank 11 at 1,024 words, must
    run out in bank 11 as the capacity test on the build with those depths did."""
    build = model.BUILDS["scale16"]
    geometry = trie.BUILDS["scale16"]
    geometry = trie.Geometry(geometry.vrf_count, tuple(node_depth), geometry.result_depth)
    fill = route_fill.TrieFill(geometry, build.host_buckets, build.ext_depth, build.anchor_buckets)
    mix = dc_prefix_mix.generate(geometry.vrf_count, host_share=host_share, long_share=long_share)
    inserted, refused = fill.replay(mix)
    print(f"dc mix fill: {inserted[IPV4]} IPv4 and {inserted[IPV6]} IPv6 in, refused {refused}")
    depths = list(enumerate(node_depth, 1)) + [(route_fill.RESULTS, geometry.result_depth)]
    depths += [(route_fill.extension_allocator(bank), build.ext_depth) for bank in range(2, 17)]
    for allocator, depth in depths:
        used = fill.words_in_use(allocator)
        print(f"dc mix fill: allocator {allocator}: {used} of {depth} words in use")
    anchors = sum(1 for _ in fill.anchors.entries())
    print(f"dc mix fill: {anchors} anchors, {fill.anchors.stash_count()} in the stash")
    if reaches:
        assert refused is None and inserted[IPV4] == CAPACITY_TARGET[IPV4]
        assert inserted[IPV6] == CAPACITY_TARGET[IPV6]
    else:
        assert refused is not None and refused[-1] == 11
