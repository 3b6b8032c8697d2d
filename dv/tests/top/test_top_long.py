"""Top-level tests of IPv6 prefixes of 65 to 127 bits"""

import itertools
import os
import random
import sys
from collections import Counter
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]
sys.path.append(str(DV / "tests" / "unit" / "alloc"))

import pytest  # noqa: E402
import pyuvm  # noqa: E402

import anchor_table  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import build_variants  # noqa: E402
import host_stimulus as host  # noqa: E402
import long_stimulus as long  # noqa: E402
import route_commands as commands  # noqa: E402
import route_fill  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import trie_image as trie  # noqa: E402
import trie_shape  # noqa: E402
from anchor_table import TABLE_STASH, TABLE_WAYS  # noqa: E402
from apl_model import IPV4, IPV6, STATUS_ECC_ERROR, STATUS_OK, STATUS_TABLE_FULL  # noqa: E402
from apl_scoreboard import ResultPairs  # noqa: E402
from route_commands import delete, fence, insert, replace  # noqa: E402
from test_top_host import HostTest, error_counts_clear  # noqa: E402
from test_top_routes import check_offered  # noqa: E402

SEED = 6563

if os.environ.get("APL_BUILD") in build_variants.VARIANTS:
    build_variants.register(os.environ["APL_BUILD"])

LATENCY_BUDGET = 64
HUNDREDS = 200
BROKEN_LANE = 1
KINDS = ("host", "long", "short", "walk")


def long_text(route):
    vrf, family, prefix, length = route
    return f"vrf {vrf} {commands.prefix_text(family, prefix, length)}"


def anchor_where(location):
    """A find_anchor location in the placement's form"""
    if location is None:
        return None
    return tuple(location) if location[0] == "stash" else tuple(location[1:])


class LongTest(HostTest):
    """Host test whose model places anchors, with the offered load checked over each scenario"""

    audits_host = False
    watchdog_cycles = 800000

    def make_model(self):
        return long.LongRouteModel(self.build)

    async def scenario(self):
        self.walker = long.ExtensionWalker(self.runner, self.model)
        await self.check_long_registers()
        mark = self.scoreboard.load_mark()
        await self.steps()
        check_offered(self, mark, type(self).__name__)

    async def steps(self):
        raise NotImplementedError

    async def check_long_registers(self):
        registers = self.env.registers
        expected = {"BUILD_EXT_DEPTH": self.build.ext_depth, "BUILD_LATENCY": self.build.lookup_latency}
        if self.build.ext_depth:
            expected["BUILD_ANCHOR_BUCKETS"] = self.build.anchor_buckets
        for name, value in expected.items():
            seen = await registers.read(name)
            if seen != value:
                self.runner.fail(f"read {name}", f"{value}", f"{seen}")

    async def clear_tables(self):
        await super().clear_tables()
        if self.build.ext_depth:
            await long.audit_anchors(self, "after every route was deleted")

    async def check_free_counts(self, when, expected=None, expected_text="the reset values"):
        """Compare the free counts with their reset values, or the free words with the depths less the
        blocks that invalidated anchor entries left allocated"""
        lost = self.model.lost
        if not any(lost.values()):
            return await super().check_free_counts(when, expected, expected_text)
        seen = await commands.read_free_counts(self.env.registers, self.build)
        for allocator, depth in commands.allocator_depths(self.build).items():
            free = commands.free_words(seen, allocator)
            if free != depth - lost[allocator]:
                self.runner.fail(
                    f"read every FREE_COUNT {when}, with blocks of invalidated anchors lost until reset",
                    f"{commands.allocator_name(allocator)} {depth - lost[allocator]} free words "
                    f"({lost[allocator]} lost)",
                    f"{free}",
                )
        self.logger.info(f"free counts {when}: free words as expected with {dict(lost)} words lost")
        return seen

    # Anchors
    async def check_anchor(self, vrf, upper, when):
        """Find the anchor of a /64 by audit reads and compare its place and word with the model"""
        placement = self.model.anchors
        location, entry = await long.find_anchor(self.runner, placement, vrf, upper)
        expected = placement.find(vrf, upper)
        text = f"audit reads of the anchor of vrf {vrf} /64 {upper:#x} {when}"
        if anchor_where(location) != expected:
            self.runner.fail(text, f"anchor at {placement.location_text(vrf, upper)}", f"at {location}")
        if entry is None or expected is None:
            return entry
        value, care = anchor_table.entry_word(self.model.tables(), vrf, upper, long.node_bits(self.build))
        if entry.word & care != value:
            self.runner.fail(
                text, f"{self.model.form(vrf, upper)} entry {value:#x} under mask {care:#x}", f"{entry.word:#x}"
            )
        return entry

    def fresh_uppers(self, count, vrf=0, homes=(None, None)):
        """/64s that hold no long prefix yet, with the anchor homes asked for"""
        found = []
        while len(found) < count:
            upper = long.uppers_with_homes(self.rng, vrf, self.build.anchor_buckets, *homes)[0]
            if not self.model.tables().long_prefixes(vrf, upper) and upper not in found:
                found.append(upper)
        return found

    async def check_lookup_log(self, table, address):
        """The first error log entry names the word that lookups read, with source lookup"""
        registers = self.env.registers
        double = await registers.read("ECC_DOUBLE_COUNT")
        irq = await registers.read("IRQ_STATUS")
        entries = await host.error_log(registers)
        text = host.log_text(entries)
        self.logger.info(f"ECC_DOUBLE_COUNT {double}, IRQ_STATUS {irq:#x}, log: {text}")
        if not double or not irq & host.IRQ_ECC_DOUBLE:
            self.runner.fail("lookups of the broken word", "ECC_DOUBLE_COUNT above 0, IRQ bit 3", f"{double}, {irq:#x}")
        if not entries or entries[0] != (table, address, 0):
            self.runner.fail(
                "lookups of the broken word, then the error log",
                f"first entry table {table} address {address} source lookup",
                text,
            )
        return entries


