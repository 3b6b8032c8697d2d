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

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import dc_prefix_mix  # noqa: E402
import host_stimulus as host  # noqa: E402
import host_table  # noqa: E402
import route_commands as commands  # noqa: E402
import route_fill  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import trie_image as trie  # noqa: E402
import trie_shape  # noqa: E402
from apl_env import AplTest  # noqa: E402
from apl_model import IPV4, IPV6, KIND_GROUP  # noqa: E402
from apl_scoreboard import LINE_RATE_SHARE  # noqa: E402
from route_commands import delete, fence, insert, next_hop, replace  # noqa: E402

SEED = 7321
ROUTE_CHANGE_BUDGET = 1800
CAPACITY_TARGET = {IPV4: 8192, IPV6: 2048}

# Depth over demand that the 1/16-scale banks keep for the data-center mix
DEMAND_MARGIN = 1.4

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


class RouteTest(AplTest):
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

    def final_phase(self):
        runner = getattr(self, "runner", None)
        cases = runner.cases if runner is not None else []
        for case in cases[:20]:
            self.logger.error(f"failing case\n{case}")
        try:
            super().final_phase()
        finally:
            if cases:
                raise AssertionError(f"{len(cases)} failing command cases, the first: {cases[0].stimulus}")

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

    async def check_free_counts(self, when):
        seen = await commands.read_free_counts(self.env.registers)
        differences = commands.count_differences(self.reset_counts, seen)
        lost = await self.env.registers.read("ALLOC_LOST")
        if differences:
            self.runner.fail(
                f"read every FREE_COUNT {when} (ALLOC_LOST {lost:#x})",
                "the reset values",
                f"{len(differences)} differ: " + "; ".join(differences[:8]),
            )
        else:
            self.logger.info(f"free counts {when}: all 96 as expected")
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
        return await commands.read_free_counts(self.env.registers)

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
            differences = commands.count_differences(before, after)
            if differences:
                self.runner.fail(
                    f"insert {route_text(route)} answered TABLE_FULL at the full table",
                    "free counts unchanged",
                    "; ".join(differences[:6]),
                )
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
        check_offered(self, mark, "route changes")
        if low:
            self.runner.fail(
                "route changes at 83% offered load with m_axis_res_tready held high",
                "s_axis_req_tready never low",
                f"low in {low} cycles",
            )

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


class CapacityModel(host.HostRouteModel, commands.LatestModel):
    """Newest version only, with /128 routes placed in the host table"""


@pyuvm.test()
class CapacityTest(RouteTest):
    """Data-center prefix mix inserted by command until the targets or the first TABLE_FULL"""

    seed_offset = 80
    window = 24
    ready = 1
    clears = False
    background = False
    watchdog_cycles = 6000000

    def make_model(self):
        return CapacityModel(self.build)

    async def scenario(self):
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

    # Check that the churn reaches every status the model decides
    traffic = stimulus.RouteTraffic(build, SEED)
    churn = stimulus.Churn(rng, build, traffic, 26)
    statuses = {}
    for _ in range(2000):
        command = churn()
        status = reference.decide(command, model.STATUS_OK, strict=True)
        statuses[status] = statuses.get(status, 0) + 1
    print(f"route stimulus: churn statuses {sorted(statuses.items())}")
    for status in (
        model.STATUS_OK,
        model.STATUS_EXISTS,
        model.STATUS_NOT_FOUND,
        model.STATUS_UNSUPPORTED_LENGTH,
        model.STATUS_BAD_COMMAND,
    ):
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
    blocks = {allocator: Counter() for allocator in range(trie_shape.RESULTS + 1)}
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
    for family, peak, limit in ((IPV4, 24, 32), (IPV6, 48, 64)):
        lengths = [route[3] for route in routes if route[1] == family]
        assert len(lengths) == CAPACITY_TARGET[family]
        assert max(length for length in lengths if length != model.HOST_LENGTH) <= limit
        assert max(set(lengths), key=lengths.count) == peak
    hosts = [route for route in routes if route[3] == model.HOST_LENGTH]
    assert all(route[1] == IPV6 for route in hosts)
    assert abs(len(hosts) / CAPACITY_TARGET[IPV6] - dc_prefix_mix.HOST_SHARE) < 0.01
    for vrf, family, prefix, length, _, _ in routes:
        assert prefix == stimulus.top_bits(family, prefix, length)


def test_dc_prefix_mix_demand():
    """Every 1/16-scale node bank and the result table hold the data-center mix with margin.

    The demand of a table is the mix's arrays at their buddy block sizes, plus the reserve and one
    block of the largest class for the path in flight."""
    geometry = trie.BUILDS["scale16"]
    prefixes = {}
    for vrf, family, prefix, length, _, _ in dc_prefix_mix.generate(geometry.vrf_count):
        if length != model.HOST_LENGTH:
            prefixes.setdefault((vrf, family), {})[(prefix, length)] = 1
    image = trie.build_image(prefixes, geometry)
    tables = [(f"node bank {stage}", trie.node_table(stage), 16) for stage in range(1, trie.STAGES + 1)]
    tables.append(("result table", trie.TABLE_RESULT, 32))
    short = []
    for name, table, largest in tables:
        arrays = image.buddy_words[table]
        demand = arrays + 2 * largest
        depth = geometry.depth(table)
        print(f"dc mix demand: {name}: arrays {arrays}, demand {demand}, depth {depth} ({depth / demand:.2f}x)")
        if depth < DEMAND_MARGIN * demand:
            short.append(name)
    assert not short, f"below {DEMAND_MARGIN} times the mix's demand: {', '.join(short)}"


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
    "node_depth, host_share, reaches",
    [
        (trie.BUILDS["scale16"].node_depth, dc_prefix_mix.HOST_SHARE, True),
        (trie.BUILDS["scale16"].node_depth, 0, True),
        ((1024, 1024, 2048, 2048, 8192, 4096) + (1024,) * 8, 0, False),
    ],
)
def test_dc_prefix_mix_fill(node_depth, host_share, reaches):
    """Replay of the mix through buddy models of the allocators and the host table, in the capacity
    test's order.

    The last case, the mix without /128 routes and bank 11 at 1,024 words, must run out in bank 11
    as the capacity test on the build with those depths did."""
    geometry = trie.BUILDS["scale16"]
    geometry = trie.Geometry(geometry.vrf_count, tuple(node_depth), geometry.result_depth)
    fill = route_fill.TrieFill(geometry, model.BUILDS["scale16"].host_buckets)
    inserted, refused = fill.replay(dc_prefix_mix.generate(geometry.vrf_count, host_share=host_share))
    print(f"dc mix fill: {inserted[IPV4]} IPv4 and {inserted[IPV6]} IPv6 in, refused {refused}")
    for allocator, depth in list(enumerate(node_depth, 1)) + [(route_fill.RESULTS, geometry.result_depth)]:
        used = fill.words_in_use(allocator)
        print(f"dc mix fill: allocator {allocator}: {used} of {depth} words in use")
    if reaches:
        assert refused is None and inserted[IPV4] == CAPACITY_TARGET[IPV4]
        assert inserted[IPV6] == CAPACITY_TARGET[IPV6]
    else:
        assert refused is not None and refused[-1] == 11
