"""Full-size capacity run"""

import os
import random
import sys
import time
from collections import Counter
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]
sys.path.append(str(DV / "tests" / "unit" / "alloc"))

import pytest  # noqa: E402
import pyuvm  # noqa: E402
from pyuvm import ConfigDB  # noqa: E402

import acl_model  # noqa: E402
import acl_rule_set  # noqa: E402
import acl_stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import dc_prefix_mix  # noqa: E402
import ecmp_group_set  # noqa: E402
import host_table  # noqa: E402
import long_stimulus  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus  # noqa: E402
import test_top_routes  # noqa: E402
from acl_stimulus import audit, group_pattern, rule_delete  # noqa: E402
from apl_model import IPV4, IPV6, KIND_GROUP  # noqa: E402
from route_commands import delete, fence, group_create, group_delete, insert  # noqa: E402
from test_top_acl import AclTest  # noqa: E402
from test_top_routes import CapacityModel  # noqa: E402

SEED = 7321
ROUTE_TARGET = {IPV4: 131072, IPV6: 32768}
RULE_TARGET = 8192
GROUP_TARGET = 4096
PLACEMENT_TARGET = 0.9
BATCH = 1024
POLL_GAP = 16

# Lookup sample: routes per VRF and family, then routes that point at a group, then rule flows
ROUTES_PER_VRF = 8
GROUP_ROUTES = 2048
RULE_FLOWS = 2048
OVERFLOW_VALID_LANE = 5
FAMILY_NAMES = {IPV4: "IPv4", IPV6: "IPv6"}


class FillRunner(acl_stimulus.AclRunner):
    """Command runner that dates completions by the CPL_COUNT read alone"""

    # Leave out the back-to-back CPL_NEXT_SEQ reads, and wait between CPL_COUNT reads that find
    # nothing. Lookups run here only while no command is open, so no result needs the finer date.
    poll_gap = POLL_GAP

    async def _watch(self):
        return