@pyuvm.test()
class LongHundredsTest(LongTest):
    """Hundreds of /127 links under one /64, from inline to trie form and back to inline and gone"""

    seed_offset = 310
    window = 8
    watchdog_cycles = 2000000

    async def steps(self):
        rng = self.rng
        runner = self.runner
        vrf = 0
        upper = self.fresh_uppers(1, vrf)[0]
        cover = (vrf, IPV6, upper << 64, 64)
        links = [long.long_route(vrf, upper, 2 * number, 127) for number in range(HUNDREDS)]
        beyond = [long.long_route(vrf, upper, 2 * HUNDREDS + 2 * number, 127) for number in range(8)]
        await runner.run(insert(*cover, 3), strict=True)
        self.traffic.heat([cover] + beyond)
        before = await self.fence_and_counts("with the covering /64 alone")

        # Insert the links in random order, checking the form after the first and the second
        order = list(links)
        rng.shuffle(order)
        for number, route in enumerate(order[:2]):
            await runner.run(insert(*route, stimulus.FORWARD_HOPS[number]), strict=True)
            await self.host_lookups([route, cover], each=4)
            await self.check_form(upper, ("inline", "trie")[number], f"after {number + 1} links")
        await self.insert_hosts(order[2:])
        self.logger.info(f"hundreds: {len(links)} /127 links in by cycle {self.cycle}")
        await self.check_form(upper, "trie", f"after {len(links)} links")
        await self.host_lookups(rng.sample(links, 40) + [cover] + beyond, each=3)

        # Replace some of them in trie form, then delete all but one in random order
        replaced = rng.sample(links, 12)
        await runner.run_all([replace(*route, rng.choice(stimulus.FORWARD_HOPS)) for route in replaced], strict=True)
        await self.host_lookups(replaced, each=4)
        last = order.pop(rng.randrange(len(order)))
        rng.shuffle(order)
        for first in range(0, len(order), self.window):
            batch = order[first : first + self.window]
            self.traffic.heat(batch + [last, cover])
            await runner.run_all([delete(*route) for route in batch], strict=True)
        self.logger.info(f"hundreds: deleted down to {long_text(last)} by cycle {self.cycle}")
        await self.check_form(upper, "inline", "after deleting down to one link")
        await runner.run(replace(*last, stimulus.DROP_HOP), strict=True)
        await self.host_lookups([last, cover], each=6)
        await self.check_form(upper, "inline", "after a replace of the last link")

        # Delete the last one, then find every block back
        await runner.run(delete(*last), strict=True)
        await self.host_lookups([last, cover], each=4)
        await self.check_form(upper, None, "after deleting every link")
        after = await self.fence_and_counts("after every link was deleted")
        self.check_counts_unchanged(f"{len(links)} /127 links inserted and deleted under one /64", before, after)

    async def check_form(self, upper, form, when):
        if self.model.form(0, upper) != form:
            self.runner.fail(f"model form {when}", form, self.model.form(0, upper))
        entry = await self.check_anchor(0, upper, when)
        seen = None if entry is None else ("inline", "trie")[entry.form]
        if seen != form:
            self.runner.fail(f"anchor of /64 {upper:#x} {when}", f"{form or 'no'} entry", f"{seen or 'no'} entry")


@pyuvm.test()
class AnchorFullTest(LongTest):
    """Long prefixes on fresh /64s until the anchor table refuses one, with nothing changed by the refusals"""

    seed_offset = 320
    window = 8

    async def steps(self):
        rng = self.rng
        runner = self.runner
        placement = self.model.anchors
        build = self.build
        places = 2 * build.anchor_buckets * anchor_table.SLOTS + anchor_table.STASH_ENTRIES
        filled = []
        refused = None
        while refused is None and len(filled) < 2 * places:
            batch = []
            for _ in range(self.window):
                vrf = rng.randrange(build.vrf_count)
                upper = self.fresh_uppers(1, vrf)[0]
                route = long.long_route(vrf, upper, rng.getrandbits(64), rng.choice((127, 126, 96, 80)))
                batch.append((route, runner.submit(insert(*route, rng.choice(stimulus.FORWARD_HOPS)), strict=True)))
            await runner.settle()
            for route, ticket in batch:
                if ticket.status == STATUS_OK:
                    filled.append(route)
                elif ticket.status == STATUS_TABLE_FULL and refused is None:
                    refused = route
            self.traffic.heat(filled[-16:])
        self.logger.info(
            f"anchor fill: {len(filled)} of {places} places taken, first TABLE_FULL at "
            f"{long_text(refused) if refused else 'none'}, stash {placement.stash_count()}, moves "
            f"{Counter(placement.moves)}"
        )
        if refused is None:
            runner.fail(f"{len(filled)} long prefixes on fresh /64s", "TABLE_FULL once no anchor place is left", "none")
            return

        # Refuse more /64s and check that the refusals changed nothing
        before = await self.fence_and_counts("with the anchor table full")
        await long.audit_anchors(self, "with the anchor table full")
        others = []
        while len(others) < 4:
            vrf = rng.randrange(build.vrf_count)
            upper = self.fresh_uppers(1, vrf)[0]
            if not placement.plan(vrf, upper).fits:
                others.append(long.long_route(vrf, upper, rng.getrandbits(64), 127))
        tickets = await runner.run_all([insert(*route, 5) for route in others + [refused]], strict=True)
        self.traffic.heat(others + [refused] + filled[-8:])
        await self.cycles(400)
        after = await self.fence_and_counts("after refused long prefixes")
        self.check_counts_unchanged("long prefixes refused with TABLE_FULL at a full anchor table", before, after)
        await long.audit_anchors(self, "after refused long prefixes")
        self.logger.info(f"anchor fill: refused inserts answered {[commands.status_name(t.status) for t in tickets]}")

        # A second prefix under a present /64 needs no anchor place
        target = rng.choice(filled)
        second = long.long_route(target[0], long.upper_of(target), rng.getrandbits(64), 65)
        await runner.run(insert(*second, 6), strict=True)
        await self.host_lookups([target, second], each=4)

        # Free a stash entry, and the first refused prefix takes a place
        in_stash = [entry.key for entry in placement.stash if entry is not None]
        in_stash = [key for key in in_stash if key != (target[0], long.upper_of(target))]
        if not in_stash:
            runner.fail("anchor fill", "anchors in the stash at the full table", "none")
            return
        vrf, upper = in_stash[0]
        freed = [route for route in filled if (route[0], long.upper_of(route)) == (vrf, upper)]
        await runner.run_all([delete(*route) for route in freed], strict=True)
        await runner.run(insert(*refused, 7), strict=True)
        await self.host_lookups([refused] + freed, each=4)
        await self.check_anchor(refused[0], long.upper_of(refused), "after a stash entry was freed")


@pyuvm.test()
class LongPrecedenceTest(LongTest):
    """/128, /127, /65 and /64 on one key in every insert order and every delete order"""

    seed_offset = 330
    window = 4

    async def steps(self):
        rng = self.rng
        vrfs = list(range(min(self.build.vrf_count, 2)))
        sets = {}
        probes = []
        for vrf in vrfs:
            upper = self.fresh_uppers(1, vrf)[0]
            key = upper << 64 | rng.getrandbits(64)
            sets[vrf] = {
                "host": host.host_route(vrf, key),
                "long": long.long_route(vrf, upper, key, 127),
                "short": long.long_route(vrf, upper, key, 65),
                "walk": (vrf, IPV6, upper << 64, 64),
            }

            # Probe the key, then one address inside each route but outside the next longer one
            probes.append(host.host_route(vrf, key))
            for flip in (0, 1, 2, 63, 64):
                probes.append(host.host_route(vrf, key ^ (1 << flip)))
        hops = {"host": 5, "long": 4, "short": 3, "walk": 2}
        self.traffic.heat(probes)

        orders = list(itertools.permutations(KINDS))
        for number, inserts in enumerate(orders):
            deletes = orders[number * 5 % len(orders)]
            for kind in inserts:
                await self.runner.run_all([insert(*sets[vrf][kind], hops[kind] + vrf) for vrf in vrfs], strict=True)
                await self.cycles(rng.randint(20, 80))
            for kind in deletes:
                await self.runner.run_all([delete(*sets[vrf][kind]) for vrf in vrfs], strict=True)
                await self.cycles(rng.randint(20, 80))
            if number % 6 == 5:
                self.logger.info(
                    f"precedence: {number + 1} of {len(orders)} insert and delete orders done in cycle {self.cycle}, "
                    f"{self.scoreboard.figures.checked} results checked"
                )


