"""Top-level lookup tests"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env")]

import pyuvm  # noqa: E402
import pytest  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import lookup_stimulus as stimulus  # noqa: E402
import trie_image as trie  # noqa: E402
from apl_axi import REGISTER_RESETS, PortAbsent  # noqa: E402
from apl_backdoor import TABLE_BUCKET, TABLE_GROUP, TABLE_NEXT_HOP, TableLoader  # noqa: E402
from apl_env import AplTest  # noqa: E402
from apl_model import IPV4, IPV6  # noqa: E402

SEED = 5150

# Tables that hold each kind of model word
WORD_TABLES = {
    "root": trie.TABLE_ROOT,
    "short_a": trie.TABLE_SHORT_A,
    "short_b": trie.TABLE_SHORT_B,
    "result": trie.TABLE_RESULT,
    "group": TABLE_GROUP,
    "bucket": TABLE_BUCKET,
    "next_hop": TABLE_NEXT_HOP,
}


class LookupTest(AplTest):
    """A test with a backdoor-loaded route set"""

    async def load(self, routes):
        if getattr(self, "loader", None) is None:
            self.loader = TableLoader(self.dut, self.build.name)
        self.routes = routes
        tables = routes.tables(self.model.tables(0))
        await self.change(tables, lambda: routes.write(self.loader))
        self.logger.info(
            f"loaded {sum(len(prefixes) for prefixes in routes.routes.values())} routes, "
            f"{len(routes.next_hops)} next hops and {len(routes.groups)} groups as version "
            f"{self.model.version}"
        )

    def intend(self, request, **fields):
        """Check that the model gives the outcome a directed request was written for"""
        result = self.model.lookup(request, registers=self.scoreboard.registers)
        for name, value in fields.items():
            if getattr(result, name) != value:
                raise AssertionError(
                    f"stimulus: {request.describe()} gives {result.describe()}, "
                    f"written for {name} = {value}"
                )
        return request

    def chain_requests(self, rng):
        """One request ending on every length of both chains"""
        requests = []
        for length in range(33):
            address = stimulus.CHAIN_IPV4 ^ (1 << (31 - length)) if length < 32 else stimulus.CHAIN_IPV4
            request = stimulus.request(rng, 0, IPV4, address)
            requests.append(
                self.intend(request, reason=model.REASON_NEXT_HOP, next_hop=stimulus.CHAIN_IPV4_HOP + length)
            )
        for length in range(65):
            if length < 64:
                address = stimulus.CHAIN_IPV6 ^ (1 << (127 - length))
            else:
                address = stimulus.CHAIN_IPV6 ^ rng.getrandbits(64)
            request = stimulus.request(rng, 0, IPV6, address)
            requests.append(
                self.intend(request, reason=model.REASON_NEXT_HOP, next_hop=stimulus.CHAIN_IPV6_HOP + length)
            )
        return requests

    def miss_requests(self, rng, count):
        """Requests in VRF 1 that match no route, and requests with a bad VRF"""
        requests = []
        for family in (IPV4, IPV6):
            misses = []
            for _ in range(100 * count):
                request = stimulus.request(rng, 1, family, rng.getrandbits(model.ADDRESS_BITS[family]))
                if self.model.lookup(request).reason == model.REASON_ROUTE_MISS:
                    misses.append(request)
                if len(misses) == count:
                    break
            if len(misses) < count:
                raise AssertionError(f"stimulus: VRF 1 leaves too few route misses in family {family}")
            requests += misses
        for vrf in (self.build.vrf_count, self.build.vrf_count + 1, 1023, 1023 ^ 1):
            for family in (IPV4, IPV6):
                request = stimulus.request(rng, vrf, family, stimulus.CHAIN_IPV4)
                requests.append(self.intend(request, reason=model.REASON_BAD_VRF, next_hop=0))
        return requests

    def sparse_requests(self, rng):
        requests = []
        for vrf, family, prefix, length in self.routes.prefixes():
            if vrf == 1:
                address = stimulus.route_address(rng, family, prefix, length)
                requests.append(stimulus.request(rng, vrf, family, address))
        return requests

    async def run_requests(self, requests, load=0.83):
        self.driver.set_load(load)
        await self.send(requests)
        await self.drain()


@pyuvm.test()
class RouteLookupTest(LookupTest):
    """Both families on /0, short-A, short-B, every stage, /32 and /64, several VRFs and misses"""

    async def body(self):
        rng = random.Random(self.seed)
        await self.load(stimulus.build_route_set(self.build, rng))
        requests = self.chain_requests(rng) + self.sparse_requests(rng) + self.miss_requests(rng, 12)

        # Send in order, one at a time, then shuffled at full and offered load
        self.logger.info(f"{len(requests)} directed lookups, one at a time")
        for request in requests:
            await self.run_requests([request])
        for load in (1.0, 0.83):
            rng.shuffle(requests)
            self.logger.info(f"{len(requests)} directed lookups at {load:.0%} offered load")
            await self.run_requests(requests, load)


@pyuvm.test()
class OutcomeTest(LookupTest):
    """Next-hop entry outcomes and ECMP groups of every kind"""

    async def body(self):
        rng = random.Random(self.seed + 1)
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        requests = []

        # Check drop, trap, invalid, unwritten and out-of-range entries
        for address, index in routes.special_routes:
            entry = routes.next_hops.get(index)
            request = stimulus.request(rng, 0, IPV4, address + rng.getrandbits(8))
            if entry is not None and entry.valid:
                requests.append(self.intend(request, action=entry.action, reason=model.REASON_NEXT_HOP))
            else:
                requests.append(self.intend(request, reason=model.REASON_NEXT_HOP_INVALID, next_hop=index))

        # Hit every bucket of the valid groups, with random hash bits above the bucket
        for address, index in routes.group_routes:
            group = routes.groups.get(index) if routes.valid_group(index) else None
            buckets = len(group.buckets) if group else 64
            for bucket in range(buckets):
                flow_hash = bucket | (rng.getrandbits(16) & ~(buckets - 1) & 0xFFFF)
                request = stimulus.request(rng, 0, IPV4, address + rng.getrandbits(8), flow_hash)
                if group is None:
                    requests.append(self.intend(request, reason=model.REASON_GROUP_INVALID, ecmp=1, next_hop=0))
                else:
                    requests.append(self.intend(request, ecmp=1, next_hop=group.buckets[bucket]))
        for _ in range(16):
            address = stimulus.GROUP_IPV6 | rng.getrandbits(80)
            requests.append(self.intend(stimulus.request(rng, 0, IPV6, address), ecmp=1))

        self.logger.info(f"{len(requests)} outcome lookups")
        await self.run_requests(requests, 1.0)
        rng.shuffle(requests)
        await self.run_requests(requests)


@pyuvm.test()
class EccTest(LookupTest):
    """Double-bit errors in trie, result, bucket and next-hop words trap; single-bit errors do not"""

    async def body(self):
        rng = random.Random(self.seed + 2)
        self.rng = rng
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        base = self.model.tables()
        requests = self.chain_requests(rng) + self.sparse_requests(rng)
        for index in (0, 1):
            for bucket in range(64):
                address = stimulus.GROUP_BASE + (index << 8) + rng.getrandbits(8)
                requests.append(stimulus.request(rng, 0, IPV4, address, bucket))

        chain_v6 = stimulus.CHAIN_IPV6
        rounds = [
            (
                "stage 3 node of the IPv4 chain and stage 11 node of the IPv6 chain",
                [
                    model.word_node(0, IPV4, 3, stimulus.CHAIN_IPV4 >> 16),
                    model.word_node(0, IPV6, 11, chain_v6 >> 80),
                ],
            ),
            (
                "next hops of the IPv4 /20 route and of an ECMP member, result entry of the IPv6 /40",
                [
                    model.word_next_hop(stimulus.CHAIN_IPV4_HOP + 20),
                    model.word_next_hop(routes.groups[1].buckets[5]),
                    model.word_result(0, IPV6, chain_v6 >> 88, 40),
                ],
            ),
            (
                "root, short-A and short-B words, the descriptor of group 0 and a bucket word of group 1",
                [
                    model.word_root(0, IPV4, stimulus.CHAIN_IPV4 >> 24),
                    model.word_short_a(1, IPV6),
                    model.word_short_b(0, IPV4, stimulus.SPECIAL_BASE >> 28),
                    model.word_group(0),
                    model.word_bucket(1, 2),
                ],
            ),
        ]
        for text, words in rounds:
            # Trap every lookup that reads a word with a double-bit error
            tables = base
            for word in words:
                tables = tables.with_broken(word)
            await self.change(tables, lambda: self.corrupt(words, 2))
            traps = sum(self.model.lookup(request).reason == model.REASON_ECC for request in requests)
            if not traps:
                raise AssertionError(f"stimulus: no lookup reads the corrupted {text}")
            self.logger.info(f"double-bit errors in the {text}: {traps} of {len(requests)} lookups trap")
            await self.run_requests(requests)

            # Correct single-bit errors in the same words
            await self.change(base, lambda: self.corrupt(words, 1))
            self.logger.info(f"single-bit errors in the {text}")
            await self.run_requests(requests)

    def corrupt(self, words, bits):
        """Rewrite the device tables, then flip bits of the code words that hold the model words"""
        loader = self.loader
        routes = self.routes
        routes.write(loader)
        for word in words:
            kind, *key = word
            table = trie.node_table(key[2]) if kind == "node" else WORD_TABLES[kind]
            flips = self.rng.sample(range(loader.code_bits(table)), bits)
            if kind == "root":
                loader.corrupt_trie(table, trie.root_address(*key), flips)
            elif kind == "short_a":
                loader.corrupt_trie(table, trie.short_a_address(*key), flips)
            elif kind == "short_b":
                loader.corrupt_trie(table, trie.short_b_address(*key), flips)
            elif kind == "node":
                loader.corrupt_node(*key, flips)
            elif kind == "result":
                loader.corrupt_result(*key[:2], self.address_on(*key), flips)
            elif kind == "group":
                loader.corrupt_group(key[0], routes.groups[key[0]], flips)
            elif kind == "bucket":
                loader.corrupt_bucket(key[0], routes.groups[key[0]], key[1], flips)
            else:
                loader.corrupt_next_hop(key[0], routes.next_hops[key[0]], flips)

    def address_on(self, vrf, family, prefix, length):
        """An address whose longest match is the given prefix"""
        width = model.ADDRESS_BITS[family]
        for _ in range(1000):
            address = stimulus.route_address(self.rng, family, prefix << (width - length), length)
            match = self.model.tables().longest_match(vrf, family, address)
            if match is not None and match[0] == length:
                return address
        raise AssertionError(f"stimulus: no address ends on /{length} prefix {prefix:#x}")


@pyuvm.test()
class RandomTrafficTest(LookupTest):
    """Random lookups at 83% offered load with random output backpressure"""

    watchdog_cycles = 400000

    async def body(self):
        rng = random.Random(self.seed + 3)
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        mix = stimulus.TrafficMix(self.build, routes, self.seed + 4)
        scale = 1 if self.build.name == "small" else 0.5
        phases = [
            ("83% load, random backpressure", 0.83, 0.7, 12000),
            ("83% load, output ready", 0.83, 1, 6000),
            ("back-to-back, output ready", 1.0, 1, 3000),
            ("83% load, heavy backpressure", 0.83, 0.25, 3000),
        ]
        figures = self.scoreboard.figures
        for name, load, ready, count in phases:
            count = int(count * scale)
            before_low = figures.tready_low_while_ready
            before_idle = figures.idle_results
            start = self.cycle
            self.consumer.set_ready(ready)
            self.driver.set_load(load)
            await self.send(generator=mix, count=count)
            await self.drain()
            low = figures.tready_low_while_ready - before_low
            self.logger.info(
                f"{name}: {count} lookups in {self.cycle - start} cycles, "
                f"{figures.idle_results - before_idle} with the output idle, "
                f"tready low while ready in {low} cycles, lost {figures.lost}, mismatches {figures.mismatches}"
            )
            if low:
                raise AssertionError(f"{name}: s_axis_req_tready low in {low} cycles with the output ready")
        if figures.max_credits_out != self.build.output_fifo_depth:
            raise AssertionError(
                f"backpressure never took every credit (A(t) - L(t) at most {figures.max_credits_out})"
            )
        for family in (IPV4, IPV6):
            if figures.idle_latency.get(family) != (self.build.lookup_latency,) * 2:
                raise AssertionError(f"latency with the output idle: {figures.idle_latency}")


@pyuvm.test()
class ResetTest(LookupTest):
    """Resets in mid-traffic and in mid-init, from random initial state, then a request in cycle 0"""

    watchdog_cycles = 200000
    checks_reset_rules = True

    async def body(self):
        rng = random.Random(self.seed + 5)
        routes = stimulus.build_route_set(self.build, rng)
        mix = stimulus.TrafficMix(self.build, routes, self.seed + 6)
        scoreboard = self.scoreboard
        init_depth = self.build.init_depth
        await self.load(routes)
        self.consumer.set_ready(0.7)

        for round_number, (length, in_init) in enumerate(((3, False), (1, False), (5, True))):
            # Reset in mid-traffic, with a request waiting to be offered in cycle 0
            self.driver.set_load(0.83)
            traffic = self.start_traffic(mix)
            await self.cycles(rng.randint(600, 1500))
            self.driver.set_load(1.0)
            in_flight = scoreboard.in_flight
            await self.reset(length)
            if in_init:
                await self.cycles(rng.randint(50, init_depth // 2))
                self.logger.info(f"reset again in cycle {scoreboard.since_reset} of init")
                await self.reset(length)
            self.logger.info(f"round {round_number}: reset for {length} cycles with {in_flight} lookups in flight")
            await self.wait_init()
            await self.cycles(2)
            if scoreboard.first_offer != 0:
                raise AssertionError(f"stimulus: first request offered in cycle {scoreboard.first_offer}")
            if scoreboard.first_accept != init_depth + 1:
                scoreboard.reset_errors.append(
                    f"request offered from cycle 0 accepted in cycle {scoreboard.first_accept}, "
                    f"expected {init_depth + 1}"
                )
            self.logger.info(
                f"round {round_number}: request offered in cycle 0 accepted in cycle {scoreboard.first_accept}"
            )

            # Check lookups against the empty tables, then reload
            self.driver.set_load(0.83)
            await self.cycles(400)
            await self.stop_traffic(traffic)
            await self.drain()
            checked = scoreboard.figures.checked
            await self.load(routes)
            await self.run_requests([mix() for _ in range(400)])
            if scoreboard.figures.checked - checked < 400:
                raise AssertionError("lookups after reload were not all checked")


@pyuvm.test()
class RegisterActionTest(LookupTest):
    """Miss actions and default ACL actions set through AXI4-Lite, with lookups in flight"""

    async def body(self):
        rng = random.Random(self.seed + 7)
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        try:
            await self.env.registers.probe()
        except PortAbsent as error:
            raise AssertionError(f"cannot set MISS_ACTION or ACL_DEFAULT_ACTION: {error}") from error
        latency = await self.env.registers.read("BUILD_LATENCY")
        if latency != self.build.lookup_latency:
            raise AssertionError(f"BUILD_LATENCY reads {latency}")

        self.words = dict(REGISTER_RESETS)
        mix = stimulus.TrafficMix(self.build, routes, self.seed + 8, bad_vrf=0.15)
        settings = [
            ("MISS_ACTION", model.ACTION_FORWARD),
            ("MISS_DATA", 0x12345678),
            ("MISS_ACTION", model.ACTION_TRAP),
            ("MISS_ACTION", 3),
            ("MISS_DATA", 0xCAFEF00D),
            ("ACL_DEFAULT_INDEX", 0x2ABC0123),
            ("ACL_DEFAULT_ACTION", model.ACL_DENY | 0xC),
            ("ACL_DEFAULT_ACTION", model.ACL_TRAP | 0x4),
            ("ACL_DEFAULT_ACTION", model.ACL_REDIRECT | 0x8 | (150 << 16)),
            ("ACL_DEFAULT_ACTION", model.ACL_REDIRECT | (stimulus.HOP_INVALID << 16)),
            ("ACL_DEFAULT_ACTION", model.ACL_PERMIT | 0x8),
            ("MISS_ACTION", model.ACTION_DROP),
        ]
        self.driver.set_load(0.83)
        traffic = self.start_traffic(mix)
        for name, value in settings:
            await self.write_register(name, value)
            await self.cycles(300)
        await self.stop_traffic(traffic)

    async def write_register(self, name, value):
        issued = self.cycle
        await self.env.registers.write(name, value)
        if not (name == "MISS_ACTION" and value & 3 == 3):
            self.words[name] = value
        registers = model.Registers.from_words(
            self.words["MISS_ACTION"],
            self.words["MISS_DATA"],
            self.words["ACL_DEFAULT_ACTION"],
            self.words["ACL_DEFAULT_INDEX"],
        )
        self.scoreboard.register_written(registers, issued, self.cycle)
        self.logger.info(f"{name} = {value:#x} written in cycles {issued} to {self.cycle}")


@pyuvm.test()
class CommandTest(LookupTest):
    """Nop, fence and an unknown opcode through the command and completion windows, with lookups running"""

    async def body(self):
        rng = random.Random(self.seed + 9)
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        registers = self.env.registers
        try:
            await registers.probe()
        except PortAbsent as error:
            raise AssertionError(f"cannot read CPL_COUNT: {error}") from error

        mix = stimulus.TrafficMix(self.build, routes, self.seed + 10)
        commands = [model.Command(opcode) for opcode in (model.OP_NOP, model.OP_FENCE, 0x7F, 0x02)] * 3
        self.driver.set_load(0.83)
        traffic = self.start_traffic(mix)
        for seq, command in enumerate(commands):
            # Push, wait for the completion to be counted, then pop it
            if await registers.read("CMD_NEXT_SEQ") != seq:
                raise AssertionError(f"CMD_NEXT_SEQ is not {seq} before push {seq}")
            number = self.scoreboard.command_pushed(self.cycle)
            response = await self.env.commands.push(command)
            if response != 0:
                raise AssertionError(f"descriptor push answered with response {response}")
            for _ in range(200):
                if await registers.read("CPL_COUNT"):
                    break
            else:
                raise AssertionError(f"no completion for command {seq}")
            counted = self.cycle
            completion, response = await self.env.commands.pop()
            expected = self.model.execute(command, completion.status)
            self.scoreboard.command_completed(number, counted)
            self.logger.info(
                f"command {seq} opcode {command.opcode:#04x}: status {completion.status}, expected {expected}"
            )
            fields = (completion.seq, completion.opcode, completion.status, completion.ecc, completion.data)
            if response != 0 or fields != (seq, command.opcode, expected, 0, 0) or completion.reserved:
                raise AssertionError(f"completion {completion} with response {response} for command {seq}")
        await self.stop_traffic(traffic)
        if await registers.read("CPL_COUNT") != 0:
            raise AssertionError("CPL_COUNT is not 0 after every completion was read")


def run(build, testcase=None):
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top",
        "test_top_lookup",
        build=build,
        seed=SEED,
        name=f"top_lookup/top_lookup_{build}",
        testcase=testcase,
    )


def test_top_lookup_small():
    run("small")


@pytest.mark.scale16
@pytest.mark.parametrize("build", ["scale16"])
def test_top_lookup_builds(build):
    run(build, testcase=["OutcomeTest", "RandomTrafficTest"])
