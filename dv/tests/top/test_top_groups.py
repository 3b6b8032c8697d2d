"""Top-level test of eight ACL groups and the overflow array"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402

import acl_model  # noqa: E402
import acl_stimulus as stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import build_variants  # noqa: E402
from acl_stimulus import PATTERN_HOST, field_mask, rule_delete  # noqa: E402
from test_top_acl import AclTest  # noqa: E402

SEED = 5417
BUILD = "small_groups8"

# One pattern per group on fields that no other pattern covers, so that each rule is eligible for
# exactly the group it is made for
GROUP_PATTERNS = (
    PATTERN_HOST,
    field_mask("src_addr", 32),
    field_mask("protocol"),
    field_mask("dscp"),
    field_mask("tcp_flags"),
    field_mask("vrf"),
    field_mask("ingress_port"),
    field_mask("dst_addr", 16),
)

# Destination bits 16 to 23 alone cover no pattern, so such a rule goes to the overflow array
OVERFLOW_MASK = field_mask("dst_addr", 24) & ~field_mask("dst_addr", 16)
FLOWS = 6
RULES_PER_FLOW = len(GROUP_PATTERNS) + 1

if os.environ.get("APL_BUILD") == BUILD:
    build_variants.register(BUILD)


@pyuvm.test()
class AclGroupsTest(AclTest):
    """Rules of one flow in all eight groups and the overflow array, deleted and added again"""

    seed_offset = 90
    window = 8
    patterns = GROUP_PATTERNS

    async def scenario(self):
        rng = self.rng
        networks = self.rules.networks
        self.targets = [
            stimulus.flow(rng, rng.randrange(2), rng.choice(networks) | rng.getrandbits(16)) for _ in range(FLOWS)
        ]

        # Add every flow's rules, with priorities that tie often across groups
        await self.add_rules("first pass")

        # Delete the rules of every other group and the overflow under traffic, then add them again
        dropped = [rule_id for rule_id in self.rule_ids() if rule_id % RULES_PER_FLOW % 2 == 0]
        rng.shuffle(dropped)
        await self.runner.run_all([rule_delete(rule_id) for rule_id in dropped], strict=True)
        self.traffic.live = [rule_id for rule_id in self.traffic.live if rule_id not in dropped]
        await self.cycles(2000)
        self.logger.info(f"groups: {len(dropped)} rules deleted, lookups checked by cycle {self.cycle}")

        # Delete the rest and add every rule back with new priorities and actions
        await self.runner.run_all([rule_delete(rule_id) for rule_id in self.traffic.live], strict=True)
        self.traffic.live = []
        await self.cycles(1000)
        await self.add_rules("second pass")

    def rule_ids(self):
        return range(FLOWS * RULES_PER_FLOW)

    async def add_rules(self, when):
        inserts = []
        for index, target in enumerate(self.targets):
            for group, pattern in enumerate((*GROUP_PATTERNS, OVERFLOW_MASK)):
                rule_id = index * RULES_PER_FLOW + group
                inserts.append(self.rules._rule(rule_id, target, pattern, self.rng.randrange(4)))
        self.rng.shuffle(inserts)
        tickets = await self.insert_rules(inserts)
        refused = [ticket for ticket in tickets if ticket.status != model.STATUS_OK]
        if refused:
            self.runner.fail(f"{len(inserts)} rule inserts ({when})", "every one OK", f"{len(refused)} refused")

        # Compare each rule table entry with the model, and count the groups the model placed in
        await self.read_locations(self.rule_ids())
        state = acl_model.state_of(self.model.tables(), self.build)
        groups = sorted({location[1] for location in state.locations.values() if location[0] == "bucket"})
        overflow = sum(1 for entry in state.overflow if entry is not None)
        if groups != list(range(len(GROUP_PATTERNS))) or overflow != FLOWS:
            self.runner.fail(
                f"placement ({when})",
                f"all 8 groups and {FLOWS} overflow entries",
                f"groups {groups}, {overflow} overflow entries",
            )
        await self.compare_free_counts({}, f"after the {when}")

        # Aim lookups at the flows, each matched by nine rules
        self.traffic.hot = list(self.traffic.live)
        await self.cycles(3000)
        self.traffic.hot = []
        self.logger.info(
            f"groups: {when} placed in groups {groups} and {overflow} overflow entries, "
            f"lookups checked by cycle {self.cycle}"
        )


def test_top_acl_groups8():
    defines = build_variants.register(BUILD)
    os.environ["APL_BUILD"] = BUILD
    apl_sim.run(
        "apl_top",
        "test_top_groups",
        build="small",
        defines=defines,
        seed=SEED,
        name=f"top_groups/top_acl_{BUILD}",
        testcase=["AclGroupsTest"],
    )