@pyuvm.test()
class LongReexposureTest(LongTest):
    """Covering routes re-exposed across the /64 boundary: long prefixes over walk routes and the reverse"""

    seed_offset = 340
    window = 4

    async def steps(self):
        rng = self.rng
        runner = self.runner
        for vrf in range(min(self.build.vrf_count, 2)):
            upper = self.fresh_uppers(1, vrf)[0]
            low = rng.getrandbits(64)
            site = (vrf, IPV6, stimulus.top_bits(IPV6, upper << 64, 48), 48)
            pair = (vrf, IPV6, stimulus.top_bits(IPV6, upper << 64, 63), 63)
            subnet = (vrf, IPV6, upper << 64, 64)
            wide = long.long_route(vrf, upper, low, 80)
            narrow = long.long_route(vrf, upper, low, 96)
            link = long.long_route(vrf, upper, low ^ 1 << 40, 127)
            first = long.long_route(vrf, upper, low, 65)
            probes = [site, pair, subnet, wide, narrow, link, first]
            probes += [host.host_route(vrf, upper << 64 | low ^ 1 << flip) for flip in (0, 20, 40, 62, 63, 64)]
            self.traffic.heat(probes)
            hops = iter(stimulus.FORWARD_HOPS)

            # Delete a /96 under a /80 and a /48, then the /80, and the same with the /80 first
            steps = [
                [insert(*site, next(hops)), insert(*wide, next(hops)), insert(*narrow, next(hops))],
                [delete(*narrow)],
                [delete(*wide)],
                [insert(*wide, next(hops)), insert(*narrow, next(hops))],
                [delete(*wide)],
                [delete(*narrow)],
            ]

            # Delete the /64 and the /63 under long prefixes, and a /65 over both
            steps += [
                [insert(*subnet, next(hops)), insert(*narrow, next(hops)), insert(*link, next(hops))],
                [delete(*subnet)],
                [insert(*pair, next(hops))],
                [insert(*first, next(hops))],
                [delete(*pair)],
                [insert(*subnet, next(hops))],
                [delete(*first)],
                [delete(*narrow), delete(*link)],
                [delete(*subnet), delete(*site)],
            ]
            for batch in steps:
                await runner.run_all(batch, strict=True)
                await self.host_lookups(probes, each=2)
            self.logger.info(f"re-exposure: vrf {vrf} done in cycle {self.cycle}")


@pyuvm.test()
class AnchorMoveTest(LongTest):
    """Cuckoo moves of anchor entries, inline and trie, under lookups, up to a chain of eight moves"""

    seed_offset = 350
    window = 8

    async def steps(self):
        rng = self.rng
        runner = self.runner
        placement = self.model.anchors
        vrf = rng.randrange(self.build.vrf_count)
        trial = anchor_table.AnchorTable(self.build.anchor_buckets)
        uppers = host.longest_chain_keys(rng, vrf, trial, long.uppers_with_homes)
        if uppers is None:
            runner.fail("anchor layout of the eight-move chain", "a layout", "none")
            return

        # Place every /64 but the last with one prefix, and give every third a second one
        routes = [long.long_route(vrf, upper, rng.getrandbits(64), 127) for upper in uppers]
        seconds = [long.long_route(vrf, upper, rng.getrandbits(64), 96) for upper in uppers[:-1:3]]
        await self.insert_hosts(routes[:-1])
        await self.insert_hosts(seconds)
        plan = placement.plan(vrf, uppers[-1])
        self.logger.info(f"moves: {len(uppers) - 1} /64s laid out, the last one plans {host.placement_text(plan)}")
        if len(plan.chain) != host.cuckoo_chain.MOVES:
            runner.fail("plan of the last laid-out /64", f"{host.cuckoo_chain.MOVES} moves", host.placement_text(plan))
        await long.audit_anchors(self, "before the chain")

        # Insert the last one with lookups on every moved entry
        self.traffic.heat(routes + seconds)
        await self.cycles(300)
        await runner.run(insert(*routes[-1], 9), strict=True)
        await self.host_lookups(routes + seconds, each=3)
        await long.audit_anchors(self, "after the eight-move chain")

        # Fill further with random /64s, changing moved entries, until a few more chains have run
        chains = len([moves for moves in placement.moves if moves])
        extra = []
        while len([moves for moves in placement.moves if moves]) < chains + 6 and len(extra) < 80:
            uppers = self.fresh_uppers(self.window, vrf)
            batch = [long.long_route(vrf, upper, rng.getrandbits(64), 126) for upper in uppers]
            if not all(placement.plan(vrf, long.upper_of(route)).fits for route in batch):
                break
            self.traffic.heat(batch + rng.sample(routes, 8))
            changes = [replace(*rng.choice(routes + seconds), rng.choice(stimulus.FORWARD_HOPS))]
            await runner.run_all([insert(*route, 10) for route in batch] + changes, strict=True)
            extra += batch
        self.logger.info(f"moves: {len(extra)} more /64s, chain lengths {Counter(placement.moves)}")
        await self.host_lookups(routes + seconds + extra, each=1)
        await long.audit_anchors(self, "after the fill")


@pyuvm.test()
class LongFormTest(LongTest):
    """/64s moved between inline and trie form and back under lookups, one of them held in the stash"""

    seed_offset = 360
    window = 4
    rounds = 4

    async def steps(self):
        rng = self.rng
        runner = self.runner
        buckets = self.build.anchor_buckets
        homes = tuple(rng.sample(range(buckets), 1)) + tuple(rng.sample(range(buckets), 1))

        # Crowd one pair of homes so that the last /64 of nine goes to the stash
        crowded = self.fresh_uppers(9, 0, homes)
        fillers = [long.long_route(0, upper, 0, 127) for upper in crowded[:8]]
        await self.insert_hosts(fillers)
        subnets = [(0, crowded[8])] + [(vrf, self.fresh_uppers(1, vrf)[0]) for vrf in range(self.build.vrf_count)][:2]
        for round_number in range(self.rounds):
            for vrf, upper in subnets:
                await self.form_round(vrf, upper, round_number)
            self.logger.info(f"forms: round {round_number} done in cycle {self.cycle}")

    async def form_round(self, vrf, upper, round_number):
        rng = self.rng
        runner = self.runner
        lengths = rng.sample((65, 66, 71, 80, 96, 112, 124, 126), 2)
        first = long.long_route(vrf, upper, rng.getrandbits(64), 127)
        second = long.long_route(vrf, upper, rng.getrandbits(64), lengths[0])
        third = long.long_route(vrf, upper, rng.getrandbits(64), lengths[1])
        cover = (vrf, IPV6, upper << 64, 64)
        probes = [first, second, third, cover]
        self.traffic.heat(probes)
        hop = rng.choice(stimulus.FORWARD_HOPS)
        steps = (
            ([insert(*cover, hop)] if round_number % 2 else []) + [insert(*first, hop)],
            [insert(*second, hop + 1)],
            [replace(*first, stimulus.TRAP_HOP), replace(*second, 1, model.KIND_GROUP)],
            [delete(*first)],
            [replace(*second, hop)],
            [insert(*third, hop + 2)],
            [delete(*second)],
            [delete(*third)] + ([delete(*cover)] if round_number % 2 else []),
        )
        for batch in steps:
            await runner.run_all(batch, strict=True)
            await self.host_lookups(probes, each=2)
            await self.check_anchor(vrf, upper, f"in round {round_number}")


