"""Top-level ACL tests"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pytest  # noqa: E402
import pyuvm  # noqa: E402
from pyuvm import ConfigDB  # noqa: E402

import acl_model  # noqa: E402
import acl_placement as placement  # noqa: E402
import acl_rule_set  # noqa: E402
import acl_stimulus as stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus  # noqa: E402
import secded  # noqa: E402
from acl_stimulus import (  # noqa: E402
    PATTERN_HOST,
    PATTERN_PROTOCOL,
    PATTERN_SERVICE,
    PATTERN_UNUSED,
    audit,
    group_pattern,
    range_swap,
    range_write,
    rule_delete,
    rule_insert,
)
from apl_backdoor import AclBucketBackdoor  # noqa: E402
from apl_env import AplTest  # noqa: E402
from apl_model import IPV4, AclAction  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from route_commands import fence, insert  # noqa: E402
from test_top_routes import check_offered  # noqa: E402
from test_top_host import error_counts_clear  # noqa: E402

SEED = 7321
RULE_CHANGE_BUDGET = 18000
PLACEMENT_TARGET = 0.9

# Seeds tried for a rule set whose last insert needs a long chain
CHAIN_SEARCH = 3000

# Routes that the ACL flows land on: a next hop, a group, an invalid next hop, an absent group
NETWORK_ROUTES = (
    (0, IPV4, 0x0A000000, 8, route_stimulus.FORWARD_HOPS[0], model.KIND_NEXT_HOP),
    (0, IPV4, 0xC0A80000, 16, 0, model.KIND_GROUP),
    (1, IPV4, 0x0A000000, 8, route_stimulus.INVALID_HOP, model.KIND_NEXT_HOP),
    (1, IPV4, 0xC0A80000, 16, route_stimulus.ABSENT_GROUP, model.KIND_GROUP),
    (0, IPV4, 0x64400000, 10, route_stimulus.DROP_HOP, model.KIND_NEXT_HOP),
)
REDIRECTS = (
    *route_stimulus.FORWARD_HOPS[4:8],
    route_stimulus.TRAP_HOP,
    route_stimulus.INVALID_HOP,
    route_stimulus.UNWRITTEN_HOP,
)

# Destination port regions: (boundary, labels) per entry
PORT_LAYOUT = ((0, 0), (80, 0x1), (81, 0), (443, 0x2), (444, 0), (1024, 0x4), (8080, 0xC), (8081, 0x4))
PORT_LAYOUT_NEXT = ((0, 0x8), (80, 0x1), (81, 0x8), (8443, 0x2), (8444, 0x8))

# ECC_INJECT fields and error log fields
INJECT_GO = 1
INJECT_SKIPPED = 1 << 1
INJECT_TWO_BITS = 2 << 2
ERRLOG_VALID = 1 << 31

# ACL use counts, which read zero after reset and after every rule is deleted and a fence completes


class AclTest(commands.CaseReport, AplTest):
    """Next hops, groups and routes loaded, lookups running, every rule and route deleted at the end"""

    window = 8
    load = 0.83
    ready = 0.7
    watchdog_cycles = 400000
    seed_offset = 0
    patterns = (PATTERN_HOST, PATTERN_SERVICE)
    background = True

    def build_phase(self):
        super().build_phase()
        self.model = commands.RouteModel(self.build)
        ConfigDB().set(None, "*", "model", self.model)

    async def body(self):
        self.rng = random.Random(self.seed + self.seed_offset)
        self.runner = stimulus.AclRunner(self, self.window)
        self.runner.start()
        self.rules = stimulus.RuleSet(self.rng, self.build, REDIRECTS)
        self.route_traffic = route_stimulus.RouteTraffic(self.build, self.seed + self.seed_offset + 1)
        self.traffic = stimulus.AclTraffic(self.rules, self.seed + self.seed_offset + 2, self.route_traffic)
        await self.env.registers.probe()
        await self.check_build_registers()
        self.free_reset = await self.read_free_counts()
        self.compare_use_counts(self.free_reset, "after init")

        # Load next hops, groups and routes under traffic, then set the group patterns
        self.driver.set_load(self.load)
        self.consumer.set_ready(self.ready)
        traffic = self.start_traffic(self.traffic) if self.background else None
        setup = route_stimulus.setup_commands()
        for vrf, family, prefix, length, index, kind in NETWORK_ROUTES:
            setup.append(insert(vrf, family, prefix, length, index, kind))
            self.route_traffic.aim(vrf, family, prefix, length)
        await self.runner.run_all(setup, strict=True)
        await self.set_patterns(self.patterns)
        self.logger.info(f"{self.runner.next_seq} setup commands done in cycle {self.cycle}")

        await self.scenario()

        # Delete everything, fence, and compare the free counts with their reset values
        await self.clear_tables()
        if traffic is not None:
            await self.stop_traffic(traffic)
        when = "after every rule and route was deleted and a fence completed"
        await self.compare_free_counts(self.free_reset, when)
        self.logger.info(f"commands: {self.runner.status_summary()}")
        self.logger.info(f"commands: {self.runner.room_summary()}")

    async def scenario(self):
        raise NotImplementedError

    # Registers
    async def check_build_registers(self):
        registers = self.env.registers
        expected = {
            "BUILD_ACL_GROUPS": self.build.acl_groups,
            "BUILD_ACL_BUCKETS": placement.BUCKETS[self.build.name],
            "BUILD_ACL_RULES": self.build.acl_rules,
            "BUILD_ACL_OVERFLOW": self.build.acl_overflow,
        }
        for name, value in expected.items():
            seen = await registers.read(name)
            if seen != value:
                self.runner.fail(f"read {name}", f"{value}", f"{seen}")

    async def read_free_counts(self):
        """Allocator free counts, and the ACL use counts keyed by register name"""
        counts = await commands.read_free_counts(self.env.registers, self.build)
        for name, offset in stimulus.ACL_USE_REGISTERS.items():
            counts[name] = await self.env.registers.master.read_dword(offset)
        return counts

    def compare_use_counts(self, seen, when):
        """ACL use counts against the model, which has no rule ID pending after a fence"""
        expected = stimulus.expected_use_counts(self.model.tables(), self.build)
        for name, value in expected.items():
            if seen[name] != value:
                self.runner.fail(f"read {name} {when}", f"{value}", f"{seen[name]}")

    async def compare_free_counts(self, expected, when):
        """Fence, read every free and use count and compare them; returns the counts"""
        await self.runner.run(fence(), strict=True)
        seen = await self.read_free_counts()
        self.compare_use_counts(seen, when)
        differences = [
            f"{key}: {seen[key]}, expected {expected[key]}"
            for key in sorted(expected, key=str)
            if seen[key] != expected[key]
        ]
        if differences:
            text = "; ".join(differences[:8])
            self.runner.fail(f"fence, then read the free counts {when}", "unchanged", text)
        else:
            self.logger.info(f"free counts {when}: as expected")
        return seen

    # Commands
    async def set_patterns(self, patterns):
        patterns = tuple(patterns) + (PATTERN_UNUSED,) * (self.build.acl_groups - len(patterns))
        writes = [group_pattern(group, pattern) for group, pattern in enumerate(patterns)]
        await self.runner.run_all(writes, strict=True)

    async def clear_tables(self):
        rules = sorted(self.model.tables().rules)
        routes = list(self.model.present())
        groups = sorted(self.model.tables().groups)
        deletes = [rule_delete(rule_id) for rule_id in rules]
        deletes += [commands.delete(*route) for route in routes]
        deletes += [commands.group_delete(group) for group in groups]
        await self.runner.run_all(deletes, strict=True)
        await self.runner.run(fence(), strict=True)
        self.traffic.live = []
        self.traffic.hot = []
        self.logger.info(
            f"deleted {len(rules)} rules, {len(routes)} routes and {len(groups)} groups by cycle {self.cycle}"
        )

    async def insert_rules(self, inserts):
        tickets = await self.runner.run_all(inserts, strict=True)
        for ticket in tickets:
            if ticket.status == model.STATUS_OK:
                self.traffic.live.append(ticket.command.fields["rule_id"])
        return tickets

    async def read_locations(self, rule_ids):
        """Audit-read the rule table entries; the runner compares each with the model"""
        reads = [audit(model.OP_AUDIT_READ, acl_model.TABLE_RULE, rule_id) for rule_id in rule_ids]
        return await self.runner.run_all(reads, strict=True)

    async def inject(self, table, address, lane):
        """Double-bit error by ECC_INJECT, visible to lookups accepted after GO reads 0"""
        await self.runner.settle()
        registers = self.env.registers
        number = self.scoreboard.command_pushed(self.cycle)
        self.model.publish(acl_model.inject(self.build, self.model.tables(), table, address, lane))
        await registers.write("ECC_INJECT_ADDR", address)
        await registers.write("ECC_INJECT", INJECT_GO | INJECT_TWO_BITS | lane << 8 | table << 16)
        for _ in range(200):
            value = await registers.read("ECC_INJECT")
            if not value & INJECT_GO:
                break
        self.scoreboard.command_completed(number, self.cycle)
        if value & (INJECT_GO | INJECT_SKIPPED):
            self.runner.fail(
                f"ECC_INJECT two bits into table {table} address {address} lane {lane}",
                "GO back to 0, SKIPPED clear",
                f"ECC_INJECT {value:#x}",
            )


@pyuvm.test()
class AclActionTest(AclTest):
    """Every action and its precedence against routes, ECMP and ECC, port ranges and range swaps"""

    seed_offset = 10

    async def scenario(self):
        rng = self.rng
        await self.load_ports(PORT_LAYOUT)
        await self.status_cases()

        # Add rules of every action on hosts, services and wide fields, with priority overlaps
        labels = [(boundary, label) for boundary, label in PORT_LAYOUT if label]
        inserts = []
        for rule_id in range(self.build.acl_rules - 8):
            shape = rule_id % 5
            if shape < 3:
                inserts.append(self.rules.host_rule(rule_id))
            elif shape == 3:
                inserts.append(self.rules.service_rule(rule_id, labels))
            else:
                inserts.append(self.rules.wide_rule(rule_id))
        await self.insert_rules(inserts)
        self.logger.info(f"actions: {len(self.traffic.live)} rules in by cycle {self.cycle}")
        await self.cycles(3000)

        # Corrupt the rule table entry of a live rule, then rewrite it by audit write
        if not self.traffic.live:
            self.runner.fail(f"{len(inserts)} rule inserts", "some rules in", "none")
            return
        victim = self.traffic.live[0]
        self.traffic.hot = [victim]
        await self.inject(acl_model.TABLE_RULE, victim, 0)
        await self.cycles(600)
        ticket = await self.runner.run(rule_delete(victim), strict=True)
        data, _ = acl_model.word(self.build, self.model.tables(), acl_model.TABLE_RULE, victim)
        rewrite = audit(model.OP_AUDIT_WRITE, acl_model.TABLE_RULE, victim, data=data)
        await self.runner.run(rewrite, strict=True)
        status = commands.status_name(ticket.status)
        self.logger.info(f"actions: rule {victim} corrupted, delete gave {status}, entry rewritten")
        await self.cycles(600)

        # Write a new port layout into the shadow, which changes nothing until the swap
        self.traffic.hot = [rule_id for rule_id in self.traffic.live if rule_id % 5 == 3]
        await self.load_ports(PORT_LAYOUT_NEXT, swap=False)
        await self.cycles(1500)
        await self.runner.run(range_swap(1), strict=True)
        await self.cycles(1500)
        await self.runner.run_all([range_write(1, 2, 81, 0x1), range_swap(1), range_swap(0)], strict=True)
        await self.cycles(1500)
        self.traffic.hot = []

        # Change the default action while rules decide most lookups
        for default in (model.ACL_DENY, model.ACL_REDIRECT | 6 << 16 | 1 << 2, model.ACL_TRAP, 0):
            await self.write_default(default, rng.getrandbits(12) | rng.getrandbits(14) << 16)
            await self.cycles(800)
        self.check_outcomes()

    async def load_ports(self, layout, swap=True):
        writes = [range_write(1, entry, boundary, labels) for entry, (boundary, labels) in enumerate(layout)]
        writes += [range_write(1, entry, 0, 0, valid=0) for entry in range(len(layout), len(PORT_LAYOUT))]
        writes.append(range_write(0, 63, 1024, 0x10))
        if swap:
            writes.append(range_swap(1))
        await self.runner.run_all(writes, strict=True)

    async def write_default(self, action_word, index_word):
        """Two register writes, each its own change, because a lookup can fall between them"""
        registers = self.env.registers
        current = self.scoreboard.registers
        old_index = current.acl_default.policer | current.acl_default.counter << 16
        issued = self.cycle
        await registers.write("ACL_DEFAULT_ACTION", action_word)
        halfway = model.Registers.from_words(current.miss_action, current.miss_data, action_word, old_index)
        self.scoreboard.register_written(halfway, issued, self.cycle)
        issued = self.cycle
        await registers.write("ACL_DEFAULT_INDEX", index_word)
        updated = model.Registers.from_words(current.miss_action, current.miss_data, action_word, index_word)
        self.scoreboard.register_written(updated, issued, self.cycle)

    async def status_cases(self):
        """Every ACL status the model decides, with the BAD_COMMAND field checks"""
        build = self.build
        permit = AclAction()
        host = stimulus.field_mask("dst_addr", 32) | stimulus.field_mask("family")
        cases = [
            rule_insert(build.acl_rules, 1, 0, host, permit),
            rule_insert(0xFFFF, 1, 0, host, permit),
            rule_insert(1, 1, 0, host, AclAction(action=4)),
            rule_insert(1, 1, 0, host, AclAction(action=model.ACL_REDIRECT, redirect=build.next_hop_depth)),
            rule_insert(1, 1, 0, host, AclAction(policer=model.POLICERS, policer_valid=1)),
            rule_insert(1, 1, 0, host, AclAction(counter=model.COUNTERS, counter_valid=1)),
            rule_delete(build.acl_rules),
            rule_delete(3),
            group_pattern(build.acl_groups, 0),
            range_write(2, 0, 0, 0),
            range_write(0, 64, 0, 0),
            range_swap(2),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_BUCKET_FIRST + 2 * build.acl_groups, 0),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_BUCKET_FIRST, placement.BUCKETS[build.name]),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_BUCKET_FIRST + 1, 0, lane=24),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_RULE, 0, lane=1),
            audit(model.OP_AUDIT_WRITE, acl_model.TABLE_OVERFLOW, 0),
            audit(model.OP_AUDIT_WRITE, acl_model.TABLE_DST_RANGE, 0),
            audit(model.OP_AUDIT_REPAIR, acl_model.TABLE_RULE, 5, data=1),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_DST_RANGE, 3),
            audit(model.OP_AUDIT_READ, acl_model.TABLE_OVERFLOW, 0, lane=5),
            rule_insert(3, 9, 0, host, AclAction(action=model.ACL_DENY)),
            rule_insert(3, 9, 0, host, permit),
            group_pattern(0, PATTERN_HOST),
            rule_delete(3),
            rule_delete(3),
            group_pattern(0, PATTERN_HOST),
        ]
        tickets = await self.runner.run_all(cases, strict=True)
        seen = sorted({commands.status_name(ticket.status) for ticket in tickets})
        self.logger.info(f"statuses: {len(cases)} cases, statuses seen {seen}")

    def check_outcomes(self):
        """Every action and outcome reason must have been seen with an ACL hit"""
        counts = self.env.coverage.counts
        reasons = {reason for (_, reason) in counts}
        wanted = {model.REASON_NAMES[reason] for reason in range(8)}
        missing = sorted(wanted - reasons)
        self.logger.info(f"outcomes: {len(reasons)} reasons seen")
        if missing:
            stimulus_text = "lookups on rules of every action and routes of every kind"
            self.runner.fail(stimulus_text, "every reason", f"missing {missing}")


@pyuvm.test()
class AclChurnTest(AclTest):
    """Random rule inserts and deletes with route changes running, 83% load with backpressure"""

    seed_offset = 20
    ready = 0.7
    changes = 1200

    async def scenario(self):
        rng = self.rng
        build = self.build
        labels = [(boundary, label) for boundary, label in PORT_LAYOUT if label]
        await self.runner.run_all(
            [range_write(1, entry, boundary, mask) for entry, (boundary, mask) in enumerate(PORT_LAYOUT)]
            + [range_swap(1)],
            strict=True,
        )
        churn = route_stimulus.Churn(rng, build, self.route_traffic, 16)
        figures = self.scoreboard.figures
        low_before = figures.tready_low_while_ready
        mark = self.scoreboard.load_mark()
        present = set()
        start = self.cycle
        submitted = 0
        tickets = []
        while submitted < self.changes:
            rule_id = rng.randrange(build.acl_rules)
            draw = rng.random()
            if rule_id in present and draw < 0.85:
                command = rule_delete(rule_id)
                present.discard(rule_id)
            elif draw < 0.9:
                shape = rng.random()
                if shape < 0.6:
                    command = self.rules.host_rule(rule_id)
                elif shape < 0.9:
                    command = self.rules.service_rule(rule_id, labels)
                else:
                    command = self.rules.wide_rule(rule_id)
                present.add(rule_id)
                if rule_id not in self.traffic.live:
                    self.traffic.live.append(rule_id)
            else:
                command = rule_delete(rng.choice((rule_id, build.acl_rules)))
            tickets.append(self.runner.submit(command, strict=True))
            submitted += 1
            if submitted % 4 == 0:
                self.runner.submit(churn(), strict=False)
            if submitted % 100 == 0:
                await self.runner.settle()
                present = set(self.model.tables().rules)
                self.logger.info(
                    f"churn: {submitted} rule commands by cycle {self.cycle}, {len(present)} rules present, "
                    f"{self.scoreboard.figures.results} results checked so far"
                )
        await self.runner.settle()
        count = sum(1 for ticket in tickets if ticket.status == model.STATUS_OK)
        accepted = 100 * figures.accepted_cycles / max(1, figures.active_cycles)
        low = figures.tready_low_while_ready - low_before
        self.logger.info(
            f"targets: {count} successful rule changes of {len(tickets)} in {self.cycle - start} cycles, "
            f"requests accepted in {accepted:.1f}% of cycles, lost {figures.lost}, "
            f"s_axis_req_tready low while m_axis_res_tready high in {low} cycles"
        )
        if low:
            self.runner.fail(
                f"rule churn with the output ready on {self.ready:.0%} of cycles",
                "s_axis_req_tready never low while the output is ready",
                f"low in {low} cycles",
            )
        check_offered(self, mark, "rule churn")


@pyuvm.test()
class AclReinsertTest(AclTest):
    """Delete and re-insert of one rule ID with another action, back to back under matching traffic"""

    seed_offset = 30
    window = 4

    async def scenario(self):
        rng = self.rng
        inserts = [self.rules.host_rule(rule_id, priority=8) for rule_id in range(12)]
        await self.insert_rules(inserts)
        actions = [
            AclAction(action=model.ACL_PERMIT, counter=17, counter_valid=1),
            AclAction(action=model.ACL_DENY, policer=5, policer_valid=1),
            AclAction(action=model.ACL_REDIRECT, redirect=route_stimulus.FORWARD_HOPS[5]),
            AclAction(action=model.ACL_TRAP),
        ]
        for round_number in range(16):
            rule_id = round_number % 4
            self.traffic.hot = [rule_id]
            old = inserts[rule_id].fields
            action = actions[(round_number + 1) % 4]
            await self.cycles(rng.randint(100, 300))
            again = rule_insert(rule_id, old["priority"], old["value"], old["mask"], action)
            tickets = await self.runner.run_all([rule_delete(rule_id), again], strict=True)
            inserts[rule_id] = again
            latency = tickets[1].counted - tickets[0].counted
            self.logger.info(
                f"reinsert: round {round_number + 1}, rule {rule_id} now {stimulus.action_text(action)}, "
                f"insert completed {latency} cycles after the delete"
            )
        await self.cycles(500)


@pyuvm.test()
class AclChainTest(AclTest):
    """A two-move cuckoo chain under heavy load, and a chain that fails at its bound"""

    seed_offset = 40
    patterns = (PATTERN_PROTOCOL,)
    window = 8

    async def scenario(self):
        await self.two_move_chain()
        await self.clear_rules()
        await self.bound_failure()

    async def clear_rules(self):
        rules = sorted(self.model.tables().rules)
        await self.runner.run_all([rule_delete(rule_id) for rule_id in rules], strict=True)
        await self.runner.run(fence(), strict=True)
        self.traffic.live = []
        self.traffic.hot = []

    def command_for(self, item):
        """Insert of a planned rule, redirecting to its own next hop and counter"""
        hop = route_stimulus.FORWARD_HOPS[item.rule_id % len(route_stimulus.FORWARD_HOPS)]
        action = AclAction(action=model.ACL_REDIRECT, redirect=hop, counter=item.rule_id, counter_valid=1)
        return stimulus.slot_rule_command(item, action)

    async def two_move_chain(self):
        setup = stimulus.chain_setup(self.seed, self.build, PATTERN_PROTOCOL, 2, 200)
        if setup is None:
            self.runner.fail("search for a two-move chain", "a rule set that needs one", "none found")
            return
        items, writes = setup
        self.logger.info(
            f"chain: {len(items)} rules, the last moves "
            + ", ".join(f"rule {entry.rule_id} to {location}" for location, entry in writes)
        )
        for item in items[:-1]:
            self.rules.flows[item.rule_id] = stimulus.slot_request(self.rng, item)
        await self.insert_rules([self.command_for(item) for item in items[:-1]])

        # Keep every bucket bank busy with lookups of the moved rules and the new one
        last = items[-1]
        self.rules.flows[last.rule_id] = stimulus.slot_request(self.rng, last)
        self.traffic.hot = [entry.rule_id for _, entry in writes]
        self.traffic.hot_share = 0.95
        self.driver.set_load(0.97, mean_burst=60)
        await self.cycles(400)
        ticket = await self.runner.run(self.command_for(last), strict=True)
        self.traffic.live.append(last.rule_id)
        self.logger.info(
            f"chain: insert of rule {last.rule_id} completed with {commands.status_name(ticket.status)} "
            f"{ticket.latency} cycles after its push"
        )
        await self.cycles(600)
        self.driver.set_load(self.load)
        self.traffic.hot_share = 0.6
        await self.read_locations([entry.rule_id for _, entry in writes])

    async def bound_failure(self):
        items = stimulus.bound_setup(self.seed + 1000, self.build, PATTERN_PROTOCOL, 400)
        if items is None:
            self.runner.fail("search for a chain that fails at its bound", "a rule set with one", "none")
            return
        for item in items:
            self.rules.flows[item.rule_id] = stimulus.slot_request(self.rng, item)
        await self.insert_rules([self.command_for(item) for item in items[:-1]])
        before = await self.compare_free_counts({}, "at the full table")
        present = sorted(self.model.tables().rules)
        await self.read_locations(present)

        # The refused insert must change nothing: placements, lookups and free counts
        self.traffic.hot = present[-12:] + [items[-1].rule_id]
        ticket = await self.runner.run(self.command_for(items[-1]), strict=True)
        self.logger.info(
            f"bound: insert of rule {items[-1].rule_id} after {len(items) - 1} rules gave "
            f"{commands.status_name(ticket.status)}"
        )
        await self.cycles(500)
        await self.read_locations(present)
        await self.compare_free_counts(before, "after the refused insert")


@pyuvm.test()
class AclRepairTest(AclTest):
    """A double-bit error in a bucket under traffic, the audit write that clears it, and the lost rules"""

    seed_offset = 50
    patterns = (PATTERN_HOST, PATTERN_UNUSED)

    async def scenario(self):
        await self.insert_rules([self.rules.host_rule(rule_id) for rule_id in range(24)])
        state = acl_model.state_of(self.model.tables(), self.build)
        shared = [
            (key, slots)
            for key, slots in state.slots.items()
            if key[0] == 0 and sum(entry is not None for entry in slots) >= 2
        ]
        if not shared:
            self.runner.fail("24 host rules in group 0", "a bucket holding two of them", "none")
            return
        (group, table, bucket), slots = shared[0]
        lost = [entry.rule_id for entry in slots if entry is not None]
        table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
        self.traffic.hot = lost
        self.logger.info(f"repair: bucket {bucket} of table {table_id} holds rules {lost}")

        # Inject a double-bit error and look for the trap results and the log entry
        await self.registers_clear()
        await self.inject(table_id, bucket, 3)
        await self.cycles(800)
        head = await self.env.registers.read("ERRLOG_HEAD")
        entry = (head >> 31, head >> 20 & 0x3F, head & 0xFFFFF, head >> 26 & 3)
        if entry != (1, table_id, bucket, 0):
            self.runner.fail(
                f"lookups through the corrupted bucket {bucket} of table {table_id}",
                f"ERRLOG_HEAD valid, table {table_id}, address {bucket}, source lookup",
                f"ERRLOG_HEAD {head:#010x}",
            )
        doubles = await self.env.registers.read("ECC_DOUBLE_COUNT")
        self.logger.info(f"repair: ERRLOG_HEAD {head:#010x}, ECC_DOUBLE_COUNT {doubles}")

        # Read a clean lane and the corrupted lane of the word, each with its own status
        await self.runner.run_all(
            [audit(model.OP_AUDIT_READ, table_id, bucket, lane=lane) for lane in (0, 3)], strict=True
        )

        # Clear the bucket by audit write, re-use its first slot, then delete the lost rules
        await self.runner.run(audit(model.OP_AUDIT_WRITE, table_id, bucket, zero_lanes=True), strict=True)
        reuse = self.reusing_rule(len(self.model.tables().rules) + 8, group, table, bucket)
        if reuse is None:
            self.runner.fail(f"search for a host rule whose home is bucket {bucket}", "one", "none")
            return
        await self.insert_rules([reuse])
        newcomer = reuse.fields["rule_id"]
        self.traffic.hot = [newcomer] + lost
        await self.cycles(400)
        await self.runner.run_all([rule_delete(rule_id) for rule_id in lost], strict=True)
        self.traffic.live = [rule_id for rule_id in self.traffic.live if rule_id not in lost]
        await self.cycles(800)
        await self.read_locations([newcomer])
        await self.runner.run(audit(model.OP_AUDIT_READ, table_id, bucket), strict=True)
        self.logger.info(f"repair: rule {newcomer} took the freed slot and stayed after deleting {lost}")

    async def registers_clear(self):
        registers = self.env.registers
        while (await registers.read("ERRLOG_STATUS")) & 0x1F:
            await registers.write("ERRLOG_POP", 1)
        await registers.write("ECC_DOUBLE_COUNT", 0)

    def reusing_rule(self, rule_id, group, table, bucket):
        """A host rule whose first free slot is in the cleared bucket"""
        buckets = placement.BUCKETS[self.build.name]
        pattern = self.model.tables().patterns[group]
        for _ in range(2000):
            command = self.rules.host_rule(rule_id)
            value = command.fields["value"] & command.fields["mask"]
            if table == 0 and placement.home(0, value & pattern, buckets) == bucket:
                return command
            if table == 1:
                work = acl_model.working_copy(self.model.tables(), self.build)
                writes = work.place(placement.Slot(rule_id, 0, value, command.fields["mask"]))
                if writes and writes[-1][0][1:4] == (group, table, bucket):
                    return command
        return None


@pyuvm.test()
class AclRateTest(AclTest):
    """Rule change rate at 83% offered load with route updates running and the output ready"""

    seed_offset = 60
    ready = 1
    window = 8
    changes = 300

    async def scenario(self):
        rng = self.rng
        figures = self.scoreboard.figures
        low_before = figures.tready_low_while_ready
        churn = route_stimulus.Churn(rng, self.build, self.route_traffic, 16)
        present = set()
        tickets = []
        mark = self.scoreboard.load_mark()
        start = self.cycle
        for number in range(self.changes):
            rule_id = rng.choice([rule for rule in range(self.build.acl_rules) if rule not in present] or [0])
            if present and (rng.random() < 0.45 or len(present) > 40):
                rule_id = rng.choice(sorted(present))
                present.discard(rule_id)
                command = rule_delete(rule_id)
            else:
                present.add(rule_id)
                command = self.rules.host_rule(rule_id)
                self.traffic.live.append(rule_id)
            tickets.append(self.runner.submit(command, strict=True))
            if number % 6 == 0:
                self.runner.submit(churn(), strict=False)
            if number % 50 == 49:
                await self.runner.settle()
        await self.runner.settle()
        cycles = self.cycle - start
        count, mean, worst = self.runner.latency_figures(tickets)
        rate = RULE_CHANGE_BUDGET * count / cycles
        low = figures.tready_low_while_ready - low_before
        self.logger.info(
            f"targets: {count} rule changes with route changes running in {cycles} cycles, {rate:.1f} per "
            f"{RULE_CHANGE_BUDGET} cycles, push to completion mean {mean:.0f} max {worst} cycles, "
            f"s_axis_req_tready low while m_axis_res_tready high in {low} cycles"
        )
        if rate < 1:
            budget = f"one per {RULE_CHANGE_BUDGET} cycles"
            self.runner.fail("rule changes at 83% load", budget, f"{rate:.2f}")
        if low:
            self.runner.fail("rule changes at 83% load, output ready", "tready never low", f"low {low}")
        check_offered(self, mark, "rule changes")


@pyuvm.test()
class AclPlacementTest(AclTest):
    """The generated 512-rule set placed at the 1/16-scale build, overflow use read back by audit"""

    seed_offset = 70
    patterns = acl_rule_set.PATTERNS
    window = 16
    watchdog_cycles = 1500000

    async def scenario(self):
        rules = acl_rule_set.generate(self.build.vrf_count)
        await self.runner.run_all(stimulus.port_region_setup(), strict=True)
        inserts = [stimulus.generated_rule_insert(rule) for rule in rules]
        tickets = await self.runner.run_all(inserts, strict=True)
        accepted = sum(1 for ticket in tickets if ticket.status == model.STATUS_OK)
        entries = range(self.build.acl_overflow)
        reads = [audit(model.OP_AUDIT_READ, acl_model.TABLE_OVERFLOW, entry, lane=5) for entry in entries]
        reads = await self.runner.run_all(reads, strict=True)
        valid_bit = 1 << (acl_model.SLOT_BITS - 1 - acl_model.lane_span(acl_model.SLOT_BITS, 5)[0])
        overflow = sum(1 for ticket in reads if getattr(ticket, "data", 0) & valid_bit)
        counts = await self.compare_free_counts({}, "after the rule set was inserted")
        if counts["ACL_OVERFLOW_USED"] != overflow:
            self.runner.fail(
                "read ACL_OVERFLOW_USED and audit-read every overflow entry",
                f"{overflow} in both",
                f"ACL_OVERFLOW_USED {counts['ACL_OVERFLOW_USED']}",
            )
        placed = (accepted - overflow) / len(rules)
        self.logger.info(
            f"targets: {accepted} of {len(rules)} rules accepted, {overflow} in the overflow array, "
            f"{100 * placed:.1f}% placed outside the overflow array (target {100 * PLACEMENT_TARGET:.0f}%)"
        )
        if placed < PLACEMENT_TARGET:
            self.runner.fail(
                f"generated {len(rules)}-rule set at the {self.build.name} build",
                f"{100 * PLACEMENT_TARGET:.0f}% outside the overflow array",
                f"{100 * placed:.1f}%",
            )
        self.traffic.live = [
            ticket.command.fields["rule_id"] for ticket in tickets if ticket.status == model.STATUS_OK
        ]
        for rule_id, _, value, mask, _ in rules:
            self.rules.flows[rule_id] = stimulus.rule_flow(self.rng, value)
        await self.cycles(3000)


@pyuvm.test()
class AclMoverErrorTest(AclTest):
    """A bucket of a two-move chain broken between the first and the second move, then every rule deleted"""

    seed_offset = 80
    patterns = (PATTERN_PROTOCOL,)
    corrupt_lane = 0

    async def scenario(self):
        setup = stimulus.chain_setup(self.seed + 2000, self.build, PATTERN_PROTOCOL, 2, 200)
        if setup is None:
            self.runner.fail("search for a two-move chain", "a rule set that needs one", "none found")
            return
        items, writes = setup
        last = items[-1]
        free, middle, home = (location[1:4] for location, _ in writes)
        moved = [entry.rule_id for _, entry in writes[:-1]]
        self.logger.info(
            f"mover: {len(items) - 1} rules, then rule {last.rule_id} with moves "
            + ", ".join(f"rule {entry.rule_id} to {location}" for location, entry in writes)
        )

        # Place the earlier rules and check where the moved ones sit
        for item in items:
            self.rules.flows[item.rule_id] = stimulus.slot_request(self.rng, item)
        await self.insert_rules([self.command_for(item) for item in items[:-1]])
        await self.read_locations(moved)
        self.traffic.hot = moved + [last.rule_id]
        await self.cycles(400)

        # Insert the rule and break its home bucket once the first move has landed. That bucket is
        # the source of the second move and a home of the new rule, so the model expects ECC_ERROR.
        self.buckets = AclBucketBackdoor(
            self.dut, self.build.acl_groups, acl_model.BUCKET_WORD_BITS, placement.SLOTS
        )
        ticket = self.runner.submit(self.command_for(last), strict=True)
        landed, changed = await self.break_after_first_move(ticket, free, home, middle)
        status = commands.status_name(ticket.status)
        self.logger.info(
            f"mover: insert of rule {last.rule_id} gave {status} {ticket.latency} cycles after its push, "
            f"first move landed in cycle {landed}, bucket of the second move "
            f"{'changed' if changed else 'unchanged'}"
        )
        if landed is None:
            self.runner.fail(
                f"insert of rule {last.rule_id} with two moves",
                f"rule {moved[0]} written into {free} before the completion",
                "bucket unchanged",
            )
        await self.cycles(800)

        # Clear the broken bucket, then delete every rule with lookups aimed at all of them
        group, table, bucket = home
        table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
        await self.runner.run(audit(model.OP_AUDIT_WRITE, table_id, bucket, zero_lanes=True), strict=True)
        await self.cycles(400)
        rules = sorted(self.model.tables().rules)
        await self.runner.run_all([rule_delete(rule_id) for rule_id in rules], strict=True)
        self.traffic.live = [item.rule_id for item in items]
        self.logger.info(f"mover: {len(rules)} rules deleted by cycle {self.cycle}, lookups aimed at them")
        await self.cycles(1500)

    def command_for(self, item):
        hop = route_stimulus.FORWARD_HOPS[item.rule_id % len(route_stimulus.FORWARD_HOPS)]
        return stimulus.slot_rule_command(item, AclAction(action=model.ACL_REDIRECT, redirect=hop))

    async def break_after_first_move(self, ticket, free, home, middle):
        """Corrupt the home bucket once the free slot's bucket changes, until the insert completes.

        Returns the cycle of the change and whether the middle bucket changed too."""
        # Flip the word by backdoor in the cycle the write is seen, because an ECC_INJECT register
        # write and its free-cycle read take longer than the gap before the mover's next read
        start = self.buckets.read(*free)
        before = self.buckets.read(*middle)
        landed = None
        while not ticket.done.is_set():
            await RisingEdge(self.dut.clk)
            if landed is None and self.buckets.read(*free) != start:
                landed = self.cycle
                number = self.scoreboard.command_pushed(landed)
                group, table, bucket = home
                table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
                lane = self.corrupt_lane
                self.model.publish(acl_model.inject(self.build, self.model.tables(), table_id, bucket, lane))
                self.buckets.flip_two(group, table, bucket, lane)
                self.scoreboard.command_completed(number, landed)
                self.logger.info(f"mover: first move seen in cycle {landed}, bucket {home} corrupted")
        return landed, self.buckets.read(*middle) != before


@pyuvm.test()
class AclStoppedPlacementTest(AclMoverErrorTest):
    """The buckets of a two-move chain audited after the insert stopped between its moves"""

    seed_offset = 90

    async def scenario(self):
        setup = stimulus.chain_setup(self.seed + 2000, self.build, PATTERN_PROTOCOL, 2, 200)
        if setup is None:
            self.runner.fail("search for a two-move chain", "a rule set that needs one", "none found")
            return
        items, writes = setup
        last = items[-1]
        free, middle, home = (location[1:4] for location, _ in writes)
        for item in items:
            self.rules.flows[item.rule_id] = stimulus.slot_request(self.rng, item)
        await self.insert_rules([self.command_for(item) for item in items[:-1]])
        await self.cycles(400)

        # Stop the insert after its first move and record the placement that the design keeps
        self.buckets = AclBucketBackdoor(self.dut, self.build.acl_groups, acl_model.BUCKET_WORD_BITS)
        command = self.command_for(last)
        ticket = self.runner.submit(command, strict=True)
        landed, _ = await self.break_after_first_move(ticket, free, home, middle)
        status = commands.status_name(ticket.status)
        self.logger.info(f"stopped insert: rule {last.rule_id} gave {status}, first move in cycle {landed}")
        await self.runner.settle()
        number = self.scoreboard.command_pushed(self.cycle)
        self.model.publish(acl_model.stopped_insert(self.build, command.fields, self.model.tables(), 1))
        self.scoreboard.command_completed(number, self.cycle)

        # Audit every lane of the two buckets the chain wrote, which the runner compares with the model
        reads = [
            audit(model.OP_AUDIT_READ, acl_model.TABLE_BUCKET_FIRST + 2 * group + table, bucket, lane=lane)
            for group, table, bucket in (free, middle)
            for lane in range(len(secded.lane_widths(acl_model.BUCKET_WORD_BITS)))
        ]
        await self.runner.run_all(reads, strict=True)
        self.logger.info(f"stopped insert: {len(reads)} lanes of buckets {free} and {middle} audited")

        # Clear the broken bucket so that every rule can be deleted
        group, table, bucket = home
        table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
        await self.runner.run(audit(model.OP_AUDIT_WRITE, table_id, bucket, zero_lanes=True), strict=True)
        await self.cycles(400)
        rules = sorted(self.model.tables().rules)
        await self.runner.run_all([rule_delete(rule_id) for rule_id in rules], strict=True)
        self.logger.info(f"stopped insert: {len(rules)} rules deleted by cycle {self.cycle}")
        await self.cycles(400)


@pyuvm.test()
class AclFreeEndErrorTest(AclMoverErrorTest):
    """The free end of a chain broken after the plan and before the first move, for chains of 0, 1 and 6 moves"""

    seed_offset = 100
    chain_moves = (0, 1, 6)

    async def scenario(self):
        self.buckets = AclBucketBackdoor(
            self.dut, self.build.acl_groups, acl_model.BUCKET_WORD_BITS, placement.SLOTS
        )
        self.plan = self.dut.u_acl_engine.u_plan
        await error_counts_clear(self.env.registers)
        for moves in self.chain_moves:
            await self.free_end_case(moves)
            rules = sorted(self.model.tables().rules)
            await self.runner.run_all([rule_delete(rule_id) for rule_id in rules], strict=True)
            await self.runner.run(fence(), strict=True)
            self.traffic.live = []
            self.traffic.hot = []

    def chain_for(self, moves):
        """Rules in insert order and the planned writes of the last insert"""
        if moves == placement.CHAIN_BOUND:
            return stimulus.longest_chain(self.build, PATTERN_PROTOCOL)
        setup = stimulus.chain_setup(SEED + 3000 + moves, self.build, PATTERN_PROTOCOL, max(moves, 1), CHAIN_SEARCH)
        if setup is None or moves:
            return setup
        items = setup[0][:1]
        work = placement.Placement(
            (PATTERN_PROTOCOL,) + (PATTERN_UNUSED,) * (self.build.acl_groups - 1),
            placement.BUCKETS[self.build.name],
            self.build.acl_overflow,
        )
        return items, work.place(items[0])

    async def free_end_case(self, moves):
        setup = self.chain_for(moves)
        if setup is None:
            self.runner.fail(f"search for a chain of {moves} moves", "a rule set that needs one", "none found")
            return
        items, writes = setup
        last = items[-1]
        free = writes[0][0][1:4]
        free_slot = writes[0][0][4]
        group, table, bucket = free
        table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
        lane = free_slot * len(secded.lane_widths(acl_model.SLOT_BITS))
        chain = sorted({location[1:4] for location, _ in writes})
        self.logger.info(
            f"free end: {len(items) - 1} rules, then rule {last.rule_id} with {moves} moves, free end slot {free_slot} "
            f"of bucket {free} (table {table_id}), chain buckets {chain}"
        )

        # Place the earlier rules and aim lookups at every rule of the chain
        for item in items:
            self.rules.flows[item.rule_id] = stimulus.slot_request(self.rng, item)
        await self.place_earlier(items)
        self.traffic.hot = [entry.rule_id for _, entry in writes]
        self.traffic.hot_share = 0.9
        await self.cycles(400)

        # Break the free end's slot in the cycle the plan reports a chain, before any move is written
        before = {location: self.buckets.read(*location) for location in chain}
        ticket = self.runner.submit(self.command_for(last), strict=True)
        broken_at, written = await self.break_free_end(ticket, free, lane, before)
        status = commands.status_name(ticket.status)
        self.logger.info(
            f"free end: insert of rule {last.rule_id} gave {status} {ticket.latency} cycles after its push, "
            f"free end broken in cycle {broken_at}, chain buckets written afterwards: {written or 'none'}"
        )
        if broken_at is None:
            self.runner.fail(
                f"insert of rule {last.rule_id} with {moves} moves",
                "plan_found before the completion, with the free end's bucket not yet written",
                "no such cycle",
            )
            return
        if written:
            self.runner.fail(
                f"insert of rule {last.rule_id} with its free end {free} slot {free_slot} broken after the plan",
                "nothing written to any bucket of the chain (the mover reads the free end first)",
                f"buckets written in cycles {written}",
            )

        # Check the error log, then the placement by audit reads of the rule table
        entries = await host.error_log(self.env.registers)
        text = host.log_text(entries)
        self.logger.info(f"free end: error log {text}")
        if (table_id, bucket, 1) not in entries:
            self.runner.fail(
                f"insert of rule {last.rule_id} with its free end broken, then the error log",
                f"an entry table {table_id} address {bucket} source maintenance",
                text,
            )
        await self.read_locations([entry.rule_id for _, entry in writes[:-1]])
        await self.cycles(400)

        # Repair the lane from the model's word and insert the rule again
        word, _ = acl_model.word(self.build, self.model.tables(), table_id, bucket)
        low, bits = acl_model.lane_span(acl_model.BUCKET_WORD_BITS, lane)
        data = word >> low & model.mask(bits)
        await self.runner.run(audit(model.OP_AUDIT_REPAIR, table_id, bucket, lane=lane, data=data), strict=True)
        await host.error_log(self.env.registers)
        await self.runner.run(self.command_for(last), strict=True)
        self.traffic.live.append(last.rule_id)
        await self.read_locations([entry.rule_id for _, entry in writes])
        await self.cycles(600)

    async def place_earlier(self, items):
        await self.insert_rules([self.command_for(item) for item in items[:-1]])

    @staticmethod
    def lane_bits(lane):
        """Code bits that a two-bit injection inverts in a bucket word, data bits 0 and 1 of the lane"""
        widths = secded.lane_widths(acl_model.SLOT_BITS) * placement.SLOTS
        low = sum(width + secded.check_bits(width) for width in widths[:lane])
        return 0b11 << low

    async def break_free_end(self, ticket, free, lane, before):
        """Flip two bits of the free end's lane once the plan is done; returns that cycle and the later writes"""
        broken_at = None
        flipped = None
        written = []
        group, table, bucket = free
        table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
        while not ticket.done.is_set():
            await RisingEdge(self.dut.clk)
            current = {location: self.buckets.read(*location) for location in before}
            if broken_at is None:
                if any(current[location] != before[location] for location in before):
                    return None, []
                if int(self.plan.done.value) and int(self.plan.plan_found.value):
                    broken_at = self.cycle
                    number = self.scoreboard.command_pushed(broken_at)
                    self.model.publish(acl_model.inject(self.build, self.model.tables(), table_id, bucket, lane))
                    self.buckets.flip_two(group, table, bucket, lane)
                    self.scoreboard.command_completed(number, broken_at)
                    flipped = dict(current)
                    flipped[free] = current[free] ^ self.lane_bits(lane)
                continue
            written += [self.cycle for location in before if current[location] != flipped[location]]
            flipped = current
        return broken_at, sorted(set(written))


