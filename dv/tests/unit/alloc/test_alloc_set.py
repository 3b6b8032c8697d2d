"""Allocator set of one build: reset counts, the path from deferred free back to each allocator,
Pending while a free is held, released rule IDs and injection steering"""

import collections
import os

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import alloc_sim
from buddy_model import FULL, OK, PENDING

STAGES = 14
RESULT = 14
POOL = 15
RULE = 16
EXT_FIRST = 17
DEFERRED_DEPTH = 64
CLIENTS = 32
# Every allocator id but the rule IDs', which leave through their own port
BLOCK_CLIENTS = [client for client in range(CLIENTS) if client != RULE]
COUNT_BITS = 20

# Table depths of each build, from the table of depths in the specification
BUILDS = {
    "small": dict(nodes=[64] * 14, result=512, groups=16, extension=64),
    "scale16": dict(
        nodes=[1024] * 4 + [8192, 2048] + [1024] * 4 + [2048] + [1024] * 3, result=16384, groups=256,
        extension=256,
    ),
    "default": dict(
        nodes=[16384] * 4 + [131072, 32768] + [16384] * 4 + [32768] + [16384] * 3,
        result=262144,
        groups=4096,
        extension=4096,
    ),
}


def geometry(build):
    """(units, smallest class, largest class) of each allocator"""
    sizes = BUILDS[build]
    shapes = [(depth, 0, 4) for depth in sizes["nodes"]]
    shapes.append((sizes["result"], 0, 5))
    shapes.append(((sizes["groups"] + 8) * 32 >> 3, 3, 5))
    shapes.append(None)
    shapes += [(sizes["extension"], 0, 4)] * (CLIENTS - EXT_FIRST)
    return shapes


class Bench:
    def __init__(self, dut, build):
        self.dut = dut
        self.log = dut._log
        self.build = build
        self.shapes = geometry(build)
        self.watchdog = alloc_sim.Watchdog(200_000)
        self.cycle = 0
        self.reset_low = True
        self.in_reset = True
        self.requests = {}
        self.grants = {}
        self.filing = collections.deque()
        self.current = 0
        self.busy = 0
        self.rule_ready = 1
        self.inject = None
        self.injected = False
        self.released_rules = []
        self.events = []
        self.lost = collections.Counter()
        for signal in (
            "alloc_valid", "alloc_size", "alloc_reserve", "client_free_valid", "client_free_addr",
            "client_free_size", "current", "busy", "free_valid", "free_allocator", "free_addr",
            "free_size", "free_epoch", "rule_release_ready", "inject_valid", "inject_bits",
            "inject_target", "inject_addr",
        ):
            getattr(dut, signal).value = 0
        dut.rst_n.value = 0

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.watchdog.tick()
        if not self.in_reset:
            self.observe()
        self.drive()
        await ReadOnly()
        if not self.in_reset:
            self.take()

    def drive(self):
        dut = self.dut
        dut.rst_n.value = int(not self.reset_low)
        valid = 0
        sizes = 0
        for client, size_class in self.requests.items():
            valid |= 1 << client
            sizes |= size_class << (3 * client)
        dut.alloc_valid.value = valid
        dut.alloc_size.value = sizes
        dut.current.value = self.current
        dut.busy.value = self.busy
        if self.filing:
            allocator, addr, size_class = self.filing[0]
            dut.free_valid.value = 1
            dut.free_allocator.value = allocator
            dut.free_addr.value = addr
            dut.free_size.value = size_class
            dut.free_epoch.value = self.current
        else:
            dut.free_valid.value = 0
        dut.rule_release_ready.value = self.rule_ready
        dut.inject_valid.value = int(self.inject is not None)
        if self.inject is not None:
            target, size_class, word = self.inject
            dut.inject_target.value = target
            dut.inject_addr.value = (size_class << 17) | word
            dut.inject_bits.value = 2

    def observe(self):
        dut = self.dut
        grant_valid = int(dut.grant_valid.value)
        status = int(dut.grant_status.value)
        addr = int(dut.grant_addr.value)
        for client in range(CLIENTS):
            if grant_valid >> client & 1:
                self.grants[client] = (
                    (status >> (2 * client)) & 3,
                    (addr >> (20 * client)) & 0xFFFFF,
                    int(dut.grant_reserve.value) >> client & 1,
                )
        errors = int(dut.error_valid.value)
        if errors:
            self.events.append((errors, int(dut.error_double.value), int(dut.error_addr.value)))
        lost = int(dut.alloc_lost.value)
        for client in range(CLIENTS):
            if lost >> client & 1:
                self.lost[client] += 1
        if self.injected:
            self.inject = None
            self.injected = False
        if self.inject is not None and int(dut.inject_done.value):
            assert int(dut.inject_owned.value) and not int(dut.inject_skipped.value)
            self.injected = True

    def take(self):
        dut = self.dut
        ready = int(dut.alloc_ready.value)
        for client in list(self.requests):
            if ready >> client & 1:
                del self.requests[client]
        if self.filing and int(dut.free_ready.value):
            self.filing.popleft()
        if int(dut.rule_release_valid.value) and self.rule_ready:
            self.released_rules.append(int(dut.rule_release_id.value))

    def counts(self, client):
        value = int(self.dut.free_count.value) >> (client * 6 * COUNT_BITS)
        mask = (1 << COUNT_BITS) - 1
        return [(value >> (COUNT_BITS * size_class)) & mask for size_class in range(6)]

    def reset_counts(self, client):
        units, smallest, largest = self.shapes[client]
        counts = [0] * 6
        counts[largest] = units >> (largest - smallest)
        return counts

    async def reset(self):
        self.reset_low = True
        self.in_reset = True
        for _ in range(3):
            await self.step()
        self.reset_low = False
        await self.step()
        self.in_reset = False
        init = 0
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                return init
            init += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def allocate(self, requests):
        """Ask several allocators at once, and return their grants by client"""
        self.grants = {}
        self.requests = dict(requests)
        while len(self.grants) < len(requests):
            await self.step()
        return dict(self.grants)