@pyuvm.test()
class CapacityFullTest(AclTest):
    """Full-size mix, rule set and group set inserted by command, looked up, then all deleted"""

    seed_offset = 90
    window = 24
    ready = 1
    background = False
    patterns = acl_rule_set.PATTERNS
    watchdog_cycles = 60000000

    def build_phase(self):
        super().build_phase()
        self.model = CapacityModel(self.build)
        ConfigDB().set(None, "*", "model", self.model)

    async def body(self):
        self.rng = random.Random(self.seed + self.seed_offset)
        self.runner = FillRunner(self, self.window)
        self.runner.start()
        self.wall = time.monotonic()
        self.refused = Counter()
        self.failed = Counter()
        self.progress("init sweep over")

        # Check the build and the counts after init
        await self.env.registers.probe()
        await self.check_build_registers()
        await test_top_routes.RouteTest.check_build_registers(self)
        self.reset_counts = commands.reset_free_counts(self.build)
        counts = await self.read_free_counts()
        self.compare_counts(counts, "after init")

        # Load next hops, port regions and group patterns
        setup = [command for command in route_stimulus.setup_commands() if command.opcode == model.OP_NEXT_HOP_WRITE]
        setup += acl_stimulus.port_region_setup()
        setup += [group_pattern(group, pattern) for group, pattern in enumerate(self.patterns)]
        await self.runner.run_all(setup, strict=True)
        self.progress(f"{len(setup)} setup commands done")

        # Fill every table, look up a sample, then empty them again
        await self.fill_groups()
        await self.fill_routes()
        await self.fill_rules()
        await self.report_use()
        await self.look_up()
        await self.delete_all()
        self.logger.info(f"capacity full: commands {self.runner.status_summary()}")

    def progress(self, text):
        self.logger.info(f"capacity full: {text} in cycle {self.cycle}, {time.monotonic() - self.wall:.0f} s")

    async def run_batches(self, name, commands_list, strict):
        """Run commands a batch at a time and count every status"""
        tickets = []
        for first in range(0, len(commands_list), BATCH):
            batch = commands_list[first : first + BATCH]
            tickets += [self.runner.submit(command, strict) for command in batch]
            await self.runner.settle()
            self.progress(f"{first + len(batch)} of {len(commands_list)} {name} done")
        return tickets

    def count(self, table, tickets):
        """Count TABLE_FULL and other failures of one table; returns the commands that took effect"""
        done = 0
        for ticket in tickets:
            if ticket.status == model.STATUS_OK:
                done += 1
            elif ticket.status == model.STATUS_TABLE_FULL:
                self.refused[table] += 1
            else:
                self.failed[table] += 1
        return done

    # Tables
    async def fill_groups(self):
        groups = ecmp_group_set.generate(GROUP_TARGET, self.build.next_hop_depth)
        creates = [group_create(group, members, wide) for group, wide, members in groups]
        tickets = await self.run_batches("group creates", creates, strict=True)
        created = self.count("group", tickets)
        wide = sum(1 for _, wide, _ in groups if wide)
        self.logger.info(
            f"capacity full: {created} of {len(groups)} ECMP groups created ({wide} of 256 buckets, "
            f"{len(groups) - wide} of 64), TABLE_FULL {self.refused['group']}"
        )
        if created < GROUP_TARGET:
            self.runner.fail("group set created", f"{GROUP_TARGET} groups", f"{created}")

    async def fill_routes(self):
        mix = dc_prefix_mix.full_size(self.build.vrf_count, self.build.ecmp_groups)
        inserts = [insert(*entry) for entry in mix]
        tickets = await self.run_batches("route inserts", inserts, strict=False)

        # Count by family, /128 routes as the host table's own and long prefixes as the extension's
        inserted = Counter()
        for (_, family, _, length, _, _), ticket in zip(mix, tickets):
            table = "host" if length == model.HOST_LENGTH else FAMILY_NAMES[family]
            if family == IPV6 and length in model.LONG_LENGTHS:
                table = "long"
            self.count(table, [ticket])
            if ticket.status == model.STATUS_OK:
                inserted[family] += 1
        self.logger.info(
            f"capacity full: {inserted[IPV4]} IPv4 and {inserted[IPV6]} IPv6 prefixes in, TABLE_FULL "
            f"IPv4 {self.refused['IPv4']}, IPv6 {self.refused['IPv6']}, long {self.refused['long']}, "
            f"/128 {self.refused['host']}"
        )
        for family in (IPV4, IPV6):
            if inserted[family] < ROUTE_TARGET[family]:
                name = FAMILY_NAMES[family]
                self.runner.fail(f"full-size mix inserted, {name}", f"{ROUTE_TARGET[family]}", f"{inserted[family]}")

    async def fill_rules(self):
        rules = acl_rule_set.full_size(self.build.vrf_count)
        inserts = [acl_stimulus.generated_rule_insert(rule) for rule in rules]
        tickets = await self.run_batches("rule inserts", inserts, strict=True)
        accepted = self.count("rule", tickets)
        self.rule_values = {rule_id: value for rule_id, _, value, _, _ in rules}

        # Count the overflow entries by audit and by register
        entries = range(self.build.acl_overflow)
        reads = [audit(model.OP_AUDIT_READ, acl_model.TABLE_OVERFLOW, entry, lane=OVERFLOW_VALID_LANE) for entry in entries]
        reads = await self.runner.run_all(reads, strict=True)
        span = acl_model.lane_span(acl_model.SLOT_BITS, OVERFLOW_VALID_LANE)[0]
        valid_bit = 1 << (acl_model.SLOT_BITS - 1 - span)
        overflow = sum(1 for ticket in reads if getattr(ticket, "data", 0) & valid_bit)
        used = await self.env.registers.master.read_dword(acl_stimulus.ACL_USE_REGISTERS["ACL_OVERFLOW_USED"])
        if used != overflow:
            self.runner.fail(
                "read ACL_OVERFLOW_USED and audit-read every overflow entry", f"{overflow} in both", f"{used}"
            )
        if accepted < RULE_TARGET:
            self.runner.fail("full-size rule set inserted", f"{RULE_TARGET} rules", f"{accepted}")
        placed = (accepted - overflow) / len(rules)
        self.logger.info(
            f"capacity full: {accepted} of {len(rules)} rules accepted, TABLE_FULL {self.refused['rule']}, "
            f"{overflow} in the overflow array, {100 * placed:.2f}% placed outside it "
            f"(target {100 * PLACEMENT_TARGET:.0f}%)"
        )
        if placed < PLACEMENT_TARGET:
            self.runner.fail(
                f"full-size rule set at the {self.build.name} build",
                f"{100 * PLACEMENT_TARGET:.0f}% outside the overflow array",
                f"{100 * placed:.2f}%",
            )

    async def report_use(self):
        # Fence so that every deferred free has reached its allocator
        await self.runner.run(fence(), strict=True)
        counts = await self.read_free_counts()
        self.compare_use_counts(counts, "after the fill")
        lines = commands.usage_lines(self.build, counts)

        # Log every allocator, then the fullest four and the host table
        for line in lines:
            self.logger.info(f"capacity full: {line}")
        fullest = sorted(lines, key=lambda line: -float(line.split("(")[1].split("%")[0]))[:4]
        self.logger.info("capacity full: fullest " + "; ".join(line.split(", free")[0] for line in fullest))
        placement = self.model.placement
        slots = host_table.WAYS * self.build.host_buckets * host_table.SLOTS
        hosts = sum(1 for _ in placement.entries())
        self.logger.info(
            f"capacity full: {hosts} /128 routes in the host table, {hosts - placement.stash_count()} of "
            f"{slots} way slots and {placement.stash_count()} stash entries in use, "
            f"{counts['ACL_RULES_USED']} rules and {counts['ACL_OVERFLOW_USED']} overflow entries in use"
        )
        self.logger.info(f"capacity full: {long_stimulus.anchor_text(self.model, self.build)}")
        for table in ("group", "IPv4", "IPv6", "long", "host", "rule"):
            if self.failed[table]:
                self.runner.fail(f"{table} fill", "OK or TABLE_FULL", f"{self.failed[table]} other statuses")

    # Lookups
    async def look_up(self):
        rng = self.rng

        # Sort the routes by VRF and family, and find those that point at a group
        by_vrf = {}
        grouped = []
        for vrf, family, prefix, length in self.model.present():
            by_vrf.setdefault((vrf, family), []).append((prefix, length))
            route = self.model.tables().route(vrf, family, prefix, length)
            if route is not None and route[0] == KIND_GROUP:
                grouped.append((vrf, family, prefix, length))

        # Aim at a few routes of every VRF and family, at grouped routes and at rules
        targets = []
        for (vrf, family), routes in sorted(by_vrf.items()):
            targets += [(vrf, family, *route) for route in rng.sample(routes, min(ROUTES_PER_VRF, len(routes)))]
        spread = len(targets)
        targets += rng.sample(grouped, min(GROUP_ROUTES, len(grouped)))
        requests = [
            route_stimulus.request(rng, vrf, family, route_stimulus.inside(rng, family, prefix, length))
            for vrf, family, prefix, length in targets
        ]
        rule_ids = rng.sample(sorted(self.rule_values), RULE_FLOWS)
        requests += [acl_stimulus.rule_flow(rng, self.rule_values[rule_id]) for rule_id in rule_ids]
        vrfs = {family: len({vrf for vrf, known in by_vrf if known == family}) for family in (IPV4, IPV6)}

        # Send them back to back and wait for the last result
        before = self.scoreboard.figures.checked
        await self.send(requests)
        await self.drain()
        figures = self.scoreboard.figures
        self.progress(
            f"{len(requests)} lookups sent ({spread} aimed at routes in {vrfs[IPV4]} IPv4 and "
            f"{vrfs[IPV6]} IPv6 VRFs, {len(targets) - spread} at routes to "
            f"ECMP groups, {RULE_FLOWS} at rules), {figures.checked - before} checked, "
            f"{figures.mismatches} mismatches, {figures.lost} lost"
        )

    # Deletes
    async def delete_all(self):
        rules = sorted(self.model.tables().rules)
        routes = list(self.model.present())
        self.rng.shuffle(routes)
        groups = sorted(self.model.tables().groups)

        # Delete rules, routes in random order, then groups
        await self.run_batches("rule deletes", [rule_delete(rule_id) for rule_id in rules], strict=True)
        await self.run_batches("route deletes", [delete(*route) for route in routes], strict=True)
        await self.run_batches("group deletes", [group_delete(group) for group in groups], strict=True)

        # Fence, then compare every count with its reset value
        await self.runner.run(fence(), strict=True)
        counts = await self.read_free_counts()
        self.compare_counts(counts, "after every rule, route and group was deleted and a fence completed")
        self.compare_use_counts(counts, "after everything was deleted")

    def compare_counts(self, seen, when):
        differences = commands.count_differences(self.reset_counts, seen)
        if differences:
            self.runner.fail(
                f"read every FREE_COUNT {when}",
                "the reset values",
                f"{len(differences)} differ: " + "; ".join(differences[:8]),
            )
        else:
            self.logger.info(f"capacity full: free counts {when}: all {len(self.reset_counts)} at their reset values")


@pytest.mark.capacity
def test_top_capacity_full():
    os.environ["APL_BUILD"] = "default"
    apl_sim.run(
        "apl_top",
        "test_top_capacity",
        build="default",
        seed=SEED,
        name="top_capacity/top_capacity_full",
        testcase=["CapacityFullTest"],
    )