@pyuvm.test()
class AclFreeEndLongestTest(AclFreeEndErrorTest):
    """The free end of a chain of eight moves, laid out by hand, broken after the plan and before the first move"""

    seed_offset = 110
    chain_moves = (placement.CHAIN_BOUND,)


@pyuvm.test()
class AclFreeEndFirstHomeTest(AclFreeEndErrorTest):
    """The free end of a chain of eight moves from the first home, laid out by hand with a delete,
    broken after the plan and before the first move"""

    seed_offset = 120
    chain_moves = (placement.CHAIN_BOUND,)

    def chain_for(self, moves):
        setup = stimulus.first_home_chain(self.build, PATTERN_PROTOCOL)
        if setup is None:
            return None
        items, self.removed, writes = setup
        return items, writes

    async def place_earlier(self, items):
        await super().place_earlier(items)

        # Free the first slot of E, which only a delete can do
        await self.runner.run(rule_delete(self.removed.rule_id), strict=True)
        self.traffic.live.remove(self.removed.rule_id)
        self.logger.info(f"free end: rule {self.removed.rule_id} deleted to free the chain's last slot")


SMALL_TESTS = ["AclActionTest", "AclReinsertTest", "AclChainTest", "AclRateTest"]


def run(build, testcase, name):
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top", "test_top_acl", build=build, seed=SEED, name=f"top_acl/{name}", testcase=testcase
    )


def test_top_acl_small():
    run("small", SMALL_TESTS, "top_acl_small")


def test_top_acl_repair_small():
    run("small", ["AclRepairTest"], "top_acl_repair_small")


def test_top_acl_churn_small():
    run("small", ["AclChurnTest"], "top_acl_churn_small")


def test_top_acl_mover_error_small():
    run("small", ["AclMoverErrorTest"], "top_acl_mover_error_small")


def test_top_acl_stopped_placement_small():
    run("small", ["AclStoppedPlacementTest"], "top_acl_stopped_placement_small")


def test_top_acl_free_end_small():
    run("small", ["AclFreeEndErrorTest"], "top_acl_free_end_small")


def test_top_acl_free_end_longest_small():
    run("small", ["AclFreeEndLongestTest"], "top_acl_free_end_longest_small")


def test_top_acl_free_end_first_home_small():
    run("small", ["AclFreeEndFirstHomeTest"], "top_acl_free_end_first_home_small")


@pytest.mark.scale16
def test_top_acl_placement_scale16():
    run("scale16", ["AclPlacementTest"], "top_acl_placement_scale16")
