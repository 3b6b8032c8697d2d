"""Register map, interrupt, error log and injection tests"""

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import apl_sim
from ctrl_bench import (
    BUILD,
    ERROR_EVENTS,
    ERROR_LOG_DEPTH,
    HEADER,
    LOOKUP_LATENCY,
    OPCODES,
    PARAMS,
    CtrlBench,
    descriptor,
)
from ctrl_sources import SOURCES

H = HEADER
# Allocators 0 to 15 and 17 to 31; 16 holds the rule IDs and has no counts
ALLOCATORS = 32
RULE_ALLOCATOR = 16
SIZE_CLASSES = 6
FREE_COUNT_MASK = (1 << 20) - 1

# Register map from the specification: name, access, reset value, writable mask
RO, RW, W1C, WO, CLEAR = "RO", "RW", "W1C", "WO", "RO, write clears"
REGISTERS = [
    ("ID", RO, 0x41504C4D, 0),
    ("VERSION", RO, 0x00010000, 0),
    ("BUILD_VRF_COUNT", RO, PARAMS["vrf_count"], 0),
    ("BUILD_RESULT_DEPTH", RO, PARAMS["result_depth"], 0),
    ("BUILD_HOST_BUCKETS", RO, PARAMS["host_buckets"], 0),
    ("BUILD_NEXT_HOP_DEPTH", RO, PARAMS["next_hop_depth"], 0),
    ("BUILD_ECMP_GROUPS", RO, PARAMS["ecmp_groups"], 0),
    ("BUILD_ECMP_MAX_BUCKETS", RO, PARAMS["ecmp_max_buckets"], 0),
    ("BUILD_ACL_GROUPS", RO, PARAMS["acl_groups"], 0),
    ("BUILD_ACL_BUCKETS", RO, PARAMS["acl_buckets"], 0),
    ("BUILD_ACL_RULES", RO, PARAMS["acl_rules"], 0),
    ("BUILD_ACL_OVERFLOW", RO, PARAMS["acl_overflow"], 0),
    ("BUILD_LATENCY", RO, LOOKUP_LATENCY, 0),
    ("BUILD_QUEUES", RO, 0x10404020, 0),
    ("STATUS", RO, 0, 0),
    ("CMD_SPACE", RO, 32, 0),
    ("CMD_NEXT_SEQ", RO, 0, 0),
    ("CPL_COUNT", RO, 0, 0),
    ("CPL_NEXT_SEQ", RO, 0, 0),
    ("IRQ_STATUS", W1C, 0, 0),
    ("IRQ_ENABLE", RW, 0, 0x3F),
    ("ECC_SINGLE_COUNT", CLEAR, 0, 0),
    ("ECC_DOUBLE_COUNT", CLEAR, 0, 0),
    ("ERRLOG_STATUS", CLEAR, 0, 0),
    ("ERRLOG_HEAD", RO, 0, 0),
    ("ERRLOG_POP", WO, 0, 0),
    ("EPOCH", RO, 0, 0),
    ("ALLOC_LOST", RO, 0, 0),
    ("MISS_ACTION", RW, 1, 0x3),
    ("MISS_DATA", RW, 0, 0xFFFFFFFF),
    ("ACL_DEFAULT_ACTION", RW, 0, 0xFFFF000F),
    ("ACL_DEFAULT_INDEX", RW, 0, 0x3FFF0FFF),
    ("SCRUB_INTERVAL", RW, 0, 0xFFFF),
    ("ECC_INJECT", RW, 0, 0x013F1F0C),
    ("ECC_INJECT_ADDR", RW, 0, 0xFFFFF),
    ("BUILD_EXT_DEPTH", RO, PARAMS["ext_depth"], 0),
    ("BUILD_ANCHOR_BUCKETS", RO, PARAMS["anchor_buckets"], 0),
] + [(f"BUILD_NODE_DEPTH{s}", RO, PARAMS["node_depth"][s - 1], 0) for s in range(1, 15)]


def offset_of(name):
    if name.startswith("BUILD_NODE_DEPTH"):
        return 0x040 + 4 * (int(name[len("BUILD_NODE_DEPTH") :]) - 1)
    return H[f"APL_{name}"]