def start(dut):
    alloc_sim.start_clock(dut)
    return Bench(dut, os.environ["APL_BUILD"])


@cocotb.test()
async def reset_counts(dut):
    """Init length and the free counts after reset, allocator by allocator"""
    bench = start(dut)
    init = await bench.reset()
    # The set registers the flag it gathers from its allocators, one cycle after the longest sweep
    longest = 1 + max(
        sum(-(-(units >> order) // 64) for order in range(largest - smallest + 1))
        for units, smallest, largest in (bench.shapes[client] for client in BLOCK_CLIENTS)
    )
    assert init == longest, f"init_done after {init} cycles, expected {longest}"
    for client in BLOCK_CLIENTS:
        assert bench.counts(client) == bench.reset_counts(client), f"allocator {client} counts"
    assert bench.counts(RULE) == [0] * 6, "the rule IDs have free counts"
    bench.log.info(f"{bench.build}: init_done in cycle {init}, reset counts of {len(BLOCK_CLIENTS)} "
                   f"allocators match")


@cocotb.test()
async def release_through_epochs(dut):
    """Blocks filed under a busy epoch return to their own allocators once it drains"""
    bench = start(dut)
    await bench.reset()

    # Take the lowest smallest block of every allocator
    grants = await bench.allocate({client: bench.shapes[client][1] for client in BLOCK_CLIENTS})
    for client, (status, addr, _) in grants.items():
        assert status == OK and addr == 0, f"allocator {client} granted {status} at {addr:#x}"

    # File them and one rule ID under epoch 0 while a lookup of epoch 0 is in flight
    bench.busy = 0b0001
    bench.rule_ready = 0
    for client in BLOCK_CLIENTS:
        bench.filing.append((client, 0, bench.shapes[client][1]))
    bench.filing.append((RULE, 77, 0))
    while bench.filing:
        await bench.step()
    await bench.step()
    filed = len(BLOCK_CLIENTS) + 1
    assert int(dut.deferred_level.value) == filed and int(dut.frees_pending.value) == 1
    assert int(dut.ext_frees_pending.value) == (1 << (CLIENTS - EXT_FIRST)) - 1
    assert int(dut.epoch_can_advance.value) == 1
    bench.current = 1
    await bench.run(40)
    assert int(dut.deferred_level.value) == filed, "free released while epoch 0 was busy"

    # Drain epoch 0 and let everything back, holding the rule ID for a while
    bench.busy = 0
    await bench.run(200)
    assert int(dut.deferred_level.value) == 1, "rule ID should hold the head"
    bench.rule_ready = 1
    await bench.run(20)
    assert bench.released_rules == [77]
    assert int(dut.deferred_level.value) == 0 and int(dut.frees_pending.value) == 0
    assert int(dut.ext_frees_pending.value) == 0
    for client in BLOCK_CLIENTS:
        assert bench.counts(client) == bench.reset_counts(client), f"allocator {client} counts"
    bench.log.info(f"{bench.build}: {len(BLOCK_CLIENTS)} blocks and rule 77 released after epoch 0 "
                   f"drained, counts back at reset values")


@cocotb.test()
async def queue_full_behind_rule_release(dut):
    """A rule ID held at the head fills the deferred-free queue, and every entry leaves in order"""
    bench = start(dut)
    await bench.reset()

    # File a few rule IDs under epoch 0 while the ACL engine refuses releases
    bench.rule_ready = 0
    filed = [100 + index for index in range(DEFERRED_DEPTH + 1)]
    for rule_id in filed[:8]:
        bench.filing.append((RULE, rule_id, 0))
    while bench.filing:
        await bench.step()

    # File the rest under epoch 1 until the queue is full and one more waits
    # The epoch moves only while no free waits, as the commit sequencer guarantees.
    bench.current = 1
    for rule_id in filed[8:]:
        bench.filing.append((RULE, rule_id, 0))
    while len(bench.filing) > 1:
        await bench.step()
    await bench.run(20)
    assert int(dut.deferred_level.value) == DEFERRED_DEPTH, "queue should be full"
    assert len(bench.filing) == 1 and int(dut.free_ready.value) == 0, "last free should wait"

    # Release epoch 0, then epoch 1 once the last rule ID is in, and check the order
    bench.rule_ready = 1
    while bench.filing:
        await bench.step()
    bench.current = 2
    while int(dut.frees_pending.value):
        await bench.step()
    await bench.run(10)
    assert bench.released_rules == filed, "rule IDs released out of filing order"
    bench.log.info(f"{bench.build}: {DEFERRED_DEPTH} frees held full behind a rule ID, "
                   f"{len(filed)} released in filing order")


@cocotb.test()
async def pending_while_held(dut):
    """An allocation that only a held free can serve is Pending, then Ok once it is released"""
    bench = start(dut)
    await bench.reset()
    units, smallest, largest = bench.shapes[POOL]
    blocks = units >> (largest - smallest)

    # Fill the pool up to its reserve
    taken = []
    for _ in range(blocks - 1):
        grants = await bench.allocate({POOL: largest})
        assert grants[POOL][0] == OK and not grants[POOL][2]
        taken.append(grants[POOL][1])
    grants = await bench.allocate({POOL: largest})
    assert grants[POOL][0] == FULL

    # Hold one free under a busy epoch
    bench.busy = 0b0001
    bench.filing.append((POOL, taken[3], largest))
    while bench.filing:
        await bench.step()
    bench.current = 1
    await bench.step()
    grants = await bench.allocate({POOL: largest})
    assert grants[POOL][0] == PENDING, "allocation not Pending while its free is held"
    bench.busy = 0
    await bench.run(10)
    grants = await bench.allocate({POOL: largest})
    assert grants[POOL][0] == OK and grants[POOL][1] == taken[3]
    bench.log.info(f"{bench.build}: pool of {blocks} groups full, Pending while a free was held, "
                   f"then the same block granted")


@cocotb.test()
async def grant_during_release(dut):
    """An allocation that meets the release of the only block that can serve it, at every offset
    from before the release leaves the queue to after it is back, is Pending or Ok, never Full"""
    bench = start(dut)
    await bench.reset()
    units, smallest, largest = bench.shapes[POOL]
    blocks = units >> (largest - smallest)

    # Fill the pool up to its reserve, the last largest block but one in smallest blocks
    for _ in range(blocks - 2):
        grants = await bench.allocate({POOL: largest})
        assert grants[POOL][0] == OK
    pieces = []
    for _ in range(1 << (largest - smallest)):
        grants = await bench.allocate({POOL: smallest})
        assert grants[POOL][0] == OK
        pieces.append(grants[POOL][1])
    grants = await bench.allocate({POOL: smallest})
    assert grants[POOL][0] == FULL, "pool not full up to its reserve"
    held = pieces[-1]

    # Offer a smallest block, which only the held one can give, around its release
    window = 2 * (largest - smallest + 1) + 6
    for offset in range(-3, window):
        bench.busy = 0b0001
        bench.current = 0
        bench.filing.append((POOL, held, smallest))
        while bench.filing:
            await bench.step()
        bench.current = 1
        await bench.run(2)
        bench.grants = {}
        if offset < 0:
            bench.requests = {POOL: smallest}
            await bench.run(-offset)
            bench.busy = 0
        else:
            bench.busy = 0
            await bench.run(offset)
            bench.requests = {POOL: smallest}
        while POOL not in bench.grants:
            await bench.step()
        status, addr, _ = bench.grants[POOL]
        statuses = [status]
        while status == PENDING:
            status, addr, _ = (await bench.allocate({POOL: smallest}))[POOL]
            statuses.append(status)
        assert status == OK, f"offset {offset}: grants {statuses}"
        assert addr == held, f"offset {offset}: granted {addr:#x}, expected {held:#x}"
        bench.log.info(f"{bench.build}: offset {offset:3d}: grants {statuses}")
    bench.log.info(f"{bench.build}: no Full while the only usable block was being released")


@cocotb.test()
async def injection_steering(dut):
    """An injected double error reaches only its target allocator"""
    bench = start(dut)
    await bench.reset()
    bench.inject = (RESULT, 5, 0)
    while bench.inject is not None:
        await bench.step()
    grants = await bench.allocate({RESULT: 5, 0: 4})
    await bench.run(10)
    assert bench.events, "no error event"
    errors, double, addr = bench.events[0]
    assert errors == 1 << RESULT and double == 1 << RESULT and addr == 5 << 17
    assert dict(bench.lost) == {RESULT: 1}
    units = bench.shapes[RESULT][0]
    if units >> 5 > 64:
        assert grants[RESULT][0] == OK and grants[RESULT][1] == 64 << 5
    assert grants[0][0] == OK and grants[0][1] == 0
    bench.log.info(
        f"{bench.build}: double error in result allocator word {{5, 0}} logged by it alone"
    )


@cocotb.test()
async def extension_injection(dut):
    """An injected double error in an extension bank allocator is logged by it alone"""
    bench = start(dut)
    await bench.reset()
    target = CLIENTS - 1
    bench.inject = (target, 4, 0)
    while bench.inject is not None:
        await bench.step()
    grants = await bench.allocate({target: 4})
    await bench.run(10)
    assert bench.events, "no error event"
    errors, double, addr = bench.events[0]
    assert errors == 1 << target and double == 1 << target and addr == 4 << 17
    assert dict(bench.lost) == {target: 1}
    assert grants[target][0] in (OK, FULL)
    bench.log.info(f"{bench.build}: double error in allocator {target} word {{4, 0}} logged by it alone")


@cocotb.test()
async def release_drain_rate(dut):
    """Releasable frees for different idle allocators leave the deferred-free queue one per cycle"""
    bench = start(dut)
    await bench.reset()
    clients = [0, 1, RESULT]
    grants = await bench.allocate({client: bench.shapes[client][1] for client in clients})
    assert all(status == OK for status, _, _ in grants.values())
    await bench.run(20)

    # File one block per allocator under a busy epoch, then drain the epoch
    bench.busy = 0b0001
    for client in clients:
        bench.filing.append((client, grants[client][1], bench.shapes[client][1]))
    while bench.filing:
        await bench.step()
    bench.current = 1
    await bench.run(5)
    assert int(dut.deferred_level.value) == len(clients)
    bench.busy = 0
    levels = [len(clients)]
    while levels[-1] and len(levels) < 100:
        await bench.step()
        levels.append(int(dut.deferred_level.value))
    drops = [index for index in range(1, len(levels)) if levels[index] < levels[index - 1]]
    assert levels[-1] == 0, f"deferred-free queue not drained: {levels}"
    assert drops == list(range(drops[0], drops[0] + len(clients))), f"queue levels {levels}"
    await bench.run(40)
    for client in clients:
        assert bench.counts(client) == bench.reset_counts(client), f"allocator {client} counts"
    bench.log.info(f"{bench.build}: {len(clients)} releases left the queue in consecutive cycles")


@pytest.mark.parametrize("build", ["small", "default"])
def test_alloc_set(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    alloc_sim.run(
        "apl_alloc_set_tb", "test_alloc_set", "apl_alloc_set_tb.sv", name=f"alloc_set_{build}",
        build=build, seed=31,
    )
