"""Epoch unit and deferred-free queue against a model with absolute epoch numbers"""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import alloc_sim

ALLOCATORS = 17
RULE_ALLOCATOR = 16
DEPTH = 64
EPOCHS = 4
# A lookup is counted from the cycle after its handshake to its last table read (cycle 36)
LOOKUP_CYCLES = 37
ALLOCATOR_BUSY = 3
SEED = 9090


class Free:
    """One deferred free with the absolute epoch it was filed under"""

    def __init__(self, epoch, allocator, addr, size):
        self.epoch = epoch
        self.allocator = allocator
        self.addr = addr
        self.size = size

    def __repr__(self):
        return f"Free(epoch {self.epoch}, allocator {self.allocator}, addr {self.addr:#x})"


class Bench:
    """Plays the front end (lookups and their epochs), the commit sequencer and the allocators.
    The model keeps absolute epoch numbers, so that 'older' needs no modulo arithmetic: a free
    filed under epoch E may leave once E is not current and no lookup of epoch E or earlier is
    in flight."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.watchdog = alloc_sim.Watchdog(400_000)
        self.cycle = 0
        self.reset_low = True
        self.in_reset = True
        self.lookup_rate = 0.0
        self.lookup_long = 0.0
        self.ready_rate = 1.0
        self.stuck = set()
        self.stats = collections.Counter()
        self.hold_cycles = 0
        self.early_checks = 0
        self.clear()
        for signal in (
            "current", "busy", "free_valid", "free_allocator", "free_addr", "free_size",
            "free_epoch", "release_ready", "release_busy",
        ):
            getattr(dut, signal).value = 0
        dut.rst_n.value = 0

    def clear(self):
        self.epoch = 0
        self.lookups = []
        self.queue = collections.deque()
        self.commits = collections.deque()
        self.filing = None
        self.waiting = None
        self.hold = None
        self.token = False
        self.busy_left = [0] * ALLOCATORS
        self.filed = 0
        self.released = []
        self.next_addr = 0

    # Environment

    def busy_epochs(self):
        """Absolute epochs with a lookup counted in this cycle"""
        return {epoch for epoch, start, end in self.lookups if start <= self.cycle <= end}

    def releasable(self, free):
        if free.epoch >= self.epoch:
            return False
        return all(epoch > free.epoch for epoch in self.busy_epochs())

    def can_advance(self):
        """Epoch current + 1 mod 4 is the absolute epoch current - 3"""
        wrapped = self.epoch - (EPOCHS - 1)
        if wrapped in self.busy_epochs():
            return False
        return all(free.epoch != wrapped for free in self.queue)

    def commit(self, frees, advance=None, hold=None):
        """Queue a commit that unlinks the given (allocator, size) frees. A commit advances the
        epoch when it frees something, and a commit that frees nothing advances it only when
        asked (the first commit of a delete that restores a reserve keeps its old blocks)."""
        self.commits.append((frees, bool(frees) if advance is None else advance, hold))

    def new_free(self, allocator, size):
        self.next_addr = (self.next_addr + 1) & 0x3FFF
        return Free(self.epoch, allocator, self.next_addr << 3, size)

    def sequence(self):
        """Commit sequencer: file the frees under the current epoch, then wait for the turn"""
        self.token = False
        if self.filing is None and self.waiting is None and self.commits:
            frees, advance, hold = self.commits.popleft()
            if not advance:
                self.stats["plain commits"] += 1
            else:
                self.filing = [self.new_free(allocator, size) for allocator, size in frees]
                self.hold = hold
        if self.filing is not None and not self.filing:
            self.filing = None
            self.waiting = True

    def take_turn(self):
        """Inject the token once the epoch can advance, in a cycle without a lookup, the way
        the sequencer samples epoch_can_advance in the cycle it uses it"""
        can_advance = int(self.dut.epoch_can_advance.value)
        if self.waiting and can_advance and (self.hold is None or self.hold()):
            self.token = True
            self.waiting = None

    def enter_lookups(self):
        if self.token or self.rng.random() >= self.lookup_rate:
            return
        length = LOOKUP_CYCLES
        if self.rng.random() < self.lookup_long:
            length += self.rng.randint(1, 400)
        self.lookups.append((self.epoch, self.cycle + 1, self.cycle + length))
        self.stats["lookups"] += 1

    def retire_lookups(self):
        self.lookups = [lookup for lookup in self.lookups if lookup[2] >= self.cycle]

    # Cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.watchdog.tick()
        self.retire_lookups()
        if not self.in_reset:
            self.sequence()
        self.drive()
        await ReadOnly()
        if not self.in_reset:
            self.check()
            self.take_turn()
            self.enter_lookups()
            self.edge()

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.rst_n.value = int(not self.reset_low)
        dut.current.value = self.epoch % EPOCHS
        busy = 0
        for epoch in self.busy_epochs():
            busy |= 1 << (epoch % EPOCHS)
        dut.busy.value = busy
        offer = self.filing[0] if self.filing else None
        dut.free_valid.value = int(offer is not None)
        if offer is not None:
            dut.free_allocator.value = offer.allocator
            dut.free_addr.value = offer.addr
            dut.free_size.value = offer.size
            dut.free_epoch.value = offer.epoch % EPOCHS
        ready = 0
        busy_bits = 0
        for allocator in range(ALLOCATORS):
            if self.busy_left[allocator]:
                self.busy_left[allocator] -= 1
            if self.busy_left[allocator]:
                busy_bits |= 1 << allocator
            elif allocator not in self.stuck and rng.random() < self.ready_rate:
                ready |= 1 << allocator
        dut.release_ready.value = ready
        dut.release_busy.value = busy_bits
        self.busy_bits = busy_bits

    def check(self):
        """Compare every output with the model in this cycle"""
        dut = self.dut
        head = self.queue[0] if self.queue else None
        expect_valid = 0
        if head is not None and self.releasable(head):
            expect_valid = 1 << head.allocator
        got_valid = int(dut.release_valid.value)
        assert got_valid == expect_valid, (
            f"cycle {self.cycle}: release_valid {got_valid:#x}, model {expect_valid:#x} "
            f"for {head}, "
            f"epoch {self.epoch}, lookups of epochs {sorted(self.busy_epochs())}"
        )
        if head is not None and not expect_valid:
            self.early_checks += 1
        if got_valid:
            assert int(dut.release_addr.value) == head.addr
            assert int(dut.release_size.value) == head.size
        assert int(dut.epoch_can_advance.value) == int(self.can_advance()), (
            f"cycle {self.cycle}: can_advance {int(dut.epoch_can_advance.value)} "
            f"at epoch {self.epoch}"
        )
        assert int(dut.deferred_level.value) == len(self.queue), "queue level differs"
        assert int(dut.free_ready.value) == int(len(self.queue) < DEPTH), "free_ready differs"
        pending = 0
        for free in self.queue:
            pending |= 1 << free.allocator
        assert int(dut.allocator_pending.value) == pending, "allocator_pending differs"
        assert int(dut.frees_pending.value) == int(bool(self.queue) or bool(self.busy_bits))

    def edge(self):
        """Apply the transfers of the coming clock edge to the model"""
        dut = self.dut
        if int(dut.free_valid.value) and not int(dut.free_ready.value):
            self.hold_cycles += 1
        if int(dut.free_valid.value) and int(dut.free_ready.value):
            self.queue.append(self.filing.pop(0))
            self.filed += 1
        taken = int(dut.release_valid.value) & int(dut.release_ready.value)
        if taken:
            free = self.queue.popleft()
            assert taken == 1 << free.allocator
            self.released.append(free)
            if free.allocator != RULE_ALLOCATOR:
                self.busy_left[free.allocator] = ALLOCATOR_BUSY + 1
            self.stats["released"] += 1
        if self.token:
            assert self.can_advance(), "the sequencer advanced onto a busy epoch"
            self.epoch += 1
            self.stats["advances"] += 1

    # Helpers

    async def reset(self, cycles=3):
        """Drive reset for some cycles, then release it. The step that releases it is still a
        reset cycle, and the next step is cycle 0."""
        dut = self.dut
        self.in_reset = True
        self.reset_low = True
        for index in range(cycles):
            await self.step()
            if index:
                assert int(dut.free_ready.value) == 0 and int(dut.release_valid.value) == 0
            else:
                # The front end restarts at epoch 0 in the same reset
                self.clear()
        self.reset_low = False
        await self.step()
        self.in_reset = False

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit=5000):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError("condition not reached")

    async def drain(self):
        self.lookup_rate = 0.0
        await self.run_until(lambda: not self.commits and self.filing is None
                             and self.waiting is None and not self.queue)


def start(dut):
    alloc_sim.start_clock(dut)
    return Bench(dut, SEED)


@cocotb.test()
async def empty_epoch_waits_for_older(dut):
    """A free filed behind an empty epoch must wait for the older epoch's lookups"""
    bench = start(dut)
    await bench.reset()

    # One lookup enters epoch 0 and stays
    bench.lookups.append((0, bench.cycle + 1, bench.cycle + 300))
    await bench.run(2)

    # A plain commit advances nothing, and a commit that keeps its old blocks advances to an
    # epoch that no lookup and no free will use
    bench.commit([])
    bench.commit([], advance=True)
    await bench.run_until(lambda: bench.epoch == 1)
    await bench.run(5)
    assert not bench.queue

    # The next freeing commit files under the empty epoch
    bench.commit([(5, 1), (RULE_ALLOCATOR, 0)])
    await bench.run_until(lambda: bench.epoch == 2)
    assert [free.epoch for free in bench.queue] == [1, 1]
    assert not bench.busy_epochs() & {1, 2}, "epoch 1 should hold no lookup"

    # Nothing leaves while the epoch-0 lookup is in flight
    while not bench.released:
        await bench.step()
    assert not bench.lookups, f"{bench.released[0]} released while epoch 0 was busy"
    bench.log.info(f"empty epoch: frees held {bench.early_checks} cycles behind the epoch-0 lookup")

    # Frees under the lookup's own epoch wait the same way
    bench.lookups.append((2, bench.cycle + 1, bench.cycle + 200))
    bench.commit([(3, 0)])
    await bench.run_until(lambda: bench.epoch == 3)
    bench.commit([], advance=True)
    await bench.run_until(lambda: bench.epoch == 4)
    bench.commit([(4, 0)])
    await bench.run_until(lambda: bench.epoch == 5)
    await bench.run(100)
    assert len(bench.released) == 2, "free released while its own epoch was busy"
    await bench.drain()
    assert [free.epoch for free in bench.released] == [1, 1, 2, 4]
    bench.log.info(f"empty epoch: released in order once the lookups left, cycle {bench.cycle}")