@pyuvm.test()
class LongChurnTest(LongTest):
    """Random route commands with a large share of long prefixes under lookups"""

    seed_offset = 370
    window = 16
    ready = 0.6
    watchdog_cycles = 3000000
    churn_commands = 600

    async def steps(self):
        rng = self.rng
        runner = self.runner
        live_target = 40 if self.build.name == "small" else 160
        churn = long.LongChurn(rng, self.build, self.traffic, live_target)
        start = self.cycle
        for number in range(self.churn_commands):
            runner.submit(churn())
            if number % 50 == 49:
                await runner.settle()
                self.logger.info(
                    f"long churn: {number + 1} commands in cycle {self.cycle}, "
                    f"{long.anchor_text(self.model, self.build)}, {self.scoreboard.figures.checked} results checked"
                )
        await runner.settle()
        self.logger.info(
            f"long churn: {self.churn_commands} commands in {self.cycle - start} cycles, "
            f"{len(list(self.model.present()))} routes present, {runner.room_summary()}"
        )
        await long.audit_anchors(self, "after the churn")


@pyuvm.test()
class LongDeleteAllTest(LongTest):
    """Walk, host and long routes of every form deleted in two orders, every free count at its reset value after each"""

    seed_offset = 380
    window = 8
    rounds = 2

    async def steps(self):
        rng = self.rng
        for round_number in range(self.rounds):
            routes = self.population(rng)
            tickets = [self.runner.submit(insert(*route, rng.choice(stimulus.FORWARD_HOPS))) for route in routes]
            await self.runner.settle()
            placed = [route for route, ticket in zip(routes, tickets) if ticket.status == STATUS_OK]
            self.traffic.heat(rng.sample(placed, min(48, len(placed))))
            counts = await self.fence_and_counts(f"with round {round_number}'s routes in")
            for line in commands.usage_lines(self.build, counts)[-15:]:
                self.logger.info(f"delete all: {line}")
            anchors = long.anchor_text(self.model, self.build)
            self.logger.info(f"delete all: {len(placed)} of {len(routes)} routes in, {anchors}")

            # Delete long prefixes from the longest, or everything at random, then fence
            present = list(self.model.present())
            if round_number % 2 == 0:
                present.sort(key=lambda route: -route[3])
            else:
                rng.shuffle(present)
            for first in range(0, len(present), 16):
                await self.runner.run_all([delete(*route) for route in present[first : first + 16]], strict=True)
            await self.runner.run(fence(), strict=True)

            # Expect the reset counts but for the pool blocks that the groups still hold
            groups = [group for group in self.model.tables().groups.values() if group is not None]
            await self.check_free_counts(
                f"after round {round_number} deleted every route and a fence completed",
                commands.group_free_counts(self.build, groups),
                f"the reset values, less the pool blocks of {len(groups)} groups",
            )
            await long.audit_anchors(self, f"after round {round_number}")

    def population(self, rng):
        """Walk and host routes, inline /64s, tries of two to six prefixes and one dense trie"""
        routes = stimulus.family_tree(self.build.vrf_count)
        routes += self.fresh_hosts(12)
        for vrf in range(self.build.vrf_count):
            for upper in self.fresh_uppers(10, vrf):
                routes.append(long.long_route(vrf, upper, rng.getrandbits(64), rng.randint(65, 127)))
            for upper in self.fresh_uppers(4, vrf):
                low = rng.getrandbits(64)
                for _ in range(rng.randint(2, 4)):
                    near = low ^ rng.getrandbits(rng.randint(1, 63))
                    routes.append(long.long_route(vrf, upper, near, rng.randint(65, 127)))
        upper = self.fresh_uppers(1, 0)[0]
        routes += [long.long_route(0, upper, 4 * number, rng.choice((126, 127))) for number in range(40)]
        return sorted(set(routes), key=lambda route: rng.random())


