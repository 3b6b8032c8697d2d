"""Top-level change rates on crowded tables"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pytest  # noqa: E402
import pyuvm  # noqa: E402

import apl_sim  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from apl_model import IPV4, IPV6  # noqa: E402
from route_commands import delete, insert  # noqa: E402
from test_top_routes import ROUTE_CHANGE_BUDGET, RouteRateTest, check_offered, fill_prefix  # noqa: E402

SEED = 7321

# Dense IPv4 paths: every node on the path has all 15 internal prefixes and all 16 children, and
# the stage-6 node all 16 /32 routes, so that a change copies full child and result arrays
DENSE_PATHS = ((0, 0x0A5C3E97), (1, 0x0A5C3E97), (2, 0xC6336A15), (3, 0x6410F0C2))
LAST_STAGE = 6
NIBBLE = 4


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
        for line in commands.usage_lines(self.build, counts)[:6] + commands.usage_lines(self.build, counts)[14:15]:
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

        count, mean, worst = self.runner.latency_figures(serial[0])
        self.logger.info(
            f"targets: {count} IPv4 changes of dense paths one at a time, push to completion mean {mean:.0f} "
            f"max {worst} cycles"
        )
        if worst > ROUTE_CHANGE_BUDGET:
            self.runner.fail(
                f"{count} inserts and deletes on dense IPv4 paths one at a time at 83% offered load",
                f"every change completed within {ROUTE_CHANGE_BUDGET} cycles of its push",
                f"{worst} cycles",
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
        check_offered(self, mark, "dense route changes")
        if low:
            self.runner.fail(
                "dense route changes at 83% offered load with m_axis_res_tready held high",
                "s_axis_req_tready never low",
                f"low in {low} cycles",
            )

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


def run(build, testcase, name):
    os.environ["APL_BUILD"] = build
    apl_sim.run("apl_top", "test_top_rate", build=build, seed=SEED, name=f"top_rate/{name}", testcase=testcase)


@pytest.mark.scale16
def test_top_rate_dense_scale16():
    run("scale16", ["DenseRouteRateTest"], "top_rate_dense_scale16")
