"""Top-level tests of the builds at the ends of the parameter ranges"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pytest  # noqa: E402
import pyuvm  # noqa: E402

import apl_sim  # noqa: E402
import build_variants  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from apl_model import IPV4, IPV6, KIND_GROUP, KIND_NEXT_HOP  # noqa: E402
from route_commands import delete, insert, replace  # noqa: E402
from test_top_routes import RouteTest  # noqa: E402

SEED = 2207

if os.environ.get("APL_BUILD") in build_variants.VARIANTS:
    build_variants.register(os.environ["APL_BUILD"])
GROUP = 3
GROUP_MEMBERS = (1, 2, 3, 4, 5)


@pyuvm.test()
class BuildRangeTest(RouteTest):
    """Routes in the first and last VRF, a group of the largest size and lookups on both"""

    seed_offset = 90
    window = 4
    watchdog_cycles = 800000

    async def scenario(self):
        build = self.build
        await self.check_range_registers()

        # Create a group of the build's largest size, after a wide group that a narrow build refuses
        wide = int(build.ecmp_max_buckets == 256)
        if not wide:
            await self.runner.run(commands.group_create(GROUP, GROUP_MEMBERS, wide=1), strict=True)
        await self.runner.run(commands.group_create(GROUP, GROUP_MEMBERS, wide=wide), strict=True)

        # Insert routes of both families in the first and last VRF, and one past the last
        routes = {}
        for vrf in sorted({0, build.vrf_count - 1}):
            routes.update(self.vrf_routes(vrf))
        batch = [insert(*route, *target) for route, target in routes.items()]
        batch.append(insert(build.vrf_count, IPV4, stimulus.ANCHORS[IPV4][0], 16, 1))
        await self.runner.run_all(batch, strict=True)
        self.traffic.heat(list(routes))
        await self.cycles(3000)
        self.logger.info(f"build range: {len(routes)} routes in, lookups on them by cycle {self.cycle}")

        # Move a route onto the group, and delete the /24s so that their /16s show again
        moved = [route for route in routes if route[1] == IPV4 and route[3] == 32]
        covered = [route for route in routes if route[1] == IPV4 and route[3] == 24]
        batch = [replace(*route, GROUP, KIND_GROUP) for route in moved]
        batch += [delete(*route) for route in covered]
        await self.runner.run_all(batch, strict=True)
        await self.cycles(3000)
        self.logger.info(f"build range: replaces and deletes checked by cycle {self.cycle}")

    def vrf_routes(self, vrf):
        """Prefixes of one VRF that reach the short nodes, the last IPv4 stage and bank 14"""
        anchor4, anchor6 = stimulus.ANCHORS[IPV4][0], stimulus.ANCHORS[IPV6][0]
        targets = {
            (IPV4, 0, 0): (1, KIND_NEXT_HOP),
            (IPV4, anchor4, 16): (2, KIND_NEXT_HOP),
            (IPV4, anchor4 | 0x0500, 24): (GROUP, KIND_GROUP),
            (IPV4, anchor4 | 0x0581, 32): (4, KIND_NEXT_HOP),
            (IPV6, anchor6, 6): (5, KIND_NEXT_HOP),
            (IPV6, anchor6, 48): (6, KIND_NEXT_HOP),
            (IPV6, anchor6 | 0x12 << 64, 64): (GROUP, KIND_GROUP),
        }
        return {
            (vrf, family, stimulus.top_bits(family, prefix, length), length): target
            for (family, prefix, length), target in targets.items()
        }

    async def check_range_registers(self):
        registers = self.env.registers
        expected = {
            "BUILD_VRF_COUNT": self.build.vrf_count,
            "BUILD_ECMP_MAX_BUCKETS": self.build.ecmp_max_buckets,
            "BUILD_ACL_GROUPS": self.build.acl_groups,
            "BUILD_ECMP_GROUPS": self.build.ecmp_groups,
            "BUILD_NEXT_HOP_DEPTH": self.build.next_hop_depth,
            "BUILD_EXT_DEPTH": self.build.ext_depth,
            "BUILD_ANCHOR_BUCKETS": self.build.anchor_buckets,
            "BUILD_LATENCY": self.build.lookup_latency,
        }
        for name, value in expected.items():
            seen = await registers.read(name)
            if seen != value:
                self.runner.fail(f"read {name}", f"{value}", f"{seen}")
        self.logger.info(f"build range: {len(expected)} BUILD_ registers read")


# Run the 1,024-VRF builds only when selected, because the testbench samples every cycle of their
# init sweep over the 524,288-word root block, which would take a sixth of make test on two cores.
@pytest.mark.parametrize(
    "build",
    [
        "min",
        pytest.param("small_vrf1024", marks=pytest.mark.long),
        "small_groups8",
        pytest.param("max", marks=pytest.mark.long),
    ],
)
def test_top_build_range(build):
    defines = build_variants.register(build) if build in build_variants.VARIANTS else {}
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top",
        "test_top_builds",
        build="small" if defines else build,
        defines=defines,
        seed=SEED,
        name=f"top_builds/top_build_{build}",
        testcase=["BuildRangeTest"],
    )