@pyuvm.test()
class StashErrorTest(LongTest):
    """Anchors held in the stash keep answering while double-bit errors break every other anchor and
    extension table, and the stash reads clean by audit"""

    seed_offset = 390
    window = 8

    async def steps(self):
        rng = self.rng
        runner = self.runner
        registers = self.env.registers
        placement = self.model.anchors
        buckets = self.build.anchor_buckets
        homes = (rng.randrange(buckets), rng.randrange(buckets))

        # Give sixteen /64s the same homes, so that eight go to the stash, and make four of those tries
        crowded = self.fresh_uppers(16, 0, homes)
        firsts = [long.long_route(0, upper, 0, 127) for upper in crowded]
        await self.insert_hosts(firsts)
        stashed = [entry.upper for entry in placement.stash if entry is not None]
        if len(stashed) != anchor_table.STASH_ENTRIES:
            runner.fail("sixteen /64s with the same two homes", "eight anchors in the stash", f"{len(stashed)}")
            return
        seconds = [long.long_route(0, upper, 4, 126) for upper in stashed[:4]]
        await self.insert_hosts(seconds)

        # Give each extension bank a victim trie whose node in that bank is broken later
        victim_vrf = 1 % self.build.vrf_count
        victims = []
        while len(victims) < len(model.EXTENSION_STAGES):
            upper = self.fresh_uppers(1, victim_vrf)[0]
            shared = any(home == crowded for home, crowded in zip(placement.homes(victim_vrf, upper), homes))
            if upper not in victims and not shared:
                victims.append(upper)
        pairs = [long.long_route(victim_vrf, upper, low, 127) for upper in victims for low in (0, 2)]
        await self.insert_hosts(pairs)
        await long.audit_anchors(self, "with eight anchors in the stash", (TABLE_STASH,))

        # Find each victim's node in its bank, and pick way buckets away from the crowded homes
        targets = []
        for stage, upper in zip(model.EXTENSION_STAGES, victims):
            key = upper << 64
            nodes = {node[0]: node for node in await self.walker.path(victim_vrf, key)}
            if stage not in nodes:
                text = f"extension path of vrf {victim_vrf} /64 {upper:#x}"
                runner.fail(text, f"a node in bank {stage}", f"{sorted(nodes)}")
                return
            _, table, address, word = nodes[stage]
            targets.append((table, address, 0, long.extension_word(victim_vrf, key, stage), word))
        held = {}
        for way, avoid in enumerate(homes):
            bucket = max(
                (bucket for bucket in range(buckets) if bucket != avoid),
                key=lambda index: sum(entry is not None for entry in placement.ways[way][index]),
            )
            entries, _ = await long.read_bucket(runner, way, bucket)
            lane = rng.randrange(len(anchor_table.BUCKET_LANES))
            held[way] = (bucket, lane, [entry.key for entry in entries if entry.valid])
            targets.append((TABLE_WAYS[way], bucket, lane, model.word_anchor(way, bucket), None))

        # Break every target under lookups on the stashed /64s, the victims and the held buckets
        await error_counts_clear(registers)
        watched = firsts + seconds + pairs
        self.traffic.heat(watched)
        await self.cycles(300)
        for table, address, lane, word, _ in targets:
            await runner.inject(table, address, lane, 2, word)
        await self.host_lookups(watched, each=3)
        entries = await host.error_log(registers)
        logged = sorted({entry[0] for entry in entries})
        self.logger.info(f"stash errors: {len(targets)} words broken, tables logged {logged}")
        if TABLE_STASH in logged:
            text = "double-bit errors in every anchor and extension table but the stash"
            runner.fail(text, "no stash entry in the log", f"{logged}")
        await long.audit_anchors(self, "with every other anchor and extension table broken", (TABLE_STASH,))

        # Repair the extension nodes with their words, and the way buckets, which drops their anchors
        for table, address, lane, word, data in targets[: len(model.EXTENSION_STAGES)]:
            await runner.run(host.audit(model.OP_AUDIT_WRITE, table, address, lane, data, repairs=word))
        removed = []
        for way, (bucket, lane, keys) in held.items():
            change = self.model.clear_anchors(way, bucket, keys)
            word = model.word_anchor(way, bucket)
            repair = host.audit(model.OP_AUDIT_REPAIR, TABLE_WAYS[way], bucket, lane, 0, repairs=word, changes=change)
            removed += [route for route in watched if (route[0], long.upper_of(route)) in keys]
            await runner.run(repair)
        self.logger.info(f"stash errors: repaired, {len(removed)} long prefixes to add again")
        await self.insert_hosts(removed)
        await self.host_lookups(watched, each=2)
        await long.audit_anchors(self, "after the repairs")


@pyuvm.test()
class AnchorWordErrorTest(LongTest):
    """A double-bit error in an anchor bucket under lookups: trap results, the logged address, refused
    commands, a repair that invalidates the bucket, and the re-added prefixes answering"""

    seed_offset = 400
    window = 8

    async def steps(self):
        rng = self.rng
        runner = self.runner
        registers = self.env.registers
        placement = self.model.anchors
        buckets = self.build.anchor_buckets
        bucket = rng.randrange(buckets)
        table = TABLE_WAYS[0]
        word = model.word_anchor(0, bucket)

        # Fill the bucket with two inline and two trie anchors, and put two more /64s that read it elsewhere
        uppers = self.fresh_uppers(6, 0, (bucket, None))
        routes = [long.long_route(0, upper, rng.getrandbits(64), 127) for upper in uppers]
        extra = ((0, 126), (1 << 40, 96))
        routes += [long.long_route(0, upper, low, length) for upper in uppers[2:4] for low, length in extra]
        walks = [(0, IPV6, upper << 64, 64) for upper in uppers[::2]]
        await self.insert_hosts(routes + walks)
        clear = [upper for upper in self.fresh_uppers(12, 0) if placement.homes(0, upper)[0] != bucket]
        others = [long.long_route(0, upper, 0, 127) for upper in clear[:6]]
        await self.insert_hosts(others)
        entries, _ = await long.read_bucket(runner, 0, bucket)
        held = [entry.key for entry in entries if entry.valid]
        expected = [entry.key for entry in placement.ways[0][bucket] if entry is not None]
        self.logger.info(
            f"anchor error: bucket {bucket} holds {len(held)} anchors, "
            f"{sum(1 for entry in entries if entry.valid and entry.form)} in trie form"
        )
        if sorted(held) != sorted(expected):
            runner.fail(f"audit read of anchor way 0 bucket {bucket}", f"anchors {expected}", f"{held}")

        # Break a lane that straddles two entries under lookups
        await error_counts_clear(registers)
        await registers.write("IRQ_STATUS", 0xFFFFFFFF)
        self.traffic.heat(routes + walks + others)
        await self.cycles(300)
        await runner.inject(table, bucket, BROKEN_LANE, 2, word)
        await self.host_lookups(routes + walks + others, each=3)
        await self.check_lookup_log(table, bucket)

        # Refuse commands that read the bucket, and commit others
        blocked = [
            insert(*long.long_route(0, uppers[0], 1 << 63, 65), 11),
            delete(*routes[1]),
            replace(*routes[2], 12),
            insert(*long.long_route(0, self.fresh_uppers(1, 0, (bucket, None))[0], 0, 127), 13),
        ]
        allowed = [replace(*others[0], 14), insert(*long.long_route(0, long.upper_of(others[1]), 8, 125), 15)]
        tickets = await runner.run_all(blocked + allowed, strict=True)
        statuses = [commands.status_name(ticket.status) for ticket in tickets]
        self.logger.info(f"anchor error: commands with the bucket broken answered {statuses}")
        if any(ticket.status != STATUS_ECC_ERROR for ticket in tickets[: len(blocked)]):
            runner.fail("long prefix commands whose home bucket is uncorrectable", "ECC_ERROR for each", f"{statuses}")

        # Read the broken lane, repair it, and find every entry of the bucket invalid
        read = host.audit(model.OP_AUDIT_READ, table, bucket, BROKEN_LANE)
        await runner.run(read)
        if read.completion is None or read.completion.ecc != host.ECC_UNCORRECTABLE:
            runner.fail(host.audit_text(read), "ecc 2 (uncorrectable)", f"{read.completion}")
        data = read.completion.data if read.completion is not None else 0
        change = self.model.clear_anchors(0, bucket, held)
        repair = host.audit(model.OP_AUDIT_REPAIR, table, bucket, BROKEN_LANE, data, repairs=word, changes=change)
        again = host.audit(model.OP_AUDIT_REPAIR, table, bucket, BROKEN_LANE, data, expect=(model.STATUS_NOT_REPAIRED,))
        await runner.run_all([repair, again])
        entries, eccs = await long.read_bucket(runner, 0, bucket)
        if any(entry.valid for entry in entries) or any(ecc != host.ECC_CLEAN for ecc in eccs):
            runner.fail(
                f"audit reads of anchor way 0 bucket {bucket} after the repair",
                "every valid bit clear and every lane clean",
                f"valid bits {[entry.valid for entry in entries]}, ecc {eccs}",
            )
        await self.host_lookups(routes + walks, each=3)

        # Add the prefixes of the invalidated anchors again
        again_routes = [route for route in routes if (0, long.upper_of(route)) in held]
        await self.insert_hosts(again_routes)
        await self.host_lookups(routes + walks + others, each=3)
        await long.audit_anchors(self, "after the repair and the re-added prefixes")
        self.logger.info(f"anchor error: {len(again_routes)} prefixes added again, words lost {dict(self.model.lost)}")


