"""FIFO, skid buffer and RAM queue under random valid and ready, with the bound checkers on."""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import prim_sim

FLOP_LIMIT = 4096

# Same order as the instances of apl_fifo_tb: the FIFOs, the skid buffer, then the RAM queues
FIFO_CASES = [(8, 2), (16, 5), (32, 16), (64, 128), (72, 100), (40, 256)]
SKID_WIDTH = 24
SKID_SELECT = len(FIFO_CASES)
QUEUE_CASES = [(72, 64, False), (72, 64, True), (16, 4, True)]
PHASES = [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (0.8, 0.8), (1.0, 0.6), (0.6, 1.0)]
PHASE_CYCLES = 1500


class Harness:
    """Drives both sides on falling edges and scores every transfer against a queue."""

    def __init__(self, dut, width, depth, rng, max_hidden, has_count):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.rng = rng
        self.max_hidden = max_hidden
        self.has_count = has_count
        self.queue = collections.deque()
        self.offer = None
        self.next_value = 0
        self.pushes = 0
        self.pops = 0
        self.flushed = 0
        self.hidden = 0
        self.fresh = True
        self.watchdog = prim_sim.Watchdog(len(PHASES) * PHASE_CYCLES + 20 * depth + 5000)
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.out_ready.value = 0

    def new_value(self):
        """Random data with a running sequence number in the low byte."""
        width = self.width
        value = self.rng.getrandbits(width) & ~0xFF | self.next_value & 0xFF
        self.next_value += 1
        return value & ((1 << width) - 1)

    async def reset(self, cycles=3):
        """Reset with traffic offered. Everything in flight is dropped, and an offer made
        during reset stays up afterwards until taken."""
        dut = self.dut
        dut.rst_n.value = 0
        self.flushed += len(self.queue)
        self.queue.clear()
        self.offer = None
        await RisingEdge(dut.clk)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.watchdog.tick()
            assert dut.in_ready.value == 0, "in_ready high in reset"
            assert dut.out_valid.value == 0, "out_valid high in reset"
            if self.offer is None and self.rng.random() < 0.5:
                self.offer = self.new_value()
                dut.in_data.value = self.offer
            dut.in_valid.value = int(self.offer is not None)
            dut.out_ready.value = self.rng.getrandbits(1)
        dut.rst_n.value = 1
        self.hidden = 0
        self.fresh = True

    async def cycle(self, in_rate, out_rate):
        """Run one clock: check outputs, choose inputs, score the coming edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.watchdog.tick()
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)

        # Check occupancy and flow control
        if self.has_count:
            assert int(dut.count.value) == len(self.queue), "count differs from the model"
        if not self.fresh:
            assert in_ready == (len(self.queue) < self.depth), "in_ready differs from the model"
        self.fresh = False
        if self.queue and not out_valid:
            self.hidden += 1
            assert self.hidden <= self.max_hidden, "data held back from the output"
        else:
            self.hidden = 0
        if not self.queue:
            assert not out_valid, "out_valid while the model is empty"

        # Offer input, holding it until taken
        if self.offer is None and self.rng.random() < in_rate:
            self.offer = self.new_value()
        dut.in_valid.value = int(self.offer is not None)
        if self.offer is not None:
            dut.in_data.value = self.offer
        out_ready = int(self.rng.random() < out_rate)
        dut.out_ready.value = out_ready

        # Score transfers at the coming edge
        if out_valid and out_ready:
            assert self.queue, "pop from an empty model"
            assert int(dut.out_data.value) == self.queue.popleft(), "data out of order"
            self.pops += 1
        if self.offer is not None and in_ready:
            self.queue.append(self.offer)
            self.offer = None
            self.pushes += 1
        return in_ready, out_valid, out_valid and out_ready

    async def drain(self):
        while self.queue or self.offer is not None:
            await self.cycle(0.0, 1.0)

    async def latency(self):
        """Cycles from a push into the empty buffer until out_valid."""
        await self.drain()
        pushes = self.pushes
        while self.pushes == pushes:
            await self.cycle(1.0, 0.0)
        cycles = 0
        out_valid = 0
        while not out_valid:
            _, out_valid, _ = await self.cycle(0.0, 0.0)
            cycles += 1
        await self.drain()
        return cycles


class QueueHarness(Harness):
    """The harness with the RAM queue's head timed exactly. An entry is readable from the edge
    after its RAM write, which is its push edge or, with the write register, the edge after.
    The head loads a readable entry at any edge where it is empty or popped."""

    def __init__(self, dut, width, depth, rng, registered):
        super().__init__(dut, width, depth, rng, 1 + registered, True)
        self.registered = registered
        self.head = False
        self.readable = 0
        self.writing = 0
        self.timed = 0

    async def reset(self, cycles=3):
        await super().reset(cycles)
        self.head = False
        self.readable = 0
        self.writing = 0

    async def cycle(self, in_rate, out_rate):
        pushes = self.pushes
        in_ready, out_valid, popped = await super().cycle(in_rate, out_rate)
        assert out_valid == self.head, f"out_valid {out_valid}, the model's head {self.head}"
        self.timed += 1

        # Step the model across the coming edge
        pushed = self.pushes != pushes
        written = self.writing if self.registered else pushed
        load = self.readable > 0 and (not self.head or popped)
        self.head = load or (self.head and not popped)
        self.readable += written - load
        self.writing = pushed
        return in_ready, out_valid, popped


async def exercise(dut, select, harness, name, latency=1):
    prim_sim.start_clock(dut)
    dut.select.value = select
    depth = harness.depth
    await harness.reset()
    prim_sim.log(dut, f"{name}: reset done")

    # Measure fall-through latency
    measured = await harness.latency()
    prim_sim.log(dut, f"{name}: fall-through latency {measured} cycle(s)")
    assert measured == latency, f"fall-through latency is not {latency} cycle(s)"

    # Run random valid and ready
    for in_rate, out_rate in PHASES:
        start = harness.pops
        for _ in range(PHASE_CYCLES):
            await harness.cycle(in_rate, out_rate)
        prim_sim.log(
            dut,
            f"{name}: in {in_rate:.1f} out {out_rate:.1f}, {harness.pops - start} transfers "
            f"in {PHASE_CYCLES} cycles, level {len(harness.queue)}",
        )
    await harness.drain()

    # Fill to full, then drain
    while len(harness.queue) < depth:
        await harness.cycle(1.0, 0.0)
    for _ in range(5):
        in_ready, _, _ = await harness.cycle(1.0, 0.0)
        assert not in_ready, "in_ready while full"
    await harness.drain()
    prim_sim.log(dut, f"{name}: filled to {depth} and drained")

    # Stream at full rate, empty and then with a backlog
    for backlog in (0, depth // 2):
        await harness.drain()
        while len(harness.queue) < backlog:
            await harness.cycle(1.0, 0.0)
        for _ in range(4):
            await harness.cycle(1.0, 1.0)
        streamed = 0
        for _ in range(400):
            _, _, popped = await harness.cycle(1.0, 1.0)
            streamed += popped
        prim_sim.log(
            dut, f"{name}: {streamed} transfers in 400 cycles at full rate, backlog {backlog}"
        )
        assert streamed == 400, "full-rate streaming lost cycles"

    # Reset in mid-traffic and access right after
    for _ in range(2 * depth + 20):
        await harness.cycle(0.9, 0.4)
    level = len(harness.queue)
    await harness.reset(2)
    await harness.cycle(1.0, 1.0)
    for _ in range(300):
        await harness.cycle(0.7, 0.7)
    await harness.drain()
    prim_sim.log(dut, f"{name}: reset with {level} entries held, traffic resumed")
    prim_sim.log(
        dut,
        f"{name}: {harness.pushes} pushed, {harness.pops} popped, "
        f"{harness.flushed} flushed by reset",
    )
    assert harness.pushes == harness.pops + harness.flushed


@cocotb.test()
@cocotb.parametrize(case=range(len(FIFO_CASES)))
async def fifo_random(dut, case):
    width, depth = FIFO_CASES[case]
    fifo = dut.gen_fifo[case].u_fifo
    assert len(fifo.in_data) == width and len(fifo.count) == depth.bit_length(), "instance shape"
    ram = depth * width > FLOP_LIMIT
    kind = "RAM" if ram else "flops"
    rng = random.Random(depth * 7919 + width)
    harness = Harness(dut, width, depth, rng, 2 if ram else 0, True)
    await exercise(dut, case, harness, f"apl_fifo {width}x{depth} {kind}")


@cocotb.test()
async def skid_random(dut):
    assert len(dut.u_skid.in_data) == SKID_WIDTH, "instance shape"
    rng = random.Random(2 * 7919 + SKID_WIDTH)
    harness = Harness(dut, SKID_WIDTH, 2, rng, 0, False)
    await exercise(dut, SKID_SELECT, harness, f"apl_skid {SKID_WIDTH}")


@cocotb.test()
@cocotb.parametrize(case=range(len(QUEUE_CASES)))
async def ram_queue_random(dut, case):
    """Random traffic, full queue and reset in traffic, with the head timed exactly"""
    width, depth, registered = QUEUE_CASES[case]
    queue = dut.gen_queue[case].u_queue
    assert len(queue.in_data) == width and len(queue.count) == depth.bit_length(), "instance shape"
    rng = random.Random(depth * 7919 + width + 17 * registered)
    harness = QueueHarness(dut, width, depth, rng, registered)
    kind = "registered write" if registered else "direct write"
    name = f"apl_ram_queue {width}x{depth} {kind}"
    await exercise(dut, SKID_SELECT + 1 + case, harness, name, latency=2 + registered)
    prim_sim.log(dut, f"{name}: {harness.timed} cycles with out_valid as the model gives it")


@cocotb.test()
@cocotb.parametrize(case=range(len(QUEUE_CASES)))
async def ram_queue_directed(dut, case):
    """Full queue with push and pop together, a one-cycle reset with a push in it, head timing"""
    width, depth, registered = QUEUE_CASES[case]
    rng = random.Random(depth * 104729 + width + registered)
    harness = QueueHarness(dut, width, depth, rng, registered)
    kind = "registered write" if registered else "direct write"
    name = f"apl_ram_queue {width}x{depth} {kind}"
    prim_sim.start_clock(dut)
    dut.select.value = SKID_SELECT + 1 + case
    await harness.reset()

    # Time the head after a push into the empty queue
    for trial in range(3):
        latency = await harness.latency()
        assert latency == 2 + registered, f"head valid {latency} cycles after the push"
    prim_sim.log(dut, f"{name}: head valid {latency} cycles after a push into the empty queue")

    # Fill, then push and pop in the same cycle while full and ready stays low
    while len(harness.queue) < depth:
        await harness.cycle(1.0, 0.0)
    in_ready, out_valid, _ = await harness.cycle(1.0, 1.0)
    assert not in_ready and out_valid, "full queue not showing full with its head"
    for _ in range(2 * depth):
        in_ready, out_valid, popped = await harness.cycle(1.0, 1.0)
        assert popped, "head not offered while the queue refills"
    prim_sim.log(
        dut, f"{name}: full, then {2 * depth} cycles of pops with a push offered in each, "
        f"level {len(harness.queue)}"
    )

    # Push and pop in one cycle with one entry left
    await harness.drain()
    pushes = harness.pushes
    while harness.pushes == pushes:
        await harness.cycle(1.0, 0.0)
    while not harness.head:
        await harness.cycle(0.0, 0.0)
    for _ in range(20):
        await harness.cycle(1.0, 1.0)
    await harness.drain()
    prim_sim.log(dut, f"{name}: push and pop in one cycle from one entry")

    # Reset for one cycle with a push at its edge, from empty and from a partly full queue
    for level in (0, 1, depth // 2, depth - 1):
        await harness.drain()
        while len(harness.queue) < level:
            await harness.cycle(1.0, 0.0)
        pushes = harness.pushes
        in_ready, _, _ = await harness.cycle(1.0, 0.0)
        assert in_ready and harness.pushes == pushes + 1, "no push offered into the reset edge"
        await harness.reset(1)
        for _ in range(6):
            await harness.cycle(0.0, 1.0)
        await harness.drain()
        for _ in range(8):
            await harness.cycle(0.6, 0.6)
        await harness.drain()
        prim_sim.log(dut, f"{name}: one-cycle reset with a push at its edge, {level} entries held")
    assert harness.pushes == harness.pops + harness.flushed


def test_fifo_and_skid():
    prim_sim.run(
        toplevel="apl_fifo_tb",
        sources=[
            *prim_sim.rtl("apl_macro_pkg", "apl_ram_1r1w", "apl_fifo", "apl_skid"),
            prim_sim.REPO / "rtl" / "ctrl" / "apl_ram_queue.sv",
            *prim_sim.MACROS,
            *prim_sim.CHECKERS,
            prim_sim.TEST_DIR / "apl_fifo_tb.sv",
        ],
        test_module="test_fifo_skid",
        name="fifo",
    )