@cocotb.test()
async def release_after_every_older_epoch(dut):
    """Frees of epoch E wait for E and every older epoch, and never for a newer one"""
    bench = start(dut)
    await bench.reset()

    # Long lookups in epochs 0 and 1, short ones in epoch 2
    bench.lookups.append((0, bench.cycle + 1, bench.cycle + 200))
    bench.commit([(0, 0)])
    await bench.run_until(lambda: bench.epoch == 1)
    bench.lookups.append((1, bench.cycle + 1, bench.cycle + 100))
    bench.commit([(1, 0)])
    await bench.run_until(lambda: bench.epoch == 2)
    bench.lookups.append((2, bench.cycle + 1, bench.cycle + 10))
    bench.commit([(2, 0)])
    await bench.run_until(lambda: bench.epoch == 3)

    # The epoch-2 lookup leaves first, but the epoch-0 lookup holds every free
    await bench.run(50)
    assert not bench.released
    await bench.run_until(lambda: len(bench.released) == 3, limit=400)
    assert [free.allocator for free in bench.released] == [0, 1, 2]
    bench.log.info(
        f"older epochs: all three frees left only after the epoch-0 lookup, cycle {bench.cycle}"
    )

    # A newer epoch's lookups never hold an older free
    bench.lookups.append((3, bench.cycle + 1, bench.cycle + 300))
    bench.commit([(4, 2)])
    await bench.run_until(lambda: bench.epoch == 4)
    bench.lookups.append((4, bench.cycle + 1, bench.cycle + 300))
    bench.commit([(6, 2)])
    await bench.run_until(lambda: bench.epoch == 5)
    await bench.run(5)
    assert not bench.released[3:], "free of epoch 3 left while epoch 3 was busy"
    bench.lookups = [lookup for lookup in bench.lookups if lookup[0] != 3]
    await bench.run(5)
    assert [free.allocator for free in bench.released[3:]] == [4]
    bench.log.info("older epochs: a newer epoch's lookups do not hold an older free")
    await bench.drain()