@pyuvm.test()
class LongLatencyTest(LongTest):
    """Equal latency, at most 64 cycles, for IPv4, /64, /65, /96, /127 and /128 keys"""

    seed_offset = 410
    ready = 1

    def build_phase(self):
        super().build_phase()
        self.pairs = ResultPairs("pairs", self)

    def connect_phase(self):
        super().connect_phase()
        self.pairs.attach(self.env.monitor)

    async def steps(self):
        rng = self.rng
        upper = self.fresh_uppers(1, 0)[0]
        low = rng.getrandbits(64)
        routes = [
            (0, IPV4, stimulus.ANCHORS[IPV4][0], 24),
            (0, IPV6, upper << 64, 64),
            long.long_route(0, upper, low, 65),
            long.long_route(0, upper, low, 96),
            long.long_route(0, upper, low, 127),
            host.host_route(0, upper << 64 | low),
        ]
        await self.runner.run_all([insert(*route, 1 + number) for number, route in enumerate(routes)], strict=True)
        probes = [routes[0], host.host_route(0, upper << 64 | low ^ 1 << 63)]
        probes += [host.host_route(0, upper << 64 | low ^ 1 << flip) for flip in (62, 31, 0)] + [routes[-1]]
        self.pairs.waiting = []
        self.traffic.heat(probes)
        await self.cycles(3000)
        self.pairs.recording = False

        # Group the measured latencies by the length of the route each key took
        latencies = {}
        tables = self.model.tables()
        for request, result in self.pairs.waiting:
            lookup = request.request
            key = lookup.route_key()
            if lookup.family == IPV6 and (lookup.vrf, key) in tables.hosts:
                length = model.HOST_LENGTH
            else:
                match = None
                if lookup.vrf < self.build.vrf_count:
                    match = tables.longest_match(lookup.vrf, lookup.family, key)
                length = None if match is None else match[0]
            kind = ("IPv4" if lookup.family == IPV4 else "IPv6", length)
            latencies.setdefault(kind, set()).add(result.first_valid - request.cycle)
        register = await self.env.registers.read("BUILD_LATENCY")
        measured = sorted(latencies.items(), key=str)
        text = ", ".join(f"{family} /{length}: {sorted(values)}" for (family, length), values in measured)
        self.logger.info(f"latency: BUILD_LATENCY {register}, measured {text}")
        wanted = [("IPv4", 24), ("IPv6", 64), ("IPv6", 65), ("IPv6", 96), ("IPv6", 127), ("IPv6", model.HOST_LENGTH)]
        seen = set().union(*(latencies.get(kind, set()) for kind in wanted))
        missing = [kind for kind in wanted if kind not in latencies]
        if missing or len(seen) != 1 or seen != {register} or register > LATENCY_BUDGET:
            self.runner.fail(
                "lookups of IPv4, /64, /65, /96, /127 and /128 keys with the output ready",
                f"one latency for every kind, equal to BUILD_LATENCY and at most {LATENCY_BUDGET}",
                f"{text}, missing {missing}, BUILD_LATENCY {register}",
            )


@pyuvm.test()
class NoExtensionTest(LongTest):
    """A build with extension depth 0 refuses every long prefix and every anchor and extension table, at latency 41"""

    seed_offset = 420
    window = 8

    async def steps(self):
        rng = self.rng
        runner = self.runner
        registers = self.env.registers
        upper = long.LONG_BASE ^ rng.getrandbits(24)
        cover = (0, IPV6, upper << 64, 64)
        await runner.run(insert(*cover, 2), strict=True)

        # Every opcode and a spread of lengths
        checks = []
        for length in (65, 66, 80, 96, 112, 124, 126, 127):
            route = long.long_route(0, upper, rng.getrandbits(64), length)
            checks += [insert(*route, 3), replace(*route, 4), delete(*route)]
        tickets = await runner.run_all(checks, strict=True)
        self.logger.info(f"no extension: {len(tickets)} long commands answered {runner.status_summary()}")

        # Audits and injections of the anchor and extension tables that the build does not contain
        bad = (model.STATUS_BAD_COMMAND,)
        audits = [host.audit(model.OP_AUDIT_READ, table, 0, expect=bad) for table in (44, 45, 46, 47, 54, 61)]
        audits.append(host.audit(model.OP_AUDIT_WRITE, 44, 0, 0, 0, expect=bad))
        audits.append(host.audit(model.OP_AUDIT_REPAIR, 47, 0, 0, 0, expect=bad))
        await runner.run_all(audits)
        for table in (44, 45, 47, 61):
            await registers.write("ECC_INJECT_ADDR", 0)
            value = host.INJECT_GO | 2 << host.INJECT_BITS_SHIFT | table << host.INJECT_TARGET_SHIFT
            await registers.write("ECC_INJECT", value)
            state = await registers.read("ECC_INJECT")
            if state & (host.INJECT_GO | host.INJECT_SKIPPED):
                text = f"ECC_INJECT into table {table}, absent from the build"
                runner.fail(text, "nothing started, GO 0 and SKIPPED 0", f"{state:#x}")
        probes = [cover] + [long.long_route(0, upper, rng.getrandbits(64), 127) for _ in range(4)]
        await self.host_lookups(probes, each=4)
        latency = self.scoreboard.figures.idle_latency.get(IPV6)
        self.logger.info(f"no extension: IPv6 latency with the output idle {latency}")
        if latency != (model.BASE_LATENCY,) * 2:
            runner.fail("IPv6 lookups with the output idle", f"latency {model.BASE_LATENCY}", f"{latency}")


SMALL_TESTS = ["LongPrecedenceTest", "LongReexposureTest", "LongFormTest", "LongLatencyTest"]


def run(testcase, name, build="small", defines=None):
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top",
        "test_top_long",
        build="small" if defines else build,
        defines=defines,
        seed=SEED,
        name=f"top_long/{name}",
        testcase=testcase,
    )


def test_top_long_small():
    run(SMALL_TESTS, "top_long_small")


def test_top_long_hundreds_small():
    run(["LongHundredsTest"], "top_long_hundreds_small")


def test_top_long_anchor_full_small():
    run(["AnchorFullTest"], "top_long_anchor_full_small")


def test_top_long_moves_small():
    run(["AnchorMoveTest"], "top_long_moves_small")


def test_top_long_delete_all_small():
    run(["LongDeleteAllTest"], "top_long_delete_all_small")


def test_top_long_errors_small():
    run(["StashErrorTest", "AnchorWordErrorTest"], "top_long_errors_small")


