"""Top-level audit reads queued right behind the commit they must see"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402

import acl_model  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import route_stimulus  # noqa: E402
from acl_stimulus import (  # noqa: E402
    audit,
    field_mask,
    field_value,
    range_swap,
    range_write,
    rule_delete,
    rule_insert,
)
from apl_model import IPV4  # noqa: E402
from route_commands import insert  # noqa: E402
from test_top_acl import AclTest  # noqa: E402

SEED = 6607
ROUNDS = 8
ENTRY = 5
SETTLE_CYCLES = 400

# A rule on DSCP and family only, which no group pattern covers, so it goes to the overflow array
LOOSE_MASK = field_mask("family") | field_mask("dscp")


def slow_insert(round_number):
    """A route insert of the route engine, so that the ACL command behind it waits for its turn"""
    prefix = 0x0B000000 | round_number << 16
    return insert(0, IPV4, prefix, 16, route_stimulus.FORWARD_HOPS[1 + round_number % 4])


class AuditOrderTest(AclTest):
    """Lookups at 83% of cycles, each audit read queued right behind the ACL commit it follows"""

    load = 0.83
    ready = 1.0

    def mismatches(self, before):
        return len(self.runner.cases) - before


@pyuvm.test()
class RangeAuditOrderTest(AuditOrderTest):
    """A range swap, then an audit read of the swapped entry. The read must return the new
    active entry, because it completes after the swap."""

    seed_offset = 300

    async def scenario(self):
        for round_number in range(ROUNDS):
            field = round_number // 2 % 2
            table = acl_model.TABLE_SRC_RANGE + field
            boundary = 1000 + 17 * round_number
            labels = 0x100 | round_number
            await self.runner.run(range_write(field, ENTRY, boundary, labels), strict=True)
            await self.cycles(SETTLE_CYCLES)

            # Queue a route insert ahead on odd rounds, so that the swap is ready long before its turn
            queued = [range_swap(field), audit(model.OP_AUDIT_READ, table, ENTRY)]
            if round_number % 2:
                queued.insert(0, slow_insert(round_number))
            before = len(self.runner.cases)
            tickets = await self.runner.run_all(queued, strict=True)
            read = tickets[-1]
            self.logger.info(
                f"round {round_number}: table {table} entry {ENTRY} swapped to boundary {boundary} "
                f"labels {labels:#x}, audit read seq {read.seq} gave {read.data:#x}, "
                f"{self.mismatches(before)} mismatches"
            )
            await self.cycles(SETTLE_CYCLES)


@pyuvm.test()
class RuleAuditOrderTest(AuditOrderTest):
    """A rule insert or delete in the overflow array, then an audit read of its entry and of its rule
    table word. Both reads must see the change."""

    seed_offset = 310

    async def scenario(self):
        for round_number in range(ROUNDS):
            rule_id = 3 + round_number
            value = field_value("family", 1) | field_value("dscp", round_number + 1)
            rule = rule_insert(rule_id, 1, value, LOOSE_MASK, model.AclAction(action=model.ACL_DENY))
            reads = [
                audit(model.OP_AUDIT_READ, acl_model.TABLE_OVERFLOW, 0),
                audit(model.OP_AUDIT_READ, acl_model.TABLE_RULE, rule_id),
            ]
            for command in (rule, rule_delete(rule_id)):
                queued = [command, *reads]
                if round_number % 2:
                    queued.insert(0, slow_insert(round_number))
                before = len(self.runner.cases)
                tickets = await self.runner.run_all(queued, strict=True)
                self.logger.info(
                    f"round {round_number}: opcode {command.opcode:#04x} of rule {rule_id}, overflow "
                    f"entry 0 read {tickets[-2].data:#x}, {self.mismatches(before)} mismatches"
                )
                await self.cycles(SETTLE_CYCLES)


def run(testcase, name):
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_audit_order",
        build="small",
        seed=SEED,
        name=f"top_audit_order/{name}",
        testcase=[testcase],
    )


def test_top_audit_order_range_small():
    run("RangeAuditOrderTest", "range_small")


def test_top_audit_order_rule_small():
    run("RuleAuditOrderTest", "rule_small")
