"""Top-level mixed command rate test"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pytest  # noqa: E402
import pyuvm  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from pyuvm import uvm_subscriber  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus  # noqa: E402
from acl_stimulus import rule_delete  # noqa: E402
from apl_model import IPV4, KIND_GROUP, KIND_NEXT_HOP  # noqa: E402
from route_commands import delete, insert, replace  # noqa: E402
from test_top_acl import NETWORK_ROUTES, AclTest  # noqa: E402
from test_top_routes import check_offered  # noqa: E402

SEED = 6203
ROUTE_CHANGE_BUDGET = 1800
RULE_CHANGE_BUDGET = 18000

# Members of the 256-bucket groups come from next hops 9 to 24, which the 64-bucket groups of the
# setup never hold, so an ECMP result with such a next hop came from a 256-bucket group.
WIDE_GROUPS = {4: (9, 10, 11, 12), 5: (17, 18, 19)}
WIDE_MEMBERS = range(9, 25)
MEMBER_OPERATIONS = ("add", "swap", "remove")

# Command mix of one block
ROUTE_CHANGES_PER_BLOCK = 20
ROUTE_CHANGES_PER_RULE_CHANGE = 4
GROUP_ROUTE_SHARE = 0.4

ROUTE_PREFIXES = 24
RULE_IDS = 64
RULES_LIVE = 32
DRAIN_LIMIT = 4000


def longest_wait(start, tickets):
    """Most cycles from the start, or from one completion, to the next completion"""
    marks = [start] + sorted(ticket.counted for ticket in tickets)
    return max(later - earlier for earlier, later in zip(marks, marks[1:]))


class WideGroupHits(uvm_subscriber):
    """Counts the results that a 256-bucket group decided"""

    def build_phase(self):
        self.count = 0
        self.members = set()

    def write(self, seen):
        result = seen.result
        if result.ecmp and result.next_hop in WIDE_MEMBERS:
            self.count += 1
            self.members.add(result.next_hop)


class MixedTraffic:
    """Half the lookups aimed at rules, the other half at routes"""

    def __init__(self, rules, routes, seed):
        self.rules = rules
        self.routes = routes
        self.rng = random.Random(seed)

    def __call__(self):
        return self.rules() if self.rng.random() < 0.5 else self.routes()


@pyuvm.test()
class MixedRateTest(AclTest):
    """Route, rule and ECMP member changes in one command queue at 83% offered load"""

    seed_offset = 80
    window = 16
    blocks = 8
    watchdog_cycles = 600000

    def build_phase(self):
        super().build_phase()
        self.wide_hits = WideGroupHits("wide_hits", self)
        self.member_count = 0
        self.summary = []

    def connect_phase(self):
        super().connect_phase()
        self.env.monitor.result_port.connect(self.wide_hits.analysis_export)

    def start_traffic(self, generator):
        mixed = MixedTraffic(generator, self.route_traffic, self.seed + self.seed_offset + 3)
        return super().start_traffic(mixed)

    async def scenario(self):
        rng = self.rng

        # Create the 256-bucket groups
        creates = [commands.group_create(group, members, wide=1) for group, members in WIDE_GROUPS.items()]
        await self.runner.run_all(creates, strict=True)
        self.members = {group: list(members) for group, members in WIDE_GROUPS.items()}

        # Pick IPv4 prefixes around the setup routes and aim lookups at them
        taken = {route[:4] for route in NETWORK_ROUTES}
        pool = route_stimulus.PrefixPool(rng, list(range(4)), families=(IPV4,))
        prefixes = set()
        while len(prefixes) < ROUTE_PREFIXES:
            target = pool.prefix()
            if target[3] >= 8 and target not in taken:
                prefixes.add(target)
        self.prefixes = sorted(prefixes)
        self.routes_present = set()
        self.rules_present = set()
        self.route_traffic.heat(self.prefixes)
        self.logger.info(
            f"mixed: groups {sorted(WIDE_GROUPS)} of 256 buckets and {len(self.prefixes)} prefixes ready "
            f"in cycle {self.cycle}"
        )

        # Run the mix with output backpressure, then with the output held ready
        await self.mixed_run("output backpressure", self.ready)
        await self.mixed_run("output ready", 1)

        # Report both runs and the lookups that the 256-bucket groups decided
        for line in self.summary:
            self.logger.info(f"targets: {line}")
        members = sorted(self.wide_hits.members)
        self.logger.info(f"mixed: {self.wide_hits.count} results from 256-bucket groups, members {members}")
        if not self.wide_hits.count:
            self.runner.fail("lookups aimed at routes to the 256-bucket groups", "some ECMP results", "none")

    async def mixed_run(self, name, ready):
        figures = self.scoreboard.figures
        self.consumer.set_ready(ready)
        if ready == 1:
            await self.drain_backlog()
        low_before = figures.tready_low_while_ready
        violations_before = figures.ready_rule_violations
        accepted_before = figures.accepted_cycles
        mark = self.scoreboard.load_mark()

        # Queue every block at once, so commands wait behind each member command
        start = self.cycle
        tickets = {"route": [], "rule": [], "member": []}
        for _ in range(self.blocks):
            for number in range(ROUTE_CHANGES_PER_BLOCK):
                tickets["route"].append(self.runner.submit(self.route_change(), strict=True))
                if number % ROUTE_CHANGES_PER_RULE_CHANGE == ROUTE_CHANGES_PER_RULE_CHANGE - 1:
                    tickets["rule"].append(self.runner.submit(self.rule_change(), strict=True))
            tickets["member"].append(self.runner.submit(self.member_change(), strict=True))

        # Report each block as its member command completes
        for number, member in enumerate(tickets["member"], 1):
            await member.done.wait()
            routes = sum(1 for ticket in tickets["route"] if ticket.counted is not None)
            rules = sum(1 for ticket in tickets["rule"] if ticket.counted is not None)
            self.logger.info(
                f"{name}: block {number} of {self.blocks} done in cycle {self.cycle}, "
                f"{commands.describe(member.command)} took {member.latency} cycles, {routes} route and "
                f"{rules} rule changes completed in {self.cycle - start} cycles"
            )
        await self.runner.settle()
        cycles = self.cycle - start

        # Work out the rates and latencies of this run
        routes = [ticket for ticket in tickets["route"] if ticket.status == model.STATUS_OK]
        rules = [ticket for ticket in tickets["rule"] if ticket.status == model.STATUS_OK]
        route_rate = ROUTE_CHANGE_BUDGET * len(routes) / cycles
        rule_rate = RULE_CHANGE_BUDGET * len(rules) / cycles
        latencies = {kind: self.runner.latency_figures(group) for kind, group in tickets.items()}
        low = figures.tready_low_while_ready - low_before
        violations = figures.ready_rule_violations - violations_before
        route_wait = longest_wait(start, routes) if routes else cycles
        rule_wait = longest_wait(start, rules) if rules else cycles
        accepted = 100 * (figures.accepted_cycles - accepted_before) / cycles
        self.summary += [
            f"{name}: {len(routes)} IPv4 route changes in {cycles} cycles, {route_rate:.2f} per "
            f"{ROUTE_CHANGE_BUDGET} cycles, longest wait for the next completion {route_wait} cycles",
            f"{name}: {len(rules)} rule changes in {cycles} cycles, {rule_rate:.1f} per "
            f"{RULE_CHANGE_BUDGET} cycles, longest wait for the next completion {rule_wait} cycles",
            f"{name}: command to completion (count, mean, max) route {self.latency_text(latencies['route'])}, "
            f"rule {self.latency_text(latencies['rule'])}, member {self.latency_text(latencies['member'])}",
            f"{name}: s_axis_req_tready low while m_axis_res_tready high in {low} cycles, "
            f"{violations} ready rule violations, requests accepted in {accepted:.1f}% of cycles",
        ]
        for line in self.summary[-4:]:
            self.logger.info(line)

        # Check the targets of this run
        rules_per_block = ROUTE_CHANGES_PER_BLOCK // ROUTE_CHANGES_PER_RULE_CHANGE
        stimulus = (
            f"{self.blocks} blocks of {ROUTE_CHANGES_PER_BLOCK} route, {rules_per_block} rule and one member "
            f"command at 83% offered load, {name}"
        )
        if route_rate < 1:
            budget = f"at least one route change per {ROUTE_CHANGE_BUDGET} cycles"
            self.runner.fail(stimulus, budget, f"{route_rate:.2f} per {ROUTE_CHANGE_BUDGET} cycles")
        if rule_rate < 1:
            budget = f"at least one rule change per {RULE_CHANGE_BUDGET} cycles"
            self.runner.fail(stimulus, budget, f"{rule_rate:.2f} per {RULE_CHANGE_BUDGET} cycles")
        if low:
            self.runner.fail(stimulus, "s_axis_req_tready never low while the output is ready", f"low in {low} cycles")
        check_offered(self, mark, f"mixed commands, {name}")

    @staticmethod
    def latency_text(figures):
        count, mean, worst = figures
        return f"{count}, {mean:.0f}, {worst}"

    async def drain_backlog(self):
        """Wait with the output held ready until the backpressure run's backlog has left.

        From then on A(t) - L(t) stays at the latency or less."""
        limit = self.build.lookup_latency
        for _ in range(DRAIN_LIMIT):
            if self.scoreboard.in_flight <= limit:
                return
            await RisingEdge(self.dut.clk)
        self.runner.fail(
            "m_axis_res_tready held high after the backpressure run",
            f"at most {limit} lookups in flight within {DRAIN_LIMIT} cycles",
            f"{self.scoreboard.in_flight} in flight",
        )

    # Commands
    def route_change(self):
        """An IPv4 insert, replace or delete that succeeds, some of them to a 256-bucket group"""
        rng = self.rng
        absent = [target for target in self.prefixes if target not in self.routes_present]
        present = sorted(self.routes_present)
        draw = rng.random()
        if present and (draw < 0.35 or not absent):
            target = rng.choice(present)
            self.routes_present.discard(target)
            return delete(*target)
        if rng.random() < GROUP_ROUTE_SHARE:
            index, kind = rng.choice(sorted(WIDE_GROUPS)), KIND_GROUP
        else:
            index, kind = rng.choice(route_stimulus.FORWARD_HOPS), KIND_NEXT_HOP
        if present and draw < 0.6:
            return replace(*rng.choice(present), index, kind)
        target = rng.choice(absent)
        self.routes_present.add(target)
        return insert(*target, index, kind)

    def rule_change(self):
        """A host rule insert or delete that succeeds"""
        rng = self.rng
        present = sorted(self.rules_present)
        if present and (rng.random() < 0.35 or len(present) >= RULES_LIVE):
            rule_id = rng.choice(present)
            self.rules_present.discard(rule_id)
            return rule_delete(rule_id)
        rule_id = rng.choice([rule for rule in range(RULE_IDS) if rule not in self.rules_present])
        self.rules_present.add(rule_id)
        if rule_id not in self.traffic.live:
            self.traffic.live.append(rule_id)
        return self.rules.host_rule(rule_id)

    def member_change(self):
        """Member add, swap and remove in turn, alternating between the 256-bucket groups"""
        rng = self.rng
        groups = sorted(WIDE_GROUPS)
        group = groups[self.member_count % len(groups)]
        operation = MEMBER_OPERATIONS[self.member_count // len(groups) % len(MEMBER_OPERATIONS)]
        self.member_count += 1
        members = self.members[group]
        spare = [hop for hop in WIDE_MEMBERS if hop not in members]
        if operation == "remove" and len(members) > 2:
            member = rng.choice(members)
            members.remove(member)
            return commands.member_remove(group, member)
        if operation == "swap":
            old, new = rng.choice(members), rng.choice(spare)
            members[members.index(old)] = new
            return commands.member_swap(group, old, new)
        member = rng.choice(spare)
        members.append(member)
        return commands.member_add(group, member)

    def final_phase(self):
        figures = self.scoreboard.figures
        self.logger.info(
            f"targets: lost {figures.lost}, checked {figures.checked} of {figures.results} results, "
            f"{figures.version_regressions} back in version, {figures.mismatches} mismatches"
        )
        runner = getattr(self, "runner", None)
        if runner is not None and figures.checked != figures.results:
            runner.fail(
                "every result of the mixed run",
                "checked against the model's version window",
                f"{figures.checked} of {figures.results} checked",
            )
        super().final_phase()


@pytest.mark.scale16
def test_top_mixed_scale16():
    os.environ["APL_BUILD"] = "scale16"
    apl_sim.run(
        "apl_top",
        "test_top_mixed",
        build="scale16",
        seed=SEED,
        name="top_mixed/top_mixed_scale16",
        testcase=["MixedRateTest"],
    )