@pytest.mark.scale16
def test_top_long_churn_scale16():
    run(["LongChurnTest"], "top_long_churn_scale16", build="scale16")


def test_top_long_ext0_small():
    defines = build_variants.register("small_ext0")
    run(["NoExtensionTest"], "top_long_ext0_small", build="small_ext0", defines=defines)


def setup_model(name="small"):
    reference = long.LongRouteModel(model.BUILDS[name])
    for command in stimulus.setup_commands():
        assert reference.execute(command) == STATUS_OK, commands.describe(command)
    return reference


def decide_all(reference, command_list, status=STATUS_OK):
    return [reference.decide(command, status, strict=True) for command in command_list]


def test_anchor_words_on_model():
    """Anchor hash input, entry fields and lanes against the package layout"""
    print("anchor words: hash input, entry layout and lanes")
    upper = 0x20010DB8_0000ABCD
    data = (3 << 64 | upper).to_bytes(10, "big")
    assert data[:2] == b"\x00\x03" and data[2:] == upper.to_bytes(8, "big")
    for way, crc in ((0, model.crc32), (1, model.crc32c)):
        assert model.anchor_bucket(way, 3, upper, 512) == crc(data) & 511
    assert anchor_table.BUCKET_LANES == (109, 109, 109, 109, 108, 108)
    assert anchor_table.STASH_LANES == (82, 81)

    # An inline entry holds length, address bits 63:1 and the route
    tables = model.Tables()
    route = long.long_route(3, upper, 0x1234_5678_9ABC_DEF0, 126)
    tables = tables.with_route(*route, (model.KIND_GROUP, 7))
    value, care = anchor_table.entry_word(tables, 3, upper, 66)
    assert care == model.mask(anchor_table.ENTRY_BITS)
    assert value >> 162 == 1 and value >> 161 & 1 == 0 and value >> 151 & 0x3FF == 3
    assert value >> 87 & model.mask(64) == upper
    assert value >> 80 & 0x7F == 126 and value >> 17 & model.mask(63) == 0x1234_5678_9ABC_DEF0 >> 1
    assert value & 0x1FFFF == 1 << 16 | 7

    # A trie entry holds the first node's bitmaps, and its pointers are not known
    tables = tables.with_route(*long.long_route(3, upper, 0x8000_0000_0000_0000, 65), (0, 1))
    tables = tables.with_route(*long.long_route(3, upper, 0xA000_0000_0000_0000, 68), (0, 2))
    value, care = anchor_table.entry_word(tables, 3, upper, 66)
    internal, external = anchor_table.first_node(tables.long_prefixes(3, upper))
    assert internal == 1 << 2 and external == 1 << 0x1 | 1 << 0xA
    assert value >> 161 & 1 == 1 and value & model.mask(31) == internal | external << 15
    assert care & model.mask(66) == model.mask(31) and care >> 66 & model.mask(21) == model.mask(21)

    # Split a bucket word into lanes and decode it again
    table = anchor_table.AnchorTable(16)
    table.ways[0][5][2] = anchor_table.AnchorEntry(3, upper)
    word, _ = table.bucket_word(0, 5, tables, 66)
    lanes = [table.lane(TABLE_WAYS[0], 5, lane, tables, 66)[0] for lane in range(6)]
    entries = anchor_table.bucket_entries(lanes)
    assert anchor_table.join_lanes(lanes, anchor_table.BUCKET_LANES) == word
    assert [entry.valid for entry in entries] == [0, 0, 1, 0] and entries[2].key == (3, upper)


def test_long_model_on_model():
    """Precedence, statuses, anchor placement, trap reads and invalidation of the long-prefix model"""
    build_variants.register("small_ext0")
    assert model.BUILDS["small"].lookup_latency == 44 and model.BUILDS["small_ext0"].lookup_latency == 41
    rng = random.Random(SEED)

    # Check the statuses with and without the extension
    route = long.long_route(0, long.LONG_BASE, rng.getrandbits(64), 96)
    for name, status in (("small", STATUS_OK), ("small_ext0", model.STATUS_UNSUPPORTED_LENGTH)):
        reference = setup_model(name)
        assert decide_all(reference, [insert(*route, 1), replace(*route, 2), delete(*route)]) == [status] * 3, name

    # A host route beats a long prefix, which beats the walk, at every step of one order
    reference = setup_model()
    upper = long.LONG_BASE
    key = upper << 64 | rng.getrandbits(64)
    routes = {
        "host": host.host_route(0, key),
        "long": long.long_route(0, upper, key, 127),
        "short": long.long_route(0, upper, key, 65),
        "walk": (0, IPV6, upper << 64, 64),
    }
    hops = {"walk": 2, "short": 3, "long": 4, "host": 5}
    for kind in ("walk", "short", "long", "host"):
        assert decide_all(reference, [insert(*routes[kind], hops[kind])]) == [STATUS_OK]
        result = reference.lookup(model.Request(vrf=0, family=IPV6, dst_addr=key))
        assert result.next_hop == hops[kind] and result.host_hit == (kind == "host"), kind
    assert reference.form(0, upper) == "trie"
    assert reference.lookup(model.Request(vrf=0, family=IPV6, dst_addr=key ^ 1 << 63)).next_hop == hops["walk"]
    assert reference.lookup(model.Request(vrf=0, family=IPV6, dst_addr=key ^ 1 << 20)).next_hop == hops["short"]

    # Sixteen /64s with one pair of homes fill both buckets and the stash, and the next is refused
    reference = setup_model()
    uppers = long.uppers_with_homes(rng, 0, 16, 3, 9, count=17)
    statuses = decide_all(reference, [insert(*long.long_route(0, upper, 0, 127), 1) for upper in uppers])
    assert statuses == [STATUS_OK] * 16 + [STATUS_TABLE_FULL]
    assert reference.anchors.stash_count() == 8
    assert decide_all(reference, [insert(*long.long_route(0, uppers[3], 8, 126), 1)]) == [STATUS_OK]

    # A broken anchor bucket traps every IPv6 lookup hashing there and refuses commands that read it
    bucket = reference.anchors.homes(0, uppers[0])[0]
    reference.publish(reference.tables().with_broken(model.word_anchor(0, bucket)))
    trapped = reference.lookup(model.Request(vrf=0, family=IPV6, dst_addr=uppers[5] << 64 | 77))
    assert trapped.reason == model.REASON_ECC
    other = long.uppers_with_homes(rng, 0, 16, 4, None)[0]
    assert reference.lookup(model.Request(vrf=0, family=IPV6, dst_addr=other << 64)).reason != model.REASON_ECC
    assert reference.lookup(model.Request(vrf=0, family=IPV4, dst_addr=uppers[5] & 0xFFFFFFFF)).reason != model.REASON_ECC
    blocked = delete(*long.long_route(0, uppers[1], 0, 127))
    assert decide_all(reference, [blocked], STATUS_ECC_ERROR) == [STATUS_ECC_ERROR]

    # Clearing the bucket removes its /64s' prefixes and counts the trie's blocks as lost
    held = [entry.key for entry in reference.anchors.ways[0][bucket] if entry is not None]
    repaired = reference.tables().with_broken(model.word_anchor(0, bucket), False)
    tables = reference.clear_anchors(0, bucket)(repaired)
    reference.publish(tables)
    assert all(not tables.long_prefixes(*key) for key in held)
    assert all(reference.anchors.find(*key) is None for key in held)
    assert reference.lost[trie_shape.RESULTS] == 2 and reference.lost[trie_shape.EXTENSION_BASE] == 1

    # An inline anchor holds its route, a trie match reads the result table
    reference = setup_model()
    inline = long.long_route(0, upper, 0, 100)
    pair = [long.long_route(1, upper, 0, 100), long.long_route(1, upper, 1 << 40, 90)]
    decide_all(reference, [insert(*inline, 1)] + [insert(*route, 2) for route in pair])
    for vrf, route in ((0, inline), (1, pair[0])):
        word = model.word_result(vrf, IPV6, model.prefix_bits(route[2], IPV6, 100), 100)
        tables = reference.tables().with_broken(word)
        reference.publish(tables)
        result = reference.lookup(model.Request(vrf=vrf, family=IPV6, dst_addr=route[2]))
        assert (result.reason == model.REASON_ECC) == (vrf == 1), vrf
        reference.publish(tables.with_broken(word, False))
    print("long model: precedence, statuses, placement, traps and invalidation as specified")


