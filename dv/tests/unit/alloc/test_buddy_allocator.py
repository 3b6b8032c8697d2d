"""Buddy allocator against the reference model, with the bound checkers on"""

import collections
import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import alloc_sim
from buddy_model import FULL, OK, PENDING, STATUS_NAMES, BuddyModel

# Allocator shapes: the small build's banks, a node bank whose bitmaps sit in RAM macros, and the
# default build's result table (two summary levels) and bucket pool (partial words)
CONFIGS = {
    "node_small": dict(UNITS=64, MIN_CLASS=0, MAX_ORDER=4, ADDR_W=6),
    "result_small": dict(UNITS=512, MIN_CLASS=0, MAX_ORDER=5, ADDR_W=9),
    "pool_small": dict(UNITS=96, MIN_CLASS=3, MAX_ORDER=2, ADDR_W=10),
    "node_ram": dict(UNITS=16384, MIN_CLASS=0, MAX_ORDER=4, ADDR_W=17),
    "result_default": dict(UNITS=262144, MIN_CLASS=0, MAX_ORDER=5, ADDR_W=18),
    "pool_default": dict(UNITS=16416, MIN_CLASS=3, MAX_ORDER=2, ADDR_W=18),
}

# Latencies the allocator is built for, in cycles after the handshake. A free reads and then
# writes one bitmap word per order from its own order up, and a split does the same for the
# orders below the block it found.
GRANT_LATENCY = 5
REFUSE_LATENCY = 2
# The allocator registers its claim, so owned answers one cycle after the request
OWNED_LATENCY = 1
ALLOC_CYCLES_WHOLE = 6


def free_cycles(bench, size_class):
    return 2 * (bench.max_class - size_class + 1) + 2


def alloc_cycles(bench, size_class):
    return ALLOC_CYCLES_WHOLE + 1 + 2 * (bench.max_class - size_class)

SOURCE_ALLOCATOR = 3
COUNT_BITS = 20
SEED = 4242


def unpack_counts(value):
    mask = (1 << COUNT_BITS) - 1
    return [(value >> (COUNT_BITS * size_class)) & mask for size_class in range(6)]


