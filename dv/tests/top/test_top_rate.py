"""Top-level change rates on crowded tables"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pytest  # noqa: E402
import pyuvm  # noqa: E402

import acl_model  # noqa: E402
import acl_placement as placement  # noqa: E402
import acl_stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from acl_stimulus import PATTERN_PROTOCOL, field_mask, field_value, rule_delete  # noqa: E402
from apl_model import IPV4, IPV6, AclAction  # noqa: E402
from route_commands import delete, insert  # noqa: E402
from test_top_acl import RULE_CHANGE_BUDGET, AclTest  # noqa: E402
from test_top_routes import ROUTE_CHANGE_BUDGET, RouteRateTest, check_intake, fill_prefix  # noqa: E402

SEED = 7321

# Dense IPv4 paths: every node on the path has all 15 internal prefixes and all 16 children, and
# the stage-6 node all 16 /32 routes, so that a change copies full child and result arrays
DENSE_PATHS = ((0, 0x0A5C3E97), (1, 0x0A5C3E97), (2, 0xC6336A15), (3, 0x6410F0C2))
LAST_STAGE = 6
NIBBLE = 4

# Rules on six protocols in the protocol group, whose home buckets this seed links so that a
# delete and an insert can be chosen to need a chain of 2 to 7 moves on the small build
RULE_SEED = 5006
RULE_PROTOCOLS = 6
RULE_MASK = PATTERN_PROTOCOL | field_mask("dst_addr", 32) | field_mask("family")


def check_serial(test, tickets, budget, logged, described):
    """Log the push to completion times of changes run one at a time, and fail one over budget"""
    count, mean, worst = test.runner.latency_figures(tickets)
    test.logger.info(
        f"targets: {count} {logged} one at a time, push to completion mean {mean:.0f} max {worst} cycles"
    )
    if worst > budget:
        test.runner.fail(
            f"{count} {described} one at a time at 83% offered load",
            f"every change completed within {budget} cycles of its push",
            f"{worst} cycles",
        )


def top_aligned(bits, length):
    return bits << (32 - length) if length else 0


def dense_path(vrf, address):
    """Every prefix of one dense path, and the prefixes whose change copies a full array"""
    routes = set()
    heavy = set()
    for stage in range(1, LAST_STAGE + 1):
        node_length = NIBBLE * stage + 4
        node = address >> (32 - node_length)
        path_child = address >> (32 - node_length - NIBBLE) & 0xF if stage < LAST_STAGE else None

        # Add the node's internal prefixes, relative lengths 0 to 3 on its nibble
        for relative in range(NIBBLE):
            for low in range(1 << relative):
                length = node_length + relative
                route = (vrf, IPV4, top_aligned(node << relative | low, length), length)
                routes.add(route)
                if relative:
                    heavy.add(route)

        # Add all 16 children, or all 16 /32 routes at the last stage
        for child in range(16):
            length = node_length + NIBBLE
            route = (vrf, IPV4, top_aligned(node << NIBBLE | child, length), length)
            routes.add(route)
            if child != path_child:
                heavy.add(route)
    return routes, heavy


@pyuvm.test()
class DenseRouteRateTest(RouteRateTest):
    """IPv4 route changes that copy full child and result arrays, at 83% offered load with the output ready"""

    seed_offset = 90
    watchdog_cycles = 1500000
    serial_changes = 30
    sustained_changes = 200

    async def scenario(self):
        figures = self.scoreboard.figures
        dense = set()
        heavy = set()
        for vrf, address in DENSE_PATHS:
            routes, changes = dense_path(vrf % self.build.vrf_count, address)
            dense |= routes
            heavy |= changes
        deep = (0, IPV6, fill_prefix(0x2A), 64)
        hops = stimulus.FORWARD_HOPS
        inserts = [insert(*route, hops[number % len(hops)]) for number, route in enumerate(sorted(dense))]
        start = self.cycle
        await self.runner.run_all(inserts + [insert(*deep, 16)], strict=True)
        counts = await self.fence_and_counts("with the dense paths in")
        self.logger.info(
            f"dense: {len(dense)} IPv4 routes on {len(DENSE_PATHS)} paths in by cycle {self.cycle} "
            f"({self.cycle - start} cycles), {len(heavy)} of them to change"
        )
        usage = commands.usage_lines(self.build, counts)
        for line in usage[:6] + usage[14:15]:
            self.logger.info(f"dense: {line}")

        self.prefixes = sorted(heavy)
        self.present = set(heavy)
        self.traffic.heat(self.prefixes + [deep])
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()

        # Time each change alone, then keep the queue fed
        serial = await self.dense_run(self.serial_changes, window=1)
        sustained = await self.dense_run(self.sustained_changes, window=16)
        low = figures.tready_low_while_ready - low_before

        check_serial(
            self, serial[0], ROUTE_CHANGE_BUDGET, "IPv4 changes of dense paths", "inserts and deletes on dense IPv4 paths"
        )
        count, mean, worst = self.runner.latency_figures(sustained[0])
        rate = ROUTE_CHANGE_BUDGET * count / sustained[1]
        self.logger.info(
            f"targets: {count} IPv4 changes of dense paths with up to 16 queued in {sustained[1]} cycles, "
            f"{rate:.2f} changes per {ROUTE_CHANGE_BUDGET} cycles, push to completion mean {mean:.0f} "
            f"max {worst} cycles"
        )
        if rate < 1:
            self.runner.fail(
                f"{count} inserts and deletes on dense IPv4 paths at 83% offered load",
                f"at least one change per {ROUTE_CHANGE_BUDGET} cycles",
                f"{rate:.2f} changes per {ROUTE_CHANGE_BUDGET} cycles",
            )
        check_intake(self, mark, low, "dense route changes")

    async def dense_run(self, count, window):
        """Inserts and deletes in turn on random targets; returns the tickets and the cycles taken"""
        rng = self.rng
        self.runner.window = window
        start = self.cycle
        tickets = []
        for number in range(count):
            absent = [target for target in self.prefixes if target not in self.present]
            if number % 2 == 0 or not absent:
                target = rng.choice(sorted(self.present))
                self.present.discard(target)
                command = delete(*target)
            else:
                target = rng.choice(absent)
                self.present.add(target)
                command = insert(*target, rng.choice(stimulus.FORWARD_HOPS))
            tickets.append(self.runner.submit(command, strict=True))
        await self.runner.settle()
        self.runner.window = self.window
        return tickets, self.cycle - start


def chain_rule(rng, rule_id, protocol):
    value = field_value("dst_addr", 0x0A000000 | rng.getrandbits(20)) | field_value("protocol", protocol)
    return placement.Slot(rule_id, rng.randrange(8), value & RULE_MASK, RULE_MASK)


def without(work, rule_id):
    """Copy of a placement with one rule removed"""
    trial = placement.Placement(work.patterns, work.buckets, len(work.overflow), work.slots, work.overflow)
    for location in trial.locate(rule_id):
        trial.write(location, None)
    return trial


@pyuvm.test()
class AclChainRateTest(AclTest):
    """Rule changes whose inserts need cuckoo chains, at 83% offered load with route changes running"""

    seed_offset = 100
    patterns = (PATTERN_PROTOCOL,)
    ready = 1
    window = 8
    serial_pairs = 10
    sustained_pairs = 50

    async def scenario(self):
        figures = self.scoreboard.figures
        self.rule_rng = random.Random(RULE_SEED)
        self.protocols = self.rule_rng.sample(range(256), RULE_PROTOCOLS)
        self.work = acl_model.working_copy(self.model.tables(), self.build)
        self.moves = []
        self.churn = stimulus.Churn(self.rng, self.build, self.route_traffic, 16)

        # Fill the group up to the first rule that would go to the overflow array
        self.present = {}
        inserts = []
        while True:
            item = chain_rule(self.rule_rng, len(self.present), self.rule_rng.choice(self.protocols))
            writes = self.work.place(item)
            if writes is None or writes[-1][0][0] == "overflow":
                break
            self.work.apply(writes)
            self.present[item.rule_id] = item
            inserts.append(self.command_for(item))
        await self.insert_rules(inserts)
        self.free_ids = [rule_id for rule_id in range(self.build.acl_rules) if rule_id not in self.present]
        self.traffic.hot = sorted(self.present)
        self.logger.info(f"chains: {len(inserts)} rules fill the protocol group by cycle {self.cycle}")
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()

        # Time each change alone, then keep the queue fed
        serial = await self.pair_run(self.serial_pairs, window=1)
        sustained = await self.pair_run(self.sustained_pairs, window=self.window)
        low = figures.tready_low_while_ready - low_before

        check_serial(
            self, serial[0], RULE_CHANGE_BUDGET, "rule changes with cuckoo chains", "rule deletes and chained inserts"
        )
        tickets, cycles = sustained
        done = sum(1 for ticket in tickets if ticket.status == model.STATUS_OK)
        _, mean, worst = self.runner.latency_figures(tickets)
        rate = RULE_CHANGE_BUDGET * done / cycles
        self.logger.info(
            f"targets: {done} rule changes with cuckoo chains and up to {self.window} queued in {cycles} cycles, "
            f"{rate:.1f} per {RULE_CHANGE_BUDGET} cycles, push to completion mean {mean:.0f} max {worst} cycles"
        )
        if rate < 1:
            self.runner.fail(
                f"{len(tickets)} rule deletes and chained inserts at 83% offered load",
                f"at least one change per {RULE_CHANGE_BUDGET} cycles",
                f"{rate:.2f} per {RULE_CHANGE_BUDGET} cycles",
            )

        # Check the chains the inserts needed, and every rule's location by audit
        lengths = sorted(set(self.moves))
        self.logger.info(
            f"chains: {len(self.moves)} inserts, moves per insert "
            + ", ".join(f"{moves}: {self.moves.count(moves)}" for moves in lengths)
        )
        if sum(1 for moves in self.moves if moves >= 2) < len(self.moves) // 2:
            raise AssertionError(f"stimulus: too few inserts with chains of two or more moves ({self.moves})")
        await self.read_locations(sorted(self.present))
        check_intake(self, mark, low, "rule changes with cuckoo chains")

    def command_for(self, item):
        """Insert of a rule that redirects to its own next hop and counter, with lookups aimed at it"""
        self.rules.flows[item.rule_id] = acl_stimulus.slot_request(self.rng, item)
        if item.rule_id not in self.traffic.live:
            self.traffic.live.append(item.rule_id)
        hops = stimulus.FORWARD_HOPS
        action = AclAction(
            action=model.ACL_REDIRECT, redirect=hops[item.rule_id % len(hops)], counter=item.rule_id, counter_valid=1
        )
        return acl_stimulus.slot_rule_command(item, action)

    def next_pair(self):
        """A delete and an insert chosen so that the insert needs the longest chain on offer, two
        moves or more where there is one"""
        rule_id = self.free_ids[0]
        options = []
        for victim in sorted(self.present):
            trial = without(self.work, victim)
            for protocol in self.protocols:
                item = chain_rule(self.rule_rng, rule_id, protocol)
                writes = trial.place(item)
                if writes and writes[-1][0][0] != "overflow" and len(writes) > 1:
                    options.append((len(writes) - 1, victim, item))
        if not options:
            raise AssertionError("stimulus: no delete and insert pair needs a cuckoo chain")
        top = max(moves for moves, _, _ in options)
        moves, victim, item = self.rule_rng.choice([option for option in options if option[0] >= min(top, 2)])

        # Apply both to the working copy, which then holds what the model will after them
        self.work = without(self.work, victim)
        writes = self.work.place(item)
        self.work.apply(writes)
        del self.present[victim]
        self.present[rule_id] = item
        self.free_ids.pop(0)
        self.free_ids.append(victim)
        self.moves.append(moves)
        return rule_delete(victim), self.command_for(item)

    async def pair_run(self, pairs, window):
        """Delete and chained insert pairs with a route change every third pair; returns the rule
        tickets and the cycles taken"""
        self.runner.window = window
        start = self.cycle
        tickets = []
        for number in range(pairs):
            for command in self.next_pair():
                tickets.append(self.runner.submit(command, strict=True))
            if number % 3 == 0:
                self.runner.submit(self.churn(), strict=False)
        await self.runner.settle()
        self.runner.window = self.window
        return tickets, self.cycle - start


def run(build, testcase, name):
    os.environ["APL_BUILD"] = build
    apl_sim.run("apl_top", "test_top_rate", build=build, seed=SEED, name=f"top_rate/{name}", testcase=testcase)


@pytest.mark.scale16
def test_top_rate_dense_scale16():
    run("scale16", ["DenseRouteRateTest"], "top_rate_dense_scale16")


def test_top_rate_acl_chains_small():
    run("small", ["AclChainRateTest"], "top_rate_acl_chains_small")
