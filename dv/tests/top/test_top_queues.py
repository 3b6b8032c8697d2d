"""Top-level full command, completion and dispatcher queues"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402
from cocotb.triggers import Event  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from acl_stimulus import rule_delete  # noqa: E402
from route_commands import insert, next_hop  # noqa: E402
from test_top_routes import RouteTest  # noqa: E402

SEED = 7321
COMMAND_QUEUE_DEPTH = 32
COMPLETION_QUEUE_DEPTH = 64
OWN_QUEUE_DEPTH = 4
ABSENT_RULE = 5
HOLD_CYCLES = 600


class HeldRunner(commands.CommandRunner):
    """Command runner whose completion reads can be stopped"""

    def __init__(self, test, window, previous):
        super().__init__(test, window)
        self.next_seq = previous.next_seq
        self.cases = previous.cases
        self.statuses = previous.statuses
        self.reading = Event()
        self.reading.set()

    async def _poll(self):
        while True:
            await self.reading.wait()
            if not self.open:
                self.wake_poller.clear()
                await self.wake_poller.wait()
                continue
            count = await self.registers.read("CPL_COUNT")
            counted = self.test.cycle
            for _ in range(count):
                completion, response = await self.commands.pop()
                self._complete(completion, response, counted)


@pyuvm.test()
class QueueFillTest(RouteTest):
    """Completion reads stop until the completion, own and command queues are full, then resume"""

    seed_offset = 90
    window = 160

    async def scenario(self):
        rng = self.rng
        runner = self.hold_completions()
        registers = self.env.registers
        pool = stimulus.PrefixPool(rng, range(self.build.vrf_count), families=(model.IPV4,))
        routes = list(dict.fromkeys(pool.prefix() for _ in range(64)))
        self.traffic.heat(routes)

        # Fill the completion queue with reads stopped
        self.logger.info(f"completion reads stopped, filling the {COMPLETION_QUEUE_DEPTH}-record completion queue")
        runner.reading.clear()
        fill = [next_hop(index) for index in stimulus.FRESH_HOPS][: COMPLETION_QUEUE_DEPTH // 2]
        fill += [insert(*route, rng.choice(stimulus.FORWARD_HOPS)) for route in routes[: COMPLETION_QUEUE_DEPTH // 2]]
        rng.shuffle(fill)
        for command in fill:
            runner.submit(command)
        await self.until_register("CPL_COUNT", COMPLETION_QUEUE_DEPTH)

        # Hold one command in each engine, then fill the dispatcher's queue and the command queue
        behind = [insert(*routes[-1], 1), next_hop(stimulus.FRESH_HOPS[-1]), rule_delete(ABSENT_RULE)]
        behind += [model.Command(model.OP_NOP)] * (OWN_QUEUE_DEPTH + 1)
        behind += [next_hop(rng.choice(stimulus.FRESH_HOPS)) for _ in range(COMMAND_QUEUE_DEPTH)]
        self.logger.info(f"{len(behind)} commands behind the full completion queue")
        for command in behind:
            runner.submit(command)
        await self.until_register("CMD_SPACE", 0)
        while runner.waiting:
            await self.cycles(10)

        # Keep every queue full under lookups
        self.logger.info(f"every queue full from cycle {self.cycle}, holding {HOLD_CYCLES} cycles")
        await self.cycles(HOLD_CYCLES)
        held = {name: await registers.read(name) for name in ("CPL_COUNT", "CMD_SPACE")}
        if held != {"CPL_COUNT": COMPLETION_QUEUE_DEPTH, "CMD_SPACE": 0}:
            runner.fail(
                f"hold completion reads {HOLD_CYCLES} cycles with {len(fill) + len(behind)} commands pushed",
                f"CPL_COUNT {COMPLETION_QUEUE_DEPTH} and CMD_SPACE 0",
                f"CPL_COUNT {held['CPL_COUNT']} and CMD_SPACE {held['CMD_SPACE']}",
            )

        # Resume reads and check every completion in order
        self.logger.info("completion reads resumed")
        runner.reading.set()
        runner.wake_poller.set()
        await runner.settle()
        self.logger.info(f"{len(fill) + len(behind)} commands completed in order: {runner.status_summary()}")

    def hold_completions(self):
        """Swap in a runner whose completion reads can be stopped"""
        for task in self.runner.tasks:
            task.cancel()
        self.runner = HeldRunner(self, self.window, self.runner)
        self.runner.start()
        return self.runner

    async def until_register(self, name, value, limit=20000):
        start = self.cycle
        while await self.env.registers.read(name) != value:
            if self.cycle - start > limit:
                raise AssertionError(f"{name} did not reach {value} within {limit} cycles")
            await self.cycles(20)
        self.logger.info(f"{name} reads {value} in cycle {self.cycle}")


def test_top_queues_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_queues",
        build="small",
        seed=SEED,
        name="top_queues/top_queues_small",
        testcase=["QueueFillTest"],
    )