def class_present(allocator, size_class):
    if allocator == RULE_ALLOCATOR:
        return False
    if allocator == 15:
        return 3 <= size_class <= 5
    if allocator == 14:
        return size_class <= 5
    return size_class <= 4


def error_event(valid, double, source, addr):
    """apl_bank_error_t as {valid, double_error, source, addr}"""
    return (valid << 23) | (double << 22) | (source << 20) | addr


class ErrorLogModel:
    """Error log and counters as the specification describes them"""

    def __init__(self):
        self.entries = []
        self.dropped = 0
        self.single = 0
        self.double = 0

    def cycle(self, events):
        for table, source, addr, double in events:
            if not double:
                self.single += 1
                continue
            self.double += 1
            entry = (table, source, addr)
            if self.entries and self.entries[-1] == entry:
                continue
            if len(self.entries) < ERROR_LOG_DEPTH:
                self.entries.append(entry)
            else:
                self.dropped = min(self.dropped + 1, 0xFFFF)


async def started(dut, seed, init=True):
    bench = CtrlBench(dut, seed)
    await bench.start()
    await bench.reset()
    if init:
        await bench.init(10)
    return bench


async def inject(bench, model, events):
    """Drive one cycle of error events, (port, table, source, addr, double) each"""
    packed = tables = 0
    for port, table, source, addr, double in events:
        packed |= error_event(1, double, source, addr) << (24 * port)
        tables |= table << (6 * port)
    bench.inputs["error_event"] = packed
    bench.inputs["error_table"] = tables
    await bench.run(1)
    bench.inputs["error_event"] = 0
    model.cycle([(t, s, a, d) for _, t, s, a, d in sorted(events)])


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_register_map(dut):
    """Every register's reset value and access type, from the first cycle after reset"""
    bench = CtrlBench(dut, 41)
    await bench.start()
    await bench.reset()

    bench.log.info("an AXI4-Lite write and read offered in cycle 0")
    write = cocotb.start_soon(bench.reg_write(H["APL_SCRUB_INTERVAL"], 0x1234))
    await write
    assert bench.events["axil_aw"][-1] == bench.cycle0
    assert await bench.reg_read(H["APL_SCRUB_INTERVAL"]) == 0x1234
    await bench.reg_write(H["APL_SCRUB_INTERVAL"], 0)

    bench.log.info("reset values before init")
    for name, access, reset, _ in REGISTERS:
        value = await bench.reg_read(offset_of(name))
        assert value == reset, f"{name} reads {value:#x} after reset, expected {reset:#x}"
    progress = await bench.reg_read(H["APL_INIT_PROGRESS"])
    assert 0 < progress < bench.cycle - bench.cycle0 + 1, f"INIT_PROGRESS {progress}"
    for allocator in range(ALLOCATORS):
        for size_class in range(8):
            assert await bench.reg_read(0x400 + 32 * allocator + 4 * size_class) == 0

    bench.log.info("access types")
    for name, access, reset, mask in REGISTERS:
        offset = offset_of(name)
        current = reset
        for pattern in (0xFFFFFFFF, 0x5AA55AA5, 0x00000000):
            if name == "ECC_INJECT":
                # GO is checked by the injection test
                pattern &= ~1
            await bench.reg_write(offset, pattern)
            value = await bench.reg_read(offset)
            if access == RW:
                if not (name == "MISS_ACTION" and pattern & 3 == 3):
                    current = pattern & mask
                assert value == current, f"{name} read {value:#x} after writing {pattern:#x}"
            elif access == WO:
                assert value == 0, f"{name} reads {value:#x}"
            else:
                assert value == reset, f"{access} {name} changed to {value:#x} by a write"
        await bench.reg_write(offset, reset if access == RW else 0)

    bench.log.info("byte strobes and the plain output ports")
    await bench.reg_write(H["APL_MISS_DATA"], 0x11223344)
    await bench.reg_write(H["APL_MISS_DATA"], 0xAABBCCDD, strobes=0b0110)
    assert await bench.reg_read(H["APL_MISS_DATA"]) == 0x11BBCC44
    await bench.reg_write(H["APL_MISS_ACTION"], 2)
    await bench.reg_write(H["APL_MISS_ACTION"], 3)
    await bench.reg_write(H["APL_ACL_DEFAULT_ACTION"], (0x1234 << 16) | 0xE)
    await bench.reg_write(H["APL_ACL_DEFAULT_INDEX"], (0x2345 << 16) | 0xABC)
    await bench.reg_write(H["APL_SCRUB_INTERVAL"], 0x0777)
    await bench.run(2)
    assert int(dut.miss_action.value) == 2, "a write of 3 changed MISS_ACTION"
    assert int(dut.miss_data.value) == 0x11BBCC44
    assert int(dut.scrub_interval.value) == 0x777
    # apl_acl_action_t, from bit 0: action, redirect, policer, policer_valid, counter, counter_valid
    action = int(dut.acl_default_action.value)
    assert action & 3 == 2 and (action >> 2) & 0xFFFF == 0x1234
    assert (action >> 18) & 0xFFF == 0xABC and (action >> 30) & 1 == 1
    assert (action >> 31) & 0x3FFF == 0x2345 and (action >> 45) & 1 == 1

    bench.log.info("undefined addresses read zero and ignore writes")
    defined = {offset_of(name) for name, *_ in REGISTERS} | {H["APL_INIT_PROGRESS"]}
    for offset in range(0, 0x400, 4):
        if offset not in defined:
            await bench.reg_write(offset, 0xFFFFFFFF)
            assert await bench.reg_read(offset) == 0, f"undefined {offset:#x} reads non-zero"
    assert await bench.reg_read(H["APL_MISS_DATA"]) == 0x11BBCC44
    assert await bench.reg_read(H["APL_SCRUB_INTERVAL"]) == 0x777
    bench.log.info(f"{len(REGISTERS)} registers and {0x100 - len(defined)} undefined words checked")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_init_and_status(dut):
    """Init progress, STATUS, queue views, epoch state, free counts and ALLOC_LOST"""
    bench = await started(dut, 42, init=False)
    depth = PARAMS["init_depth"]

    bench.log.info(f"INIT_PROGRESS counts to the deepest table, {depth} in the {BUILD} build")
    values = [await bench.reg_read(H["APL_INIT_PROGRESS"]) for _ in range(4)]
    assert values == sorted(values) and values[-1] <= depth
    assert await bench.reg_read(H["APL_STATUS"]) == 0
    await bench.until(lambda: bench.cycle - bench.cycle0 > min(depth, 3000) + 2, limit=4000)
    if depth <= 3000:
        assert await bench.reg_read(H["APL_INIT_PROGRESS"]) == depth
    bench.inputs["init_done"] = 1
    await bench.run(2)
    assert await bench.reg_read(H["APL_STATUS"]) == 3
    assert await bench.reg_read(H["APL_IRQ_STATUS"]) == H["APL_IRQ_INIT_DONE"]

    bench.log.info("queue views follow pushes and completions")
    for _ in range(3):
        await bench.push(descriptor(OPCODES["NOP"]))
    await bench.until(lambda: bench.completion_count() == 3, what="completions")
    assert await bench.reg_read(H["APL_CMD_NEXT_SEQ"]) == 3
    assert await bench.reg_read(H["APL_CPL_NEXT_SEQ"]) == 3
    assert await bench.reg_read(H["APL_CPL_COUNT"]) == 3
    assert await bench.reg_read(H["APL_CMD_SPACE"]) == 32

    bench.log.info("epoch state and deferred-free level")
    bench.inputs["epoch_busy"] = 0b1010
    bench.inputs["deferred_level"] = 64
    bench.epoch = 3
    await bench.run(2)
    assert await bench.reg_read(H["APL_EPOCH"]) == 3 | (0b1010 << 4) | (64 << 16)
    assert await bench.reg_read(H["APL_STATUS"]) == 1, "IDLE with deferred frees waiting"
    bench.inputs["deferred_level"] = 0
    bench.inputs["frees_pending"] = 1
    await bench.run(2)
    assert await bench.reg_read(H["APL_STATUS"]) == 1, "IDLE with a free on its way back"
    bench.inputs["frees_pending"] = 0

    bench.log.info("free counts of every allocator and class")
    counts = [[bench.rng.getrandbits(20) for _ in range(SIZE_CLASSES)] for _ in range(ALLOCATORS)]
    packed = 0
    for allocator in range(ALLOCATORS):
        for size_class in range(SIZE_CLASSES):
            packed |= counts[allocator][size_class] << (20 * (SIZE_CLASSES * allocator + size_class))
    bench.inputs["free_count"] = packed
    await bench.run(2)
    for allocator in range(ALLOCATORS):
        for size_class in range(8):
            value = await bench.reg_read(0x400 + 32 * allocator + 4 * size_class)
            present = size_class < SIZE_CLASSES and class_present(allocator, size_class)
            want = counts[allocator][size_class] if present else 0
            assert value == want, f"FREE_COUNT({allocator}, {size_class}) reads {value:#x}"

    bench.log.info("ALLOC_LOST keeps each lost allocator until reset")
    bench.inputs["alloc_lost"] = 1 << 14
    await bench.run(1)
    bench.inputs["alloc_lost"] = 1 << 3
    await bench.run(1)
    bench.inputs["alloc_lost"] = 0
    await bench.run(2)
    assert await bench.reg_read(H["APL_ALLOC_LOST"]) == (1 << 14) | (1 << 3)
    assert await bench.reg_read(H["APL_IRQ_STATUS"]) & H["APL_IRQ_ALLOC_LOST"]
    await bench.reset()
    assert await bench.reg_read(H["APL_ALLOC_LOST"]) == 0


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_interrupts(dut):
    """IRQ_STATUS sources, IRQ_ENABLE, write-1-to-clear and the irq level"""
    bench = await started(dut, 43)
    status = H["APL_IRQ_STATUS"]
    enable = H["APL_IRQ_ENABLE"]

    bench.log.info("INIT_DONE is set and stays masked until enabled")
    assert await bench.reg_read(status) == H["APL_IRQ_INIT_DONE"]
    assert not int(dut.irq.value)
    await bench.reg_write(enable, H["APL_IRQ_INIT_DONE"])
    await bench.run(1)
    assert int(dut.irq.value)
    await bench.reg_write(status, H["APL_IRQ_INIT_DONE"])
    await bench.run(1)
    assert not int(dut.irq.value) and await bench.reg_read(status) == 0

    bench.log.info("COMPLETION is set by a posted completion")
    await bench.reg_write(enable, 0x3F)
    await bench.push(descriptor(OPCODES["NOP"]))
    await bench.until(lambda: int(dut.irq.value), what="completion irq")
    assert await bench.reg_read(status) == H["APL_IRQ_COMPLETION"]
    await bench.reg_write(status, 0xFFFFFFFE)
    assert await bench.reg_read(status) == H["APL_IRQ_COMPLETION"], "W1C cleared a bit written 0"
    await bench.reg_write(status, H["APL_IRQ_COMPLETION"])
    assert await bench.reg_read(status) == 0

    bench.log.info("ECC and allocator sources")
    model = ErrorLogModel()
    await inject(bench, model, [(0, 3, 0, 5, 0)])
    await inject(bench, model, [(1, 17, 1, 6, 1)])
    bench.inputs["alloc_lost"] = 1
    await bench.run(1)
    bench.inputs["alloc_lost"] = 0
    await bench.run(4)
    want = H["APL_IRQ_ECC_SINGLE"] | H["APL_IRQ_ECC_DOUBLE"] | H["APL_IRQ_ALLOC_LOST"]
    assert await bench.reg_read(status) == want

    bench.log.info("a source active in the cycle of the clear sets its bit again")
    bench.inputs["error_event"] = error_event(1, 0, 2, 9)
    await bench.run(2)
    await bench.reg_write(status, 0x3F)
    assert await bench.reg_read(status) == H["APL_IRQ_ECC_SINGLE"]
    bench.inputs["error_event"] = 0
    await bench.run(4)
    await bench.reg_write(status, 0x3F)
    assert await bench.reg_read(status) == 0

    bench.log.info("irq follows IRQ_STATUS AND IRQ_ENABLE for each bit")
    await inject(bench, model, [(2, 8, 0, 1, 1), (3, 9, 0, 1, 0)])
    await bench.run(4)
    for bit in range(6):
        await bench.reg_write(enable, 1 << bit)
        await bench.run(1)
        on = bool((await bench.reg_read(status)) >> bit & 1)
        assert bool(int(dut.irq.value)) == on, f"irq {int(dut.irq.value)} with only bit {bit} enabled"
    await bench.reg_write(enable, 0)
    bench.log.info(f"irq was high in {bench.irq_cycles} cycles")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_error_log(dut):
    """Logging order, repeats, drops, pops, counters and their clears"""
    bench = await started(dut, 44)
    model = ErrorLogModel()
    rng = bench.rng
    # Ports carry ascending table ids, the allocator port last
    port_tables = [0, 7, 17, 21, 30, 14]

    def event(port, double=1, addr=None):
        source = 3 if port == ERROR_EVENTS - 1 else rng.randrange(3)
        return (port, port_tables[port], source, rng.randrange(1 << 20) if addr is None else addr, double)

    async def check_log():
        await bench.run(4)
        status = await bench.reg_read(H["APL_ERRLOG_STATUS"])
        assert status & 0x1F == len(model.entries), f"log holds {status & 0x1F}, model {len(model.entries)}"
        assert status >> 16 == model.dropped, f"dropped {status >> 16}, model {model.dropped}"
        assert await bench.reg_read(H["APL_ECC_SINGLE_COUNT"]) == model.single
        assert await bench.reg_read(H["APL_ECC_DOUBLE_COUNT"]) == model.double

    async def pop_and_compare(count):
        for _ in range(count):
            head = await bench.reg_read(H["APL_ERRLOG_HEAD"])
            table, source, addr = model.entries.pop(0)
            assert head == (1 << 31) | (source << 26) | (table << 20) | addr, f"head {head:#x}"
            await bench.reg_write(H["APL_ERRLOG_POP"], 1)

    bench.log.info("errors of one cycle are logged in port order")
    await inject(bench, model, [event(5), event(1), event(3), event(0, double=0)])
    await check_log()
    await pop_and_compare(3)
    assert await bench.reg_read(H["APL_ERRLOG_HEAD"]) == 0

    bench.log.info("an error equal to the newest entry is not logged again")
    repeat = event(2, addr=0x1234)
    await inject(bench, model, [repeat])
    await inject(bench, model, [repeat])
    await inject(bench, model, [repeat, event(4)])
    await inject(bench, model, [repeat])
    await check_log()
    assert len(model.entries) == 3

    bench.log.info("a full log drops and counts, and writing ERRLOG_POP 0 pops nothing")
    for _ in range(8):
        await inject(bench, model, [event(port) for port in rng.sample(range(ERROR_EVENTS), 3)])
    await bench.reg_write(H["APL_ERRLOG_POP"], 0)
    await check_log()
    assert model.dropped > 0
    assert await bench.reg_read(H["APL_IRQ_STATUS"]) & H["APL_IRQ_LOG_DROP"]

    bench.log.info("random traffic with pops in between")
    for round_index in range(20):
        for _ in range(rng.randrange(1, 6)):
            ports = rng.sample(range(ERROR_EVENTS), rng.randrange(1, ERROR_EVENTS + 1))
            await inject(bench, model, [event(port, double=rng.random() < 0.7) for port in ports])
        await check_log()
        await pop_and_compare(rng.randrange(len(model.entries) + 1))

    bench.log.info("writes clear the counters and the dropped count")
    for name in ("ECC_SINGLE_COUNT", "ECC_DOUBLE_COUNT", "ERRLOG_STATUS"):
        await bench.reg_write(H[f"APL_{name}"], 0)
    model.single = model.double = model.dropped = 0
    await check_log()

    bench.log.info("the dropped count saturates at 0xFFFF")
    await pop_and_compare(0)
    while len(model.entries) < ERROR_LOG_DEPTH:
        await inject(bench, model, [event(len(model.entries) % ERROR_EVENTS)])
    packed = tables = 0
    for port in range(ERROR_EVENTS):
        packed |= error_event(1, 1, 0, port) << (24 * port)
        tables |= port_tables[port] << (6 * port)
    bench.inputs["error_event"] = packed
    bench.inputs["error_table"] = tables
    await bench.run(0xFFFF // ERROR_EVENTS + 10)
    bench.inputs["error_event"] = 0
    await bench.run(4)
    assert await bench.reg_read(H["APL_ERRLOG_STATUS"]) >> 16 == 0xFFFF
    assert await bench.reg_read(H["APL_ECC_DOUBLE_COUNT"]) > 0xFFFF
    bench.log.info("log, counters and drops matched the model")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_injection(dut):
    """ECC_INJECT starts one injection, holds while busy and reports SKIPPED"""
    bench = await started(dut, 45)
    inject_reg = H["APL_ECC_INJECT"]

    def word(go=1, bits=1, lane=0, target=0, allocator=0):
        return go | (bits << 2) | (lane << 8) | (target << 16) | (allocator << 24)

    bench.log.info("GO with two bits, lane 3, node bank 2")
    await bench.reg_write(H["APL_ECC_INJECT_ADDR"], 0xABCDE)
    await bench.reg_write(inject_reg, word(bits=2, lane=3, target=4))
    await bench.run(1)
    assert int(dut.ecc_inject_valid.value) and int(dut.ecc_inject_bits.value) == 2
    assert int(dut.ecc_inject_lane.value) == 3 and int(dut.ecc_inject_target.value) == 4
    assert int(dut.ecc_inject_addr.value) == 0xABCDE and not int(dut.ecc_inject_allocator.value)
    assert await bench.reg_read(inject_reg) == word(bits=2, lane=3, target=4)

    bench.log.info("writes wait while GO is set")
    await bench.reg_write(inject_reg, word(bits=1, lane=1, target=1))
    await bench.reg_write(H["APL_ECC_INJECT_ADDR"], 0x1)
    assert await bench.reg_read(inject_reg) == word(bits=2, lane=3, target=4)
    assert await bench.reg_read(H["APL_ECC_INJECT_ADDR"]) == 0xABCDE

    bench.log.info("done with SKIPPED clears GO and sets SKIPPED")
    bench.inputs["ecc_inject_done"] = 1
    bench.inputs["ecc_inject_skipped"] = 1
    await bench.run(1)
    bench.inputs["ecc_inject_done"] = 0
    bench.inputs["ecc_inject_skipped"] = 0
    await bench.run(1)
    assert not int(dut.ecc_inject_valid.value)
    assert await bench.reg_read(inject_reg) == word(go=0, bits=2, lane=3, target=4) | 2

    bench.log.info("the next GO clears SKIPPED, allocator targets are taken, extension banks' too")
    for target in (15, 17, 31):
        await bench.reg_write(inject_reg, word(bits=1, target=target, allocator=1))
        assert await bench.reg_read(inject_reg) == word(bits=1, target=target, allocator=1)
        assert int(dut.ecc_inject_valid.value) and int(dut.ecc_inject_target.value) == target
        bench.inputs["ecc_inject_done"] = 1
        await bench.run(1)
        bench.inputs["ecc_inject_done"] = 0
        await bench.run(1)

    bench.log.info("bits 0 or 3, flop tables and absent targets inject nothing")
    absent_acl = 24 + 2 * PARAMS["acl_groups"]
    for value in (
        word(bits=0, target=3),
        word(bits=3, target=3),
        word(bits=1, target=40),
        word(bits=1, target=43),
        word(bits=1, target=46),
        word(bits=1, target=63),
        word(bits=1, target=16, allocator=1),
    ) + ((word(bits=1, target=absent_acl),) if absent_acl < 40 else ()):
        await bench.reg_write(inject_reg, value)
        await bench.run(1)
        assert not int(dut.ecc_inject_valid.value), f"injection started by {value:#x}"
        assert await bench.reg_read(inject_reg) == value & ~1
    bench.log.info("injections started only where they can complete")


# Cycles from an error sideband event to the cycle the log takes it, through the event register
# and the packed-entry register
LOG_LAG = 2


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_error_log_pop_race(dut):
    """An ERRLOG_POP applied in the cycle the log takes new entries, and the cycles around it

    A pop goes ahead of the entries of its own cycle and of every later cycle. The write is
    applied in the cycle after the later of its AW and W transfers, and the log takes a burst
    LOG_LAG cycles after the cycle the sideband carries it."""
    bench = await started(dut, 45)
    tables = [0, 7, 17]
    filler = [(port % 3, tables[port % 3], 0, 0x100 + port, 1) for port in range(ERROR_LOG_DEPTH)]
    repeat = (1, tables[1], 0, 0x777, 1)
    taken = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.error_event.value):
                taken.append(bench.cycle + LOG_LAG)

    watcher = cocotb.start_soon(watch())

    async def empty(model):
        while model.entries:
            await bench.reg_write(H["APL_ERRLOG_POP"], 1)
            model.entries.pop(0)
        await bench.reg_write(H["APL_ERRLOG_STATUS"], 0)
        await bench.reg_write(H["APL_IRQ_STATUS"], H["APL_IRQ_LOG_DROP"])
        model.dropped = 0

    scenarios = {
        "full log, one new entry": (filler, [filler[0][:3] + (0x900, 1)]),
        "one entry, the same entry again": ([repeat], [repeat]),
    }
    orders = set()
    model = ErrorLogModel()
    for name, (setup, burst) in scenarios.items():
        for lead in range(-3, 6):
            await empty(model)
            for entry in setup:
                await inject(bench, model, [entry])
            await bench.run(4)
            taken.clear()

            # Start the write lead cycles before the burst, or the burst first for a negative lead
            if lead >= 0:
                writing = cocotb.start_soon(bench.reg_write(H["APL_ERRLOG_POP"], 1))
                await bench.run(lead)
                await inject(bench, ErrorLogModel(), burst)
            else:
                bursting = cocotb.start_soon(inject(bench, ErrorLogModel(), burst))
                await bench.run(-lead)
                writing = cocotb.start_soon(bench.reg_write(H["APL_ERRLOG_POP"], 1))
                await bursting
            await writing
            await bench.run(6)

            # Order the pop and the burst as the specification does
            applied = max(bench.events["axil_aw"][-1], bench.events["axil_w"][-1]) + 1
            appended = taken[0]
            entries = [event[1:5] for event in sorted(burst)]
            if applied <= appended:
                model.entries.pop(0)
                model.cycle(entries)
                orders.add("before" if applied < appended else "same")
            else:
                model.cycle(entries)
                model.entries.pop(0)
                orders.add("after")

            status = await bench.reg_read(H["APL_ERRLOG_STATUS"])
            irq = await bench.reg_read(H["APL_IRQ_STATUS"])
            text = f"{name}, pop applied in cycle {applied}, burst taken in cycle {appended}"
            assert status & 0x1F == len(model.entries), f"{text}: log holds {status & 0x1F}, model {len(model.entries)}"
            assert status >> 16 == model.dropped, f"{text}: dropped {status >> 16}, model {model.dropped}"
            assert bool(irq & H["APL_IRQ_LOG_DROP"]) == bool(model.dropped), f"{text}: IRQ_STATUS {irq:#x}"
            if model.entries:
                table, source, addr = model.entries[0]
                head = await bench.reg_read(H["APL_ERRLOG_HEAD"])
                assert head == (1 << 31) | (source << 26) | (table << 20) | addr, f"{text}: head {head:#x}"
            bench.log.info(f"{text}: {len(model.entries)} entries, {model.dropped} dropped")
    watcher.cancel()
    assert orders == {"before", "same", "after"}, f"pop orders reached: {sorted(orders)}"
    bench.log.info("pops before, with and after a burst matched the model")


@pytest.mark.parametrize("build", ["small", "default"])
def test_ctrl_registers(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_control_tb",
        "test_ctrl_registers",
        build=build,
        sources=SOURCES,
        seed=41,
        name=f"ctrl_registers_{build}",
    )