@cocotb.test()
async def full_queue_holds_sequencer(dut):
    """A full queue holds the filing sequencer until an allocator takes a release"""
    bench = start(dut)
    await bench.reset()
    # Within the specification's limit of 15 frees per commit, four epochs hold at most 60
    # entries, so these commits carry more to reach a full queue.
    bench.stuck = {7}
    bench.lookup_rate = 0.8
    for _ in range(4):
        bench.commit([(7, 0)] * 20)
    await bench.run_until(lambda: len(bench.queue) == DEPTH, limit=3000)
    await bench.run(100)
    assert len(bench.queue) == DEPTH and bench.filing, "sequencer not held by a full queue"
    held = bench.hold_cycles
    bench.log.info(f"full queue: {DEPTH} frees queued, sequencer held {held} cycles so far, "
                   f"{bench.stats['lookups']} lookups entered meanwhile")
    bench.stuck = set()
    await bench.drain()
    assert bench.filed == 80 and len(bench.released) == 80
    bench.log.info(f"full queue: drained, {bench.hold_cycles} cycles held in all")


@cocotb.test()
async def random_epochs(dut):
    """Random lookups, commits and allocator backpressure, with every output checked per cycle"""
    bench = start(dut)
    await bench.reset()
    rng = bench.rng
    phases = [
        ("line rate", 0.83, 0.0, 0.9),
        ("long lookups", 0.83, 0.02, 0.9),
        ("backpressure", 0.6, 0.0, 0.2),
        ("idle lookups", 0.0, 0.0, 0.7),
    ]
    for name, lookup_rate, long_rate, ready_rate in phases:
        bench.lookup_rate = lookup_rate
        bench.lookup_long = long_rate
        bench.ready_rate = ready_rate
        for _ in range(4000):
            if len(bench.commits) < 2 and rng.random() < 0.05:
                count = rng.choice([0, 1, 1, 2, 4, 8, 15])
                frees = [(rng.randrange(ALLOCATORS), rng.randrange(6)) for _ in range(count)]
                bench.commit(frees, advance=bool(frees) or rng.random() < 0.3)
            await bench.step()
        bench.log.info(f"random: {name}: {dict(bench.stats)}, queue {len(bench.queue)}")
    await bench.drain()
    assert bench.filed == len(bench.released) and bench.stats["advances"] > 50
    bench.log.info(f"random: {bench.filed} frees filed and released, {bench.early_checks} "
                   f"cycles with the head held back")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with frees queued, and a filing in the first cycle after reset"""
    bench = start(dut)
    await bench.reset()
    bench.lookup_rate = 0.83
    bench.lookup_long = 0.05
    for round_index in range(3):
        for _ in range(300):
            if len(bench.commits) < 2 and bench.rng.random() < 0.1:
                bench.commit([(bench.rng.randrange(ALLOCATORS), 0) for _ in range(6)])
            await bench.step()
        queued = len(bench.queue)
        await bench.reset(cycles=1 + round_index)
        bench.commit([(2, 0)])
        await bench.step()
        assert bench.filed == 1, "filing not taken in the first cycle after reset"
        bench.log.info(f"reset with {queued} frees queued, filing taken in the first cycle after")
    await bench.drain()


def test_epoch_unit():
    alloc_sim.run(
        "apl_epoch_unit_tb", "test_epoch_unit", "apl_epoch_unit_tb.sv", name="alloc_epoch_unit",
        seed=SEED,
    )