def test_long_shape_on_model():
    """The extension arrays that the room check counts agree with the buddy replay of the fill"""
    rng = random.Random(SEED)
    geometry = trie.Geometry(2, (1 << 16,) * trie.STAGES, 1 << 18)
    fill = route_fill.TrieFill(geometry, 16, 1 << 16, 1024)
    shape = trie_shape.TrieShape()
    pool = stimulus.PrefixPool(rng, [0, 1])
    for _ in range(1500):
        vrf, family, prefix, length = pool.long_prefix()
        route = trie_shape.route_key(vrf, family, prefix, length)
        if route in shape.routes:
            continue

        # Check the blocks of each insert before placing it
        fill.marked = []
        upper = prefix >> 64
        if fill.long[(vrf, upper)]:
            changes = fill._long_changes(vrf, prefix, length)
            fill._undo()
            owners = [trie_shape.RESULTS if owner == route_fill.RESULTS else extension_of(owner) for _, _, owner in changes]
            expected = sorted(zip(owners, [trie_shape.size_class(count) for _, count, _ in changes]))
        else:
            expected = []
        assert sorted(shape.needs(route)) == expected, route
        assert fill.insert(vrf, family, prefix, length) is None
        shape.add(route)

    # Compare the arrays with the replay's blocks
    blocks = {allocator: Counter() for allocator in shape.arrays}
    for array, (_, count) in fill.blocks.items():
        kind, path = array
        allocator = trie_shape.RESULTS if kind == "results" else trie_shape.extension_allocator(len(path) - 1)
        blocks[allocator][trie_shape.size_class(count)] += 1
    assert {key: +value for key, value in shape.arrays.items()} == {key: +value for key, value in blocks.items()}
    print(f"long shape: {len(shape.routes)} long prefixes under {len(shape.long_sets)} /64s agree with the replay")


def extension_of(owner):
    """Allocator id of a replay allocator name"""
    return trie_shape.extension_allocator(int(owner.split()[-1]))


def test_long_churn_on_model():
    """Dry run of the long churn: every status, and the anchor placement holds exactly the /64s with long prefixes"""
    build = model.BUILDS["small"]
    reference = setup_model()
    traffic = stimulus.RouteTraffic(build, SEED)
    churn = long.LongChurn(random.Random(SEED + LongChurnTest.seed_offset), build, traffic, 40)
    statuses = Counter()
    peak = Counter()
    for number in range(LongChurnTest.churn_commands):
        command = churn()
        status = reference.decide(command, STATUS_OK, strict=True)
        if command.opcode in commands.ROUTE_OPS and command.fields["length"] in model.LONG_LENGTHS:
            statuses[(commands.OP_NAMES[command.opcode], commands.status_name(status))] += 1
        if number % 10 == 0:
            placed = {entry.key for entry in reference.anchors.entries()}
            assert placed == reference.anchored()
            forms = Counter(reference.form(*key) for key in placed)
            peak = Counter({form: max(peak[form], forms[form]) for form in ("inline", "trie")})
    print(f"long churn: long-prefix statuses {sorted(statuses.items())}, peak anchors {dict(peak)}")
    least = {("insert", "OK"): 50, ("replace", "OK"): 30, ("delete", "OK"): 50, ("delete", "NOT_FOUND"): 5}
    for name, count in least.items():
        assert statuses[name] >= count, name
    assert peak["inline"] >= 3 and peak["trie"] >= 3, peak


def test_long_fills_on_model():
    """The long-prefix sets of the small-build tests fit the small extension banks and anchor table"""
    rng = random.Random(SEED)
    build = model.BUILDS["small"]
    geometry = trie.BUILDS["small"]
    upper = long.LONG_BASE
    cases = {
        "hundreds": [long.long_route(0, upper, 2 * number, 127) for number in range(HUNDREDS)],
        "stash victims": [
            long.long_route(1, upper + number, low, 127)
            for number in range(len(model.EXTENSION_STAGES) + 4)
            for low in (0, 2)
        ],
    }
    for name, routes in cases.items():
        rng.shuffle(routes)
        fill = route_fill.TrieFill(geometry, build.host_buckets, build.ext_depth, build.anchor_buckets)
        mix = [(*route, 1, 0) for route in routes]
        inserted, refused = fill.replay(mix)
        used = {bank: fill.words_in_use(route_fill.extension_allocator(bank)) for bank in (2, 15, 16)}
        print(f"long fills: {name}: {inserted[IPV6]} in, refused {refused}, extension words in use {used}")
        assert refused is None


def test_anchor_chain_on_model():
    """The laid-out /64s whose last anchor needs eight moves, placed by the long-prefix model"""
    build = model.BUILDS["small"]
    rng = random.Random(SEED)
    uppers = host.longest_chain_keys(rng, 1, anchor_table.AnchorTable(build.anchor_buckets), long.uppers_with_homes)
    assert uppers is not None
    reference = setup_model()
    routes = [long.long_route(1, upper, 0, 127) for upper in uppers]
    assert decide_all(reference, [insert(*route, 1) for route in routes[:-1]]) == [STATUS_OK] * (len(routes) - 1)
    plan = reference.anchors.plan(1, uppers[-1])
    assert len(plan.chain) == host.cuckoo_chain.MOVES
    assert decide_all(reference, [insert(*routes[-1], 1)]) == [STATUS_OK]
    assert reference.anchors.moves[-1] == host.cuckoo_chain.MOVES
    print(f"anchor chain: {host.placement_text(plan)}")