class Bench:
    """Drives the four request ports on falling edges, takes the handshakes after the inputs
    settle, and scores grants, errors and counts against the model in handshake order."""

    def __init__(self, dut, name, config, seed):
        self.dut = dut
        self.log = dut._log
        self.name = name
        self.units = config["UNITS"]
        self.min_class = config["MIN_CLASS"]
        self.max_order = config["MAX_ORDER"]
        self.max_class = self.min_class + self.max_order
        self.rng = random.Random(seed)
        self.watchdog = alloc_sim.Watchdog(2_000_000)
        self.cycle = 0
        self.offers = dict.fromkeys(("alloc", "free", "release", "inject"))
        self.frees_pending = 0
        self.latency = collections.defaultdict(collections.Counter)
        self.stats = collections.Counter()
        self.busy_run = 0
        self.last_accept = None
        self.reset_low = True
        self.inject_closing = False
        self.inject_cycles = 0
        self.reset_model()
        dut.rst_n.value = 0
        for signal in (
            "alloc_valid", "alloc_size", "alloc_reserve", "free_valid", "free_addr", "free_size",
            "frees_pending", "release_valid", "release_addr", "release_size", "inject_valid",
            "inject_flips", "inject_lane", "inject_table", "inject_allocator", "inject_addr",
        ):
            getattr(dut, signal).value = 0

    def reset_model(self):
        self.model = BuddyModel(self.units, self.min_class, self.max_order)
        self.expect_grant = None
        self.expect_events = collections.deque()
        self.owned = {}
        self.owned_units = set()
        self.last_grant = None

    # Clock and reset

    async def reset(self, cycles=3):
        """Reset, keeping an allocation offer standing, and wait for the init sweep. Returns
        the number of cycles before init_done, counting from cycle 0 after reset."""
        dut = self.dut
        self.reset_low = True
        for index in range(cycles):
            await self.step()
            if index:
                for port in ("alloc_ready", "free_ready", "release_ready", "grant_valid"):
                    assert int(getattr(dut, port).value) == 0, f"{port} high in reset"
            else:
                # Forget what was in flight once the reset is driven
                self.reset_model()
                for port in ("free", "release", "inject"):
                    self.offers[port] = None
                self.inject_closing = False
        self.reset_low = False
        await self.step()
        init = 0
        while True:
            await self.step()
            if int(dut.init_done.value):
                break
            assert self.expect_grant is None, "request taken before init_done"
            init += 1
        self.log.info(f"{self.name}: init_done first high in cycle {init} after reset")
        return init

    async def step(self, policy=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.watchdog.tick()
        self.check_outputs()
        if policy:
            policy()
        self.drive()
        await ReadOnly()
        self.take_handshakes()

    def drive(self):
        dut = self.dut
        dut.rst_n.value = int(not self.reset_low)
        alloc = self.offers["alloc"]
        dut.alloc_valid.value = int(alloc is not None)
        if alloc is not None:
            dut.alloc_size.value, dut.alloc_reserve.value = alloc
        free = self.offers["free"]
        dut.free_valid.value = int(free is not None)
        if free is not None:
            dut.free_addr.value, dut.free_size.value = free
        release = self.offers["release"]
        dut.release_valid.value = int(release is not None)
        if release is not None:
            dut.release_addr.value, dut.release_size.value = release
        inject = self.offers["inject"]
        dut.inject_valid.value = int(inject is not None)
        self.inject_cycles = self.inject_cycles + 1 if inject is not None else 0
        if inject is not None:
            dut.inject_addr.value = (inject["class"] << 17) | inject["word"]
            dut.inject_flips.value = 2 if inject["double"] else 1
            dut.inject_lane.value = inject.get("lane", 0)
            dut.inject_table.value = inject.get("table", 0)
            dut.inject_allocator.value = inject.get("allocator", 1)
        dut.frees_pending.value = self.frees_pending

    # Scoring

    def check_counts(self):
        counts = unpack_counts(int(self.dut.free_count.value))
        assert counts == self.model.class_counts(), (
            f"free counts {counts}, model {self.model.class_counts()}"
        )

    def check_outputs(self):
        dut = self.dut

        # Hold an injection through its done cycle, as the register block does
        if self.inject_closing:
            self.offers["inject"] = None
            self.inject_closing = False

        # Grants
        if int(dut.grant_valid.value):
            expect = self.expect_grant
            assert expect is not None, "grant with no request"
            status = int(dut.grant_status.value)
            latency = self.cycle - expect["cycle"]
            assert status == expect["status"], (
                f"grant {STATUS_NAMES.get(status, status)}, model {STATUS_NAMES[expect['status']]}"
            )
            reserve = int(dut.grant_reserve.value)
            addr = int(dut.grant_addr.value) if status == OK else None
            if status == OK:
                assert addr == expect["addr"], f"grant at {addr:#x}, model {expect['addr']:#x}"
                assert reserve == expect["reserve"], "grant_reserve differs from the model"
                self.take_ownership(addr, expect["size"])
                self.latency["grant"][latency] += 1
            else:
                self.latency["refuse"][latency] += 1
            self.stats[STATUS_NAMES[status]] += 1
            self.last_grant = (status, addr, reserve, latency)
            self.expect_grant = None

        # Error events
        if int(dut.error_valid.value):
            assert self.expect_events, f"unexpected error event {int(dut.error_addr.value):#x}"
            size_class, word, double = self.expect_events.popleft()
            got = int(dut.error_addr.value)
            assert int(dut.error_source.value) == SOURCE_ALLOCATOR, "error source"
            assert got == (size_class << 17) | word, (
                f"error at {got:#x}, model class {size_class} word {word}"
            )
            assert int(dut.error_double.value) == int(double), "error kind differs"
            assert int(dut.word_lost.value) == int(double), "word_lost differs"
            self.stats["double events" if double else "single events"] += 1
        else:
            assert int(dut.word_lost.value) == 0, "word_lost without an event"

        # Injections take effect atomically, so score them when done
        if int(dut.inject_done.value):
            inject = self.offers["inject"]
            assert inject is not None and not self.inject_closing, "injection done with none asked"
            assert int(dut.inject_skipped.value) == 0, "allocator injection skipped"
            applied = self.model.inject(inject["class"], inject["word"], inject["double"])
            assert applied, f"allocator took an injection outside its words: {inject}"
            self.stats["injections"] += 1
            self.inject_closing = True

        # Released frees are written in a fixed time
        if int(dut.release_busy.value):
            self.busy_run += 1
        elif self.busy_run:
            self.latency["release busy"][self.busy_run] += 1
            self.busy_run = 0

    def take_ownership(self, addr, size_class):
        first = addr >> self.min_class
        span = range(first, first + (1 << (size_class - self.min_class)))
        overlap = self.owned_units.intersection(span)
        assert not overlap, f"block {addr:#x} granted over owned units {sorted(overlap)[:4]}"
        self.owned_units.update(span)
        self.owned[addr] = size_class

    def give_back(self, addr, size_class):
        first = addr >> self.min_class
        span = range(first, first + (1 << (size_class - self.min_class)))
        self.owned_units.difference_update(span)

    def take_handshakes(self):
        dut = self.dut

        # Answer an injection that the allocator does not own, as the register side does, once the
        # registered owned answers for it
        inject = self.offers["inject"]
        answered = self.inject_cycles > OWNED_LATENCY
        if inject is not None and answered and not self.inject_closing and not int(dut.inject_owned.value):
            assert not self.owns(inject), f"allocator refused its own word: {inject}"
            self.stats["injections ignored"] += 1
            self.inject_closing = True
        taken = [
            port for port in ("alloc", "free", "release")
            if int(getattr(dut, f"{port}_valid").value) and int(getattr(dut, f"{port}_ready").value)
        ]
        assert len(taken) <= 1, f"two handshakes in one cycle: {taken}"
        if not taken:
            return
        port = taken[0]
        self.check_counts()
        if self.last_accept is not None:
            self.latency["accept spacing"][self.cycle - self.last_accept] += 1
        self.last_accept = self.cycle
        if port == "alloc":
            size_class, reserve = self.offers["alloc"]
            status, addr, reserve_used, events = self.model.allocate(
                size_class, reserve, self.frees_pending
            )
            self.expect_grant = dict(
                cycle=self.cycle, status=status, addr=addr, reserve=int(reserve_used),
                size=max(size_class, self.min_class),
            )
        else:
            addr, size_class = self.offers[port]
            returned, events = self.model.release(addr, size_class)
            self.stats[f"{port}s" if returned else f"{port}s retired"] += 1
        self.expect_events.extend(events)
        self.offers[port] = None

    # Directed helpers

    async def alloc(self, size_class, reserve=False):
        self.offers["alloc"] = (size_class, int(reserve))
        self.last_grant = None
        while self.last_grant is None:
            await self.step()
        return self.last_grant

    async def free(self, addr, size_class, port="free"):
        self.give_back(addr, size_class)
        self.owned.pop(addr, None)
        if port == "release":
            self.offers["release"] = (addr, size_class)
        else:
            self.offers["free"] = (addr, size_class)
        while self.offers[port] is not None:
            await self.step()
        await self.settle()

    def owns(self, inject):
        order = inject["class"] - self.min_class
        return (
            inject.get("table", 0) == 0 and inject.get("allocator", 1) == 1
            and inject.get("lane", 0) == 0 and 0 <= order <= self.max_order
            and inject["word"] < self.model.words(order)
        )

    async def inject(self, size_class, word, double, **fields):
        self.offers["inject"] = dict(fields)
        self.offers["inject"].update({"class": size_class, "word": word, "double": double})
        while self.offers["inject"] is not None:
            await self.step()
        await self.step()

    async def settle(self, cycles=None):
        # Long enough for a free of the smallest class and its error reports
        if cycles is None:
            cycles = 4 * (self.max_order + 1) + 12
        for _ in range(cycles):
            await self.step()
        assert self.expect_grant is None and not self.expect_events, "allocator still busy"

    async def free_all(self):
        for addr, size_class in sorted(self.owned.items()):
            await self.free(addr, size_class, self.rng.choice(("free", "release")))
        await self.settle()
        self.check_counts()

    # Random traffic

    def random_policy(self, rates, inject_rate=0.0, large=False):
        rng = self.rng

        def policy():
            if self.offers["alloc"] is None and self.expect_grant is None:
                if rng.random() < rates["alloc"]:
                    if large:
                        size_class = self.max_class - min(int(rng.expovariate(2.0)), self.max_order)
                    elif rng.random() < 0.7:
                        size_class = self.min_class + min(int(rng.expovariate(1.2)), self.max_order)
                    else:
                        size_class = rng.randint(0, self.max_class)
                    self.offers["alloc"] = (size_class, int(rng.random() < 0.1))
                elif rng.random() < 0.05:
                    self.frees_pending = int(rng.random() < 0.5)
            for port in ("free", "release"):
                if self.offers[port] is None and self.owned and rng.random() < rates[port]:
                    addr = rng.choice(list(self.owned))
                    size_class = self.owned.pop(addr)

                    # Give back the upper half only, as an engine returns an unused part
                    if size_class > self.min_class and rng.random() < 0.2:
                        size_class -= 1
                        self.owned[addr] = size_class
                        addr += 1 << size_class
                    self.give_back(addr, size_class)
                    self.offers[port] = (addr, size_class)
            # Leave valid low for a cycle between injections, as the register block does
            if self.offers["inject"] is None and self.inject_cycles == 0 and rng.random() < inject_rate:
                size_class = rng.randint(self.min_class, self.max_class + (rng.random() < 0.1))
                words = self.model.words(min(size_class - self.min_class, self.max_order))

                # Aim mostly at the low words, where traffic keeps its blocks
                if rng.random() < 0.8:
                    word = rng.randrange(min(words, 2))
                else:
                    word = rng.randrange(words + (rng.random() < 0.1))
                double = rng.random() < 0.5
                self.offers["inject"] = {"class": size_class, "word": word, "double": double}

        return policy

    async def run_random(self, cycles, rates, inject_rate=0.0, large=False, until_refused=False):
        policy = self.random_policy(rates, inject_rate, large)
        refused = self.stats["Full"] + self.stats["Pending"]
        for _ in range(cycles):
            await self.step(policy)
            if until_refused and self.stats["Full"] + self.stats["Pending"] > refused:
                break

    async def drain(self):
        """Let outstanding offers finish without new traffic"""
        while any(offer is not None for offer in self.offers.values()) or self.expect_grant:
            await self.step()
        await self.settle()

    def report_latency(self):
        for kind, counts in sorted(self.latency.items()):
            spread = ", ".join(
                f"{cycles} cycles x{count}" for cycles, count in sorted(counts.items())
            )
            self.log.info(f"{self.name}: {kind}: {spread}")


def start(dut):
    name = os.environ["APL_ALLOC_CONFIG"]
    alloc_sim.start_clock(dut)
    return Bench(dut, name, CONFIGS[name], SEED + sum(map(ord, name)))


def expected_init(bench):
    """The sweep writes word k of the bitmap RAM at the edge that starts cycle k, and init_done
    rises with the cycle after the last word of the largest class"""
    return sum(bench.model.words(order) for order in range(bench.max_order + 1))


@cocotb.test()
async def init_and_first_access(dut):
    """Init sweep length, reset counts and an allocation offered through reset"""
    bench = start(dut)
    init = await bench.reset()
    assert init == expected_init(bench), f"init took {init} cycles, expected {expected_init(bench)}"
    bench.check_counts()
    assert bench.model.class_counts() == bench.model.reset_counts()

    # Offer an allocation through reset and the sweep, and see it taken in the first cycle after
    bench.offers["alloc"] = (bench.min_class, 0)
    init = await bench.reset(cycles=2)
    assert init == expected_init(bench)
    assert bench.expect_grant is not None, "request not taken in the first cycle after init"
    while bench.last_grant is None:
        await bench.step()
    status, addr, _, latency = bench.last_grant
    assert status == OK and addr == 0 and latency == GRANT_LATENCY
    bench.log.info(
        f"{bench.name}: allocation offered in reset taken in cycle {init}, "
        f"granted {latency} cycles later"
    )
    await bench.free_all()


@cocotb.test()
async def split_merge_latency(dut):
    """Split on allocation, merge on free, lowest address first, measured latencies"""
    bench = start(dut)
    await bench.reset()
    model = bench.model

    # Split the first largest block down to the smallest class
    status, addr, reserve, latency = await bench.alloc(bench.min_class)
    assert (status, addr, reserve) == (OK, 0, 0)
    await bench.settle()
    counts = model.class_counts()
    for size_class in range(bench.min_class, bench.max_class):
        assert counts[size_class] == 1, f"class {size_class} holds {counts[size_class]} blocks"
    bench.log.info(f"{bench.name}: split counts {counts}, grant after {latency} cycles")

    # The buddy comes next, then the next half up
    status, second, _, _ = await bench.alloc(bench.min_class)
    assert second == 1 << bench.min_class
    status, third, _, _ = await bench.alloc(bench.min_class)
    assert third == 2 << bench.min_class

    # Free in mixed order and merge back to whole largest blocks
    await bench.free(second, bench.min_class, "release")
    await bench.free(0, bench.min_class)
    await bench.free(third, bench.min_class, "release")
    bench.check_counts()
    assert model.class_counts() == model.reset_counts(), "merge did not restore the largest blocks"

    # Allocate every class once, whole and split
    for size_class in range(bench.max_class + 1):
        await bench.alloc(size_class)
    await bench.free_all()

    # Back-to-back frees to measure occupancy
    grants = []
    for _ in range(8):
        status, addr, _, _ = await bench.alloc(bench.min_class)
        grants.append(addr)
    await bench.settle()
    bench.latency["accept spacing"].clear()
    bench.last_accept = None
    for index, addr in enumerate(grants):
        port = "free" if index % 2 else "release"
        bench.give_back(addr, bench.min_class)
        bench.owned.pop(addr)
        bench.offers[port] = (addr, bench.min_class)
        while bench.offers[port] is not None:
            await bench.step()
    await bench.settle()
    spacing = bench.latency["accept spacing"]
    assert set(spacing) == {free_cycles(bench, bench.min_class)}, f"free spacing {dict(spacing)}"
    assert model.class_counts() == model.reset_counts()

    # Occupancy of an allocation, up to the handshake of a free queued behind it
    first = (await bench.alloc(bench.max_class))[1]
    second = (await bench.alloc(bench.max_class))[1]
    await bench.settle()
    for size_class, victim, expected in (
        (bench.min_class, first, alloc_cycles(bench, bench.min_class)),
        (bench.max_class, second, ALLOC_CYCLES_WHOLE),
    ):
        bench.offers["alloc"] = (size_class, 0)
        while bench.expect_grant is None:
            await bench.step()
        accepted = bench.cycle
        bench.give_back(victim, bench.max_class)
        bench.owned.pop(victim)
        bench.offers["free"] = (victim, bench.max_class)
        while bench.offers["free"] is not None:
            await bench.step()
        occupied = bench.cycle - accepted
        bench.log.info(f"{bench.name}: allocation of class {size_class} busy for {occupied} cycles")
        assert occupied == expected, f"allocation occupied {occupied} cycles, expected {expected}"
        await bench.settle()
    await bench.free_all()

    grant = bench.latency["grant"]
    assert set(grant) == {GRANT_LATENCY}, f"grant latencies {dict(grant)}"
    busy = {free_cycles(bench, size_class) - 1 for size_class in range(bench.min_class, bench.max_class + 1)}
    assert set(bench.latency["release busy"]) <= busy, f"release busy {dict(bench.latency['release busy'])}"
    bench.report_latency()


@cocotb.test()
async def reserve_pending_full(dut):
    """The last largest block goes only to a reserve request, and refusals say Pending or Full"""
    bench = start(dut)
    await bench.reset()
    model = bench.model
    largest = model.units >> model.max_order

    # Normal requests take every largest block but one
    taken = []
    for _ in range(largest - 1):
        status, addr, reserve, _ = await bench.alloc(bench.max_class)
        assert status == OK and not reserve
        taken.append(addr)
    status, _, _, latency = await bench.alloc(bench.max_class)
    assert status == FULL and latency == REFUSE_LATENCY, "last largest block given without reserve"
    bench.frees_pending = 1
    status, _, _, _ = await bench.alloc(bench.max_class)
    assert status == PENDING
    status, _, _, _ = await bench.alloc(bench.min_class)
    assert status == PENDING, "normal request split the last largest block"
    bench.frees_pending = 0
    status, _, _, _ = await bench.alloc(bench.min_class)
    assert status == FULL
    bench.log.info(f"{bench.name}: {largest - 1} largest blocks granted, then Full and Pending")

    # A reserve request splits the last block and reports it
    status, addr, reserve, _ = await bench.alloc(bench.min_class, reserve=True)
    assert status == OK and reserve == 1, "reserve request refused or not reported"
    if bench.max_order > 0:
        status, second, reserve, _ = await bench.alloc(bench.min_class)
        assert status == OK and reserve == 0, "normal request refused a split remainder"
        await bench.free(second, bench.min_class)
    await bench.free(addr, bench.min_class, "release")

    # A reserve request of the largest class takes it whole
    status, addr, reserve, _ = await bench.alloc(bench.max_class, reserve=True)
    assert status == OK and reserve == 1
    status, _, _, _ = await bench.alloc(bench.max_class, reserve=True)
    assert status == FULL
    await bench.free(addr, bench.max_class)

    # Return everything in random order
    bench.rng.shuffle(taken)
    for addr in taken:
        await bench.free(addr, bench.max_class, bench.rng.choice(("free", "release")))
    await bench.settle()
    assert model.class_counts() == model.reset_counts()
    bench.check_counts()
    bench.log.info(f"{bench.name}: reserve checks passed, counts back at {model.reset_counts()}")


@cocotb.test()
async def random_traffic(dut):
    """Random allocations and frees on all ports, then everything freed"""
    bench = start(dut)
    await bench.reset()
    phases = [
        ("fill", dict(alloc=1.0, free=0.01, release=0.01)),
        ("churn near full", dict(alloc=1.0, free=0.08, release=0.08)),
        ("mixed", dict(alloc=0.6, free=0.1, release=0.1)),
        ("one port", dict(alloc=0.9, free=0.2, release=0.0)),
        ("drain", dict(alloc=0.2, free=0.3, release=0.3)),
    ]
    for name, rates in phases:
        if name == "fill":
            await bench.run_random(12 * bench.units, rates, large=True, until_refused=True)
        else:
            await bench.run_random(6000, rates)
        bench.log.info(
            f"{bench.name}: {name} phase: {len(bench.owned)} blocks held, counts "
            f"{bench.model.class_counts()}, {dict(bench.stats)}"
        )
    await bench.drain()
    await bench.free_all()
    assert bench.model.class_counts() == bench.model.reset_counts()
    assert bench.stats["Ok"] > 200 and bench.stats["Full"] + bench.stats["Pending"] > 0
    bench.report_latency()
    grant = bench.latency["grant"]
    assert set(grant) == {GRANT_LATENCY}, f"grant latencies {dict(grant)}"
    spacing = bench.latency["accept spacing"]
    bench.log.info(f"{bench.name}: free counts back at reset values {bench.model.reset_counts()}")
    assert min(spacing) >= min(REFUSE_LATENCY, free_cycles(bench, bench.max_class))


@cocotb.test()
async def bitmap_errors(dut):
    """Injected single and double errors in bitmap words: correction, loss, retired frees"""
    bench = start(dut)
    await bench.reset()
    model = bench.model

    # A single error is corrected, written back and reported once
    await bench.inject(bench.max_class, 0, False)
    status, addr, _, _ = await bench.alloc(bench.max_class, reserve=True)
    await bench.settle()
    assert status == OK and bench.stats["single events"] == 1
    await bench.free(addr, bench.max_class)
    assert bench.stats["single events"] == 1, "corrected word was not written back"

    # A free that needs a lost word is retired without returning its block
    status, addr, _, _ = await bench.alloc(bench.min_class)
    assert status == OK and addr == 0
    await bench.inject(bench.min_class, 0, True)
    await bench.free(addr, bench.min_class, "release")
    assert bench.stats["releases retired"] == 1 and bench.stats["double events"] == 1
    assert (0, 0) in model.lost

    # A later free into the lost word returns its block, because the word was rewritten taken
    frees = bench.stats["frees"]
    status, addr, _, _ = await bench.alloc(bench.min_class)
    assert status == OK and addr // 64 == 0
    await bench.free(addr, bench.min_class, "free")
    await bench.settle()
    bench.check_counts()
    assert bench.stats["frees"] == frees + 1 and bench.stats["double events"] == 1

    # A double error in the word the search finds loses it, and the search goes on
    await bench.inject(bench.max_class, 0, True)
    status, addr, _, latency = await bench.alloc(bench.max_class, reserve=True)
    await bench.settle()
    assert bench.stats["double events"] == 2
    if model.words(model.max_order) > 1:
        assert status == OK and addr == (64 << model.max_order) << model.min_class
        await bench.free(addr, bench.max_class)
    else:
        assert status == FULL
    bench.log.info(
        f"{bench.name}: lost word skipped by the search ({STATUS_NAMES[status]} after "
        f"{latency} cycles), {len(model.lost)} words lost"
    )

    # An injection outside the allocator's words is not claimed
    await bench.inject(7, 0, True)
    await bench.inject(bench.max_class, model.words(model.max_order), True)
    await bench.inject(bench.max_class, 0, True, table=1)
    await bench.inject(bench.max_class, 0, True, allocator=0)
    await bench.inject(bench.max_class, 0, True, lane=1)
    assert bench.stats["injections ignored"] == 5

    # Random traffic with injections from a fresh allocator, scored by the model
    await bench.reset()
    model = bench.model
    await bench.run_random(6000, dict(alloc=0.8, free=0.1, release=0.1), inject_rate=0.01)
    await bench.drain()
    await bench.free_all()
    bench.log.info(f"{bench.name}: {dict(bench.stats)}, lost words {len(model.lost)}")
    assert bench.stats["injections"] > 20


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then traffic again from the first cycle after init"""
    bench = start(dut)
    await bench.reset()
    rates = dict(alloc=1.0, free=0.02, release=0.02)
    for round_index in range(3):
        await bench.run_random(800 + 137 * round_index, rates)
        held = len(bench.owned)
        if bench.offers["alloc"] is None and bench.expect_grant is None:
            bench.offers["alloc"] = (bench.min_class, 0)
        await bench.reset(cycles=1 + round_index)
        await bench.run_random(400, rates)
        bench.log.info(f"{bench.name}: reset with {held} blocks held, traffic resumed")
    await bench.drain()
    await bench.free_all()
    assert bench.model.class_counts() == bench.model.reset_counts()


PORTS = ("alloc", "free", "release")


def readies(bench):
    return {port: int(getattr(bench.dut, f"{port}_ready").value) for port in PORTS}


def all_low(bench):
    return readies(bench) == dict.fromkeys(PORTS, 0)


@cocotb.test()
async def ready_low_in_reset(dut):
    """Every ready falls in the cycle in which rst_n falls, before the first edge of the reset"""
    bench = start(dut)
    await bench.reset()
    first = (await bench.alloc(bench.min_class))[1]
    second = (await bench.alloc(bench.min_class))[1]
    await bench.settle()

    # Drop rst_n with every port asking while the idle allocator offers its release port
    assert readies(bench) == {"alloc": 0, "free": 0, "release": 1}, "release port not offered"
    bench.offers["alloc"] = (bench.min_class, 0)
    bench.offers["free"] = (first, bench.min_class)
    bench.offers["release"] = (second, bench.min_class)
    bench.reset_low = True
    await bench.step()
    assert all_low(bench), f"ready as rst_n falls: {readies(bench)}"
    bench.log.info(f"{bench.name}: readies low as rst_n falls under the default release offer")
    await bench.reset(cycles=2)
    await bench.drain()
    await bench.free_all()

    # Drop rst_n in the cycle an allocation or a free is offered
    for port in ("alloc", "free"):
        addr = (await bench.alloc(bench.min_class))[1]
        await bench.settle()
        bench.give_back(addr, bench.min_class)
        bench.owned.pop(addr)
        bench.offers[port] = (bench.min_class, 0) if port == "alloc" else (addr, bench.min_class)
        await bench.step()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert readies(bench)[port] == 1, f"{port} not offered in the cycle after its request"
        bench.reset_low = True
        await bench.step()
        assert all_low(bench), f"ready as rst_n falls: {readies(bench)}"
        bench.log.info(f"{bench.name}: {port} ready falls with rst_n")
        await bench.reset(cycles=2)
        await bench.drain()
        await bench.free_all()
    assert bench.model.class_counts() == bench.model.reset_counts()


async def handshake_delay(bench, port, offer):
    """Cycles from the first cycle a request is driven to its handshake"""
    bench.offers[port] = offer
    start_cycle = bench.cycle + 1
    while bench.offers[port] is not None:
        await bench.step()
    return bench.cycle - start_cycle


@cocotb.test()
async def offer_latency(dut):
    """An idle allocator takes a release in the cycle it arrives and an allocation or a free in the
    next, and serves four held requests once each in round-robin order"""
    bench = start(dut)
    await bench.reset()
    blocks = [(await bench.alloc(bench.min_class))[1] for _ in range(4)]
    await bench.settle()

    # Time each port alone at an idle allocator
    for port, expected in (("release", 0), ("alloc", 1), ("free", 1)):
        if port == "alloc":
            offer = (bench.min_class, 0)
        else:
            offer = (blocks.pop(), bench.min_class)
            bench.give_back(offer[0], bench.min_class)
            bench.owned.pop(offer[0])
        delay = await handshake_delay(bench, port, offer)
        assert delay == expected, f"{port} taken {delay} cycles after arrival, not {expected}"
        bench.log.info(f"{bench.name}: {port} at an idle allocator taken after {delay} cycles")
        await bench.settle()

    # Ask on all four ports at once, just after a free was served
    for addr in blocks:
        bench.give_back(addr, bench.min_class)
        bench.owned.pop(addr)
    bench.offers["alloc"] = (bench.min_class, 0)
    bench.offers["free"] = (blocks[0], bench.min_class)
    bench.offers["release"] = (blocks[1], bench.min_class)
    bench.offers["inject"] = {"class": bench.max_class, "word": 0, "double": False}
    served = []
    injections = bench.stats["injections"]
    bound = 4 * (2 * bench.max_order + 7)
    for _ in range(bound):
        before = {port: bench.offers[port] is not None for port in PORTS}
        await bench.step()
        served += [port for port, asked in before.items() if asked and bench.offers[port] is None]
        if bench.stats["injections"] > injections and "inject" not in served:
            served.append("inject")
        if len(served) == 4:
            break
    expected = ["release", "inject", "alloc", "free"]
    assert served == expected, f"served {served}, expected {expected}"
    bench.log.info(f"{bench.name}: four held requests served as {served}")
    await bench.settle()
    await bench.free_all()


@cocotb.test()
async def release_after_injection(dut):
    """A release waiting through an injection, or arriving in the cycle after its done, is taken
    in the first Idle cycle after the injection"""
    bench = start(dut)
    await bench.reset()
    for arrive in ("during", "after"):
        addr = (await bench.alloc(bench.min_class))[1]
        await bench.settle()
        bench.give_back(addr, bench.min_class)
        bench.owned.pop(addr)
        injections = bench.stats["injections"]
        bench.offers["inject"] = {"class": bench.max_class, "word": 0, "double": False}
        if arrive == "during":
            await bench.step()
            await bench.step()
            bench.offers["release"] = (addr, bench.min_class)
        while bench.stats["injections"] == injections:
            await bench.step()
        done_cycle = bench.cycle
        if arrive == "after":
            bench.offers["release"] = (addr, bench.min_class)
        while bench.offers["release"] is not None:
            await bench.step()
        delay = bench.cycle - done_cycle
        assert delay == 1, f"release {arrive} the injection taken {delay} cycles after done"
        bench.log.info(f"{bench.name}: release {arrive} an injection taken in the first Idle cycle")
        await bench.settle()
    await bench.free_all()


@cocotb.test()
async def injection_meets_allocation(dut):
    """An injection that arrives around the handshake of an allocation, or of a refused one, is
    done exactly once and within the accept bound"""
    bench = start(dut)
    await bench.reset()
    bound = 3 * (2 * bench.max_order + 7)

    # Serve a release last, so that the injection is next in turn
    for offset in range(-1, 3):
        status, addr, _, _ = await bench.alloc(bench.min_class)
        await bench.settle()
        await bench.free(addr, bench.min_class, "release")
        injections = bench.stats["injections"]
        bench.offers["alloc"] = (bench.min_class, 0)
        size_class = bench.min_class + (offset + 1) % (bench.max_order + 1)
        for index in range(bound):
            if index == 1 + offset:
                bench.offers["inject"] = {"class": size_class, "word": 0, "double": False}
            await bench.step()
            if index > 1 + offset and bench.offers["inject"] is None:
                break
        assert bench.offers["inject"] is None, f"offset {offset}: no done in {bound} cycles"
        await bench.settle()
        assert bench.stats["injections"] == injections + 1, f"offset {offset}: injections"
        bench.log.info(f"{bench.name}: injection {offset:+d} cycles from an allocation done once")
    await bench.free_all()

    # Fill up to the reserve, so that a plain allocation of the largest class is refused
    largest = bench.model.units >> bench.max_order
    for _ in range(largest - 1):
        assert (await bench.alloc(bench.max_class))[0] == OK
    await bench.settle()
    for offset in range(-1, 3):
        await bench.inject(bench.max_class, 0, False)
        await bench.settle()
        injections = bench.stats["injections"]
        bench.offers["inject"] = {"class": bench.max_class, "word": 0, "double": False}
        for index in range(bound):
            if index == 1 + offset:
                bench.offers["alloc"] = (bench.max_class, 0)
            await bench.step()
            if index > 1 + offset and bench.offers["inject"] is None:
                break
        assert bench.offers["inject"] is None, f"offset {offset}: no done in {bound} cycles"
        await bench.settle()
        assert bench.last_grant[0] == FULL, f"offset {offset}: allocation not refused"
        assert bench.stats["injections"] == injections + 1, f"offset {offset}: injections"
        bench.log.info(f"{bench.name}: injection {offset:+d} cycles from a refusal done once")
    await bench.free_all()
    assert bench.model.class_counts() == bench.model.reset_counts()


@pytest.mark.parametrize("config", list(CONFIGS))
def test_buddy_allocator(config, monkeypatch):
    monkeypatch.setenv("APL_ALLOC_CONFIG", config)
    alloc_sim.run(
        "apl_buddy_tb",
        "test_buddy_allocator",
        "apl_buddy_tb.sv",
        name=f"alloc_buddy_{config}",
        parameters=CONFIGS[config],
        seed=SEED,
    )
