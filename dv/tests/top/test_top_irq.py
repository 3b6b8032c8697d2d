"""Top-level interrupt tests"""

import bisect
import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from pyuvm import uvm_subscriber  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import route_commands as commands  # noqa: E402
import result_stage  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from apl_axi import REGISTERS  # noqa: E402
from apl_model import IPV4, STATUS_OK  # noqa: E402
from route_commands import insert, next_hop  # noqa: E402
from test_top_ecmp import POOL_ALLOCATOR, BuddyPool, PoolLostCounts  # noqa: E402
from test_top_host import HostTest, error_counts_clear  # noqa: E402
from test_top_routes import COMPLETION_QUEUE_DEPTH, RouteTest  # noqa: E402

SEED = 5309
NEXT_HOP_TABLE = result_stage.TABLE_NEXT_HOP

# irq may trail the register value that a response reports by a registered status and a
# registered output, so every check allows it this many cycles after the response
IRQ_FOLLOW = 2

HOLD_CYCLES = 400
QUIET_CYCLES = 300
POLL_READS = 200
LOG_ENTRIES = 16

# Next-hop entries that no route points at, so that no lookup reads them
SPARE_HOPS = range(200, 256)
IRQ_ALL = 0x3F
IRQ_NAMES = ("COMPLETION", "INIT_DONE", "ECC_SINGLE", "ECC_DOUBLE", "LOG_DROP", "ALLOC_LOST")

# Clear race, with a next-hop write's token placed in a request gap that the testbench places and
# its completion posted in the cycle after the token
RACE_SEED = 6607
RACE_HOP = 199
RACE_ROUTE = (0, IPV4, stimulus.top_bits(IPV4, 0x0A1F4400, 24), 24)
# Event cycles relative to the write's acceptance, which applies the write in the next cycle
RACE_OFFSETS = (1, 0, -1)
POST_DELAY = 1
RACE_SETTLE = 200
RACE_RECORD = 120
RACE_LEAD_IN = 8
STAGE_CYCLES = 1500
ALIGN_TRIES = 4
IRQ_STATUS_ADDRESS = REGISTERS["IRQ_STATUS"]


def bit_name(mask):
    return "+".join(name for bit, name in enumerate(IRQ_NAMES) if mask >> bit & 1) or "none"


class IrqWatch(uvm_subscriber):
    """The irq level of every cycle, kept as its changes"""

    def build_phase(self):
        self.cycles = []
        self.levels = []

    def write(self, sample):
        level = 0 if sample.in_reset else sample.irq
        if not self.levels or self.levels[-1] != level:
            self.cycles.append(sample.cycle)
            self.levels.append(level)

    def level(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        return self.levels[index] if index >= 0 else 0

    def first(self, level, start, end):
        """First cycle in [start, end] at the level, or None"""
        if self.level(start) == level:
            return start
        index = bisect.bisect_right(self.cycles, start)
        while index < len(self.cycles) and self.cycles[index] <= end:
            if self.levels[index] == level:
                return self.cycles[index]
            index += 1
        return None


@pyuvm.test()
class InterruptTest(PoolLostCounts, HostTest):
    """Every IRQ_STATUS source, masked and then enabled, under lookups and with the scoreboard on"""

    seed_offset = 410
    window = 8
    audits_host = False
    watchdog_cycles = 300000

    def build_phase(self):
        super().build_phase()
        self.irq = IrqWatch("irq", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.monitor.cycle_port.connect(self.irq.analysis_export)

    async def scenario(self):
        self.registers = self.env.registers
        self.spare = iter(SPARE_HOPS)
        self.rises = {}
        routes = stimulus.family_tree(self.build.vrf_count)
        await self.runner.run_all(
            [insert(*route, *stimulus.route_index(self.rng)) for route in routes], strict=True
        )
        self.traffic.heat(routes)
        await self.cycles(300)

        await self.init_done_case()
        await self.completion_case()
        await self.ecc_case(host.IRQ_ECC_SINGLE, bits=1, counter="ECC_SINGLE_COUNT")
        await self.ecc_case(host.IRQ_ECC_DOUBLE, bits=2, counter="ECC_DOUBLE_COUNT")
        await self.log_drop_case()
        await self.alloc_lost_case()
        await self.write("IRQ_ENABLE", 0)
        self.logger.info(
            "irq: rise after the response that showed the source, by bit: "
            + ", ".join(f"{bit_name(bit)} {lag:+d} cycles" for bit, lag in self.rises.items())
        )

    # Timed register access
    async def write(self, name, value):
        issued = self.cycle
        await self.registers.write(name, value)
        return issued, self.cycle

    async def read(self, name):
        issued = self.cycle
        value = await self.registers.read(name)
        return value, issued, self.cycle

    async def read_status(self, enable):
        """Read IRQ_STATUS and check that irq agrees with it and the enable around the read"""
        value, issued, returned = await self.read("IRQ_STATUS")
        await self.cycles(IRQ_FOLLOW + 1)
        want = int(bool(value & enable))
        seen = [self.irq.level(cycle) for cycle in range(issued, returned + IRQ_FOLLOW + 1)]
        if want not in seen:
            self.runner.fail(
                f"read IRQ_STATUS in cycles {issued} to {returned} with IRQ_ENABLE {enable:#x}",
                f"irq {want} in some cycle up to {IRQ_FOLLOW} after the response, as IRQ_STATUS {value:#x} AND "
                "IRQ_ENABLE says",
                f"irq {seen}",
            )
        return value

    async def poll(self, name, changed, text):
        """Read a register back to back until changed(value); returns (value, response cycle)"""
        for _ in range(POLL_READS):
            value, _, returned = await self.read(name)
            if changed(value):
                return value, returned
        self.runner.fail(text, f"{name} to show the source within {POLL_READS} reads", f"{name} {value:#x}")
        return value, None

    def expect_low(self, start, end, text):
        high = self.irq.first(1, start, end)
        if high is not None:
            self.runner.fail(text, f"irq low in cycles {start} to {end}", f"irq high in cycle {high}")
        return high is None

    # One source
    async def clear_all(self):
        """Mask and clear every bit, then check that irq has fallen"""
        await self.write("IRQ_ENABLE", 0)
        _, returned = await self.write("IRQ_STATUS", IRQ_ALL)
        await self.cycles(IRQ_FOLLOW + 1)
        return returned + IRQ_FOLLOW

    async def masked(self, bit, trigger, when):
        """Raise the source with its enable clear: the bit sets and irq stays low"""
        quiet = await self.clear_all()
        await trigger()
        status = await self.read_status(0)
        self.expect_low(quiet, self.cycle, f"{bit_name(bit)} source with IRQ_ENABLE 0 {when}")
        if not status & bit:
            self.runner.fail(f"{bit_name(bit)} source with IRQ_ENABLE 0 {when}", f"IRQ_STATUS bit {bit_name(bit)} set", f"IRQ_STATUS {status:#x}")
        self.logger.info(f"irq: {bit_name(bit)} set with its enable clear, IRQ_STATUS {status:#x}, irq low {when}")

    async def enabled(self, bit, trigger, when, cause_first=False):
        """Raise the source with only its enable set: irq rises, holds until the clear, then falls.

        trigger returns the cycle of the response that first showed the source and the cycle from
        which the source may act. With cause_first the bit is already set, and the enable write is
        the trigger."""
        if not cause_first:
            quiet = await self.clear_all()
            await self.write("IRQ_ENABLE", bit)
            if bit != host.IRQ_COMPLETION:
                await self.runner.run(model.Command(model.OP_NOP), strict=True)
            self.expect_low(quiet, self.cycle, f"IRQ_ENABLE {bit_name(bit)} before the source {when}")
        text = f"{bit_name(bit)} source with IRQ_ENABLE {bit_name(bit)} {when}"
        evidence, start = await trigger()
        if evidence is None:
            return
        await self.cycles(IRQ_FOLLOW + 1)
        rise = self.irq.first(1, start, evidence + IRQ_FOLLOW)
        if rise is None:
            self.runner.fail(text, f"irq high by cycle {evidence + IRQ_FOLLOW}, {IRQ_FOLLOW} after the response that showed the source", "irq low")
            return
        self.expect_low(start, rise - 1, text)
        self.rises[bit] = rise - evidence

        # Hold under traffic, clear the bit, and check the fall
        await self.cycles(HOLD_CYCLES)
        status = await self.read_status(bit)
        issued, returned = await self.write("IRQ_STATUS", bit)
        await self.cycles(IRQ_FOLLOW + 1)
        low = self.irq.first(0, rise, issued)
        if low is not None:
            self.runner.fail(text, f"irq high from cycle {rise} until the IRQ_STATUS write in cycle {issued}", f"irq low in cycle {low}")
        fall = self.irq.first(0, issued, returned + IRQ_FOLLOW)
        if fall is None:
            self.runner.fail(
                f"{text}, then IRQ_STATUS written {bit:#x} in cycles {issued} to {returned}",
                f"irq low by cycle {returned + IRQ_FOLLOW}",
                "irq high",
            )
            return
        await self.cycles(QUIET_CYCLES)
        self.expect_low(fall, self.cycle, f"{text}, after its clear")
        after = await self.read_status(bit)
        if after & bit:
            self.runner.fail(f"{text}, then IRQ_STATUS written {bit:#x}", "the bit clear", f"IRQ_STATUS {after:#x}")
        self.logger.info(
            f"irq: {bit_name(bit)} enabled {when}, irq high in cycles {rise} to {fall - 1} "
            f"(IRQ_STATUS {status:#x} before the clear, {after:#x} after)"
        )

    # Sources
    async def init_done_case(self):
        """INIT_DONE was set by the init sweep while IRQ_ENABLE held its reset value"""
        status = await self.read_status(0)
        self.expect_low(0, self.cycle, "reset, init sweep and setup with IRQ_ENABLE at its reset value")
        if not status & host.IRQ_INIT_DONE:
            self.runner.fail("init sweep, then IRQ_STATUS", "INIT_DONE set", f"IRQ_STATUS {status:#x}")

        async def enable():
            issued, returned = await self.write("IRQ_ENABLE", host.IRQ_INIT_DONE)
            return returned, issued

        await self.write("IRQ_STATUS", IRQ_ALL & ~host.IRQ_INIT_DONE)
        await self.enabled(host.IRQ_INIT_DONE, enable, "after the init sweep", cause_first=True)

    async def completion_case(self):
        async def route_change():
            route = (0, model.IPV4, stimulus.top_bits(model.IPV4, 0x0A1E0000 | self.rng.getrandbits(8) << 8, 24), 24)
            start = self.cycle
            ticket = self.runner.submit(insert(*route, 3), strict=True)
            await ticket.done.wait()
            self.traffic.heat([route])
            return ticket.counted, start

        async def masked():
            await route_change()

        await self.masked(host.IRQ_COMPLETION, masked, "by a route insert")
        await self.enabled(host.IRQ_COMPLETION, route_change, "by a route insert")

    async def ecc_case(self, bit, bits, counter):
        """A corrected or an uncorrectable error in a spare next-hop entry, read once by audit"""
        broken = []

        async def audit_read():
            index = next(self.spare)
            word = model.word_next_hop(index)
            await self.runner.inject(NEXT_HOP_TABLE, index, 0, bits, word)
            broken.append((index, word if bits == 2 else None))
            before, _, _ = await self.read(counter)
            start = self.cycle
            read = host.audit(model.OP_AUDIT_READ, NEXT_HOP_TABLE, index)
            self.runner.submit(read)
            _, evidence = await self.poll(counter, lambda value: value > before, f"audit read of next hop {index} with {bits} bits inverted")
            await self.runner.settle()
            expected = host.ECC_CORRECTED if bits == 1 else host.ECC_UNCORRECTABLE
            if read.completion is None or read.completion.ecc != expected:
                ecc = None if read.completion is None else read.completion.ecc
                self.runner.fail(host.audit_text(read), f"ecc {expected}", f"ecc {ecc}")
            return evidence, start

        async def masked():
            await audit_read()

        await self.masked(bit, masked, f"by an audit read of a next hop with {bits} bits inverted")
        await self.enabled(bit, audit_read, f"by an audit read of a next hop with {bits} bits inverted")
        await self.repair(broken)

    async def log_drop_case(self):
        """Fill the error log with maintenance errors, then one more is dropped"""
        broken = []
        await error_counts_clear(self.registers)

        async def uncorrectable_reads(count):
            reads = []
            for _ in range(count):
                index = next(self.spare)
                word = model.word_next_hop(index)
                await self.runner.inject(NEXT_HOP_TABLE, index, 0, 2, word)
                broken.append((index, word))
                reads.append(host.audit(model.OP_AUDIT_READ, NEXT_HOP_TABLE, index))
            return reads

        async def fill():
            reads = await uncorrectable_reads(LOG_ENTRIES + 1)
            await self.runner.run_all(reads)
            status, _, _ = await self.read("ERRLOG_STATUS")
            entries, dropped = status & host.ERRLOG_COUNT_MASK, status >> host.ERRLOG_DROPPED_SHIFT
            if (entries, dropped) != (LOG_ENTRIES, 1):
                self.runner.fail(
                    f"{LOG_ENTRIES + 1} audit reads of uncorrectable next-hop entries with an empty log",
                    f"ERRLOG_STATUS {LOG_ENTRIES} entries and 1 dropped",
                    f"{entries} entries and {dropped} dropped",
                )

        async def one_more():
            reads = await uncorrectable_reads(1)
            before, _, _ = await self.read("ERRLOG_STATUS")
            start = self.cycle
            self.runner.submit(reads[0])
            _, evidence = await self.poll(
                "ERRLOG_STATUS", lambda value: value >> 16 > before >> 16, "audit read of an uncorrectable word with the log full"
            )
            await self.runner.settle()
            return evidence, start

        await self.masked(host.IRQ_LOG_DROP, fill, "by a full error log")
        await self.enabled(host.IRQ_LOG_DROP, one_more, "by a full error log")
        await self.repair(broken)
        await error_counts_clear(self.registers)

    async def alloc_lost_case(self):
        """Break a pool bitmap word that holds a free block, then a group create finds it"""
        pool = BuddyPool(self.build.ecmp_groups + 8)
        for group in range(len(stimulus.GROUP_MEMBERS)):
            pool.allocate(group)
        groups = iter(range(len(stimulus.GROUP_MEMBERS), self.build.ecmp_groups))
        await error_counts_clear(self.registers)

        async def lose_word():
            size_class, word = pool.free_words()[0]
            address = size_class << 17 | word
            await self.runner.inject(POOL_ALLOCATOR, address, 0, 2, None, allocator=True)
            pool.broken.append((size_class, word))
            before, _, _ = await self.read("ERRLOG_STATUS")
            group = next(groups)
            start = self.cycle
            ticket = self.runner.submit(commands.group_create(group, stimulus.FORWARD_HOPS[:3]), strict=True)
            _, evidence = await self.poll(
                "ERRLOG_STATUS",
                lambda value: value & host.ERRLOG_COUNT_MASK > before & host.ERRLOG_COUNT_MASK,
                f"group create {group} after pool bitmap word {address:#x} was broken",
            )
            await ticket.done.wait()
            pool.lose_broken()
            pool.allocate(group)
            self.pool_lost = True
            lost = await self.registers.read("ALLOC_LOST")
            entries = await host.error_log(self.registers)
            expected = [(POOL_ALLOCATOR, address, host.SOURCE_ALLOCATOR)]
            if ticket.status != STATUS_OK or lost != 1 << POOL_ALLOCATOR or entries != expected:
                self.runner.fail(
                    f"group create {group} after pool bitmap word {address:#x} was broken",
                    f"OK, ALLOC_LOST {1 << POOL_ALLOCATOR:#x}, log {host.log_text(expected)}",
                    f"{commands.status_name(ticket.status)}, ALLOC_LOST {lost:#x}, log {host.log_text(entries)}",
                )
            return evidence, start

        async def masked():
            await lose_word()

        await self.masked(host.IRQ_ALLOC_LOST, masked, "by a group create that finds a broken pool bitmap word")
        await self.enabled(host.IRQ_ALLOC_LOST, lose_word, "by a group create that finds a broken pool bitmap word")

    async def repair(self, broken):
        """Write the broken spare entries back to zero and clear the counters and the log"""
        writes = [
            host.audit(model.OP_AUDIT_WRITE, NEXT_HOP_TABLE, index, repairs=word)
            for index, word in broken
        ]
        await self.runner.run_all(writes)
        await error_counts_clear(self.registers)


class GapPattern:
    """Request pauses: none, except in the planned cycles"""

    def __init__(self, monitor):
        self.monitor = monitor
        self.planned = set()
        self.lead = 1

    def __iter__(self):
        return self

    def __next__(self):
        return self.monitor.cycle + self.lead in self.planned


class PortRecord(uvm_subscriber):
    """Every cycle sample of a short window"""

    def build_phase(self):
        self.recording = False
        self.samples = {}

    def write(self, sample):
        if self.recording:
            self.samples[sample.cycle] = sample

    def start(self):
        self.samples = {}
        self.recording = True

    def gaps(self):
        """Cycles of the window in which the request port took no request"""
        return [cycle for cycle, sample in sorted(self.samples.items()) if not sample.request_taken]

    def accepted(self, address):
        """Cycle in which a register write to address was accepted: the later of its AW and W transfers"""
        cycles = sorted(self.samples)
        aw = next((cycle for cycle in cycles if self.samples[cycle].register_address_taken and self.samples[cycle].register_address == address), None)
        w = next((cycle for cycle in cycles if self.samples[cycle].register_data_taken), None)
        return None if aw is None or w is None else max(aw, w)

    def result_of(self, cycle):
        """Result of the request accepted in cycle, or None"""
        sample = self.samples.get(cycle)
        if sample is None or not sample.request_taken:
            return None
        tag = model.Request.unpack(sample.request_data).tag
        for later in sorted(self.samples):
            seen = self.samples[later]
            if later > cycle and seen.result_taken:
                result = model.Result.unpack(seen.result_data)
                if result.tag == tag:
                    return result
        return None


def race_data(number):
    return 0x7A000000 | number


@pyuvm.test()
class InterruptClearRaceTest(RouteTest):
    """A completion posted in the cycle in which an IRQ_STATUS write clears its bit, and one and two cycles before.

    Lookups are sent on every cycle, so that a commit token can enter only in a request gap that the
    testbench places. The sequencer posts a completion in the cycle after its token enters, so the
    cycle after the gap is the cycle of the COMPLETION event. The write is accepted in the cycle of
    its later AW or W transfer, which the port monitor records, and is applied in the cycle after
    it."""

    seed_offset = 420
    window = 80

    def build_phase(self):
        super().build_phase()
        self.irq = IrqWatch("irq", self)
        self.record = PortRecord("record", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.monitor.cycle_port.connect(self.irq.analysis_export)
        self.env.monitor.cycle_port.connect(self.record.analysis_export)

    async def scenario(self):
        registers = self.env.registers
        self.monitor.watch_registers = True
        self.gaps = GapPattern(self.monitor)
        self.write_lag = RACE_LEAD_IN + 2
        await self.runner.run_all([next_hop(RACE_HOP, data=race_data(0)), insert(*RACE_ROUTE, RACE_HOP)], strict=True)
        self.traffic.heat([RACE_ROUTE])
        await self.cycles(300)
        await registers.write("IRQ_ENABLE", host.IRQ_COMPLETION)

        # Measure the write's acceptance and the gap's place with no command waiting
        await self.gapless()
        if not await self.calibrate():
            return
        await self.loaded()

        for number, offset in enumerate(RACE_OFFSETS, start=1):
            await self.race_case(number, offset)
        await registers.write("IRQ_ENABLE", 0)
        await registers.write("IRQ_STATUS", IRQ_ALL)
        self.monitor.watch_registers = False

    # Traffic modes
    async def gapless(self):
        """Requests on every cycle, all aimed at the race route, and the output always ready"""
        self.saved = (self.traffic.hot_share, self.traffic.bad_vrf)
        self.traffic.hot_share, self.traffic.bad_vrf = 1.0, 0.0
        self.consumer.set_ready(1)
        self.driver.source.set_pause_generator(self.gaps)
        await self.cycles(RACE_SETTLE)

    async def loaded(self):
        self.traffic.hot_share, self.traffic.bad_vrf = self.saved
        self.driver.set_load(self.load)
        self.consumer.set_ready(self.ready)
        await self.cycles(RACE_SETTLE)

    async def timed_write(self, value, offset):
        """Write IRQ_STATUS with a request gap planned offset cycles from the write's acceptance.

        The write is issued a few cycles after the gap is planned, so that the pause can still be
        placed before it. Returns the start cycle, the acceptance cycle, the gap cycles and the
        cycle of the write response."""
        await RisingEdge(self.dut.clk)
        start = self.cycle
        self.gaps.planned = {start + self.write_lag + offset}
        self.record.start()
        await self.cycles(RACE_LEAD_IN)
        await self.env.registers.write("IRQ_STATUS", value)
        returned = self.cycle
        await self.cycles(RACE_RECORD)
        self.record.recording = False
        self.gaps.planned = set()
        return start, self.record.accepted(IRQ_STATUS_ADDRESS), self.record.gaps(), returned

    async def calibrate(self):
        """Find the write's lag from its call and the pause lead that puts a gap in a chosen cycle"""
        for attempt in range(ALIGN_TRIES):
            start, accepted, gaps, _ = await self.timed_write(0, 0)
            if accepted is not None and len(gaps) == 1:
                self.gaps.lead += gaps[0] - (start + self.write_lag)
                self.write_lag = accepted - start
                if gaps[0] == accepted:
                    self.logger.info(
                        f"race: IRQ_STATUS write accepted {self.write_lag - RACE_LEAD_IN} cycles after its call, "
                        f"pause lead {self.gaps.lead}, aligned after {attempt + 1} tries"
                    )
                    return True
            self.logger.info(f"race: calibration try {attempt + 1}, write accepted in {accepted}, gaps {gaps}")
        self.runner.fail(
            f"{ALIGN_TRIES} IRQ_STATUS writes of 0 under gapless lookups, each with one planned request gap",
            "one gap in the cycle of the write's acceptance",
            f"write accepted in cycle {accepted}, gaps in {gaps}",
        )
        return False

    # One case
    async def race_case(self, number, offset):
        runner = self.runner
        registers = self.env.registers
        when = {1: "in the same cycle as", 0: "one cycle before", -1: "two cycles before"}[offset]
        text = f"next-hop write completion posted {when} the IRQ_STATUS clear of COMPLETION"

        # Fill the completion queue, so that the next-hop write stages its word and waits for its turn
        await self.hold_completions()
        ticket = runner.submit(next_hop(RACE_HOP, data=race_data(number)), strict=True)
        await self.cycles(STAGE_CYCLES)
        held = await registers.read("CPL_COUNT")
        if held != COMPLETION_QUEUE_DEPTH or ticket.done.is_set():
            runner.fail(f"{text}: next-hop write behind a full completion queue", f"CPL_COUNT {COMPLETION_QUEUE_DEPTH}", f"{held}")

        # Read the records under gapless lookups, which leaves the write's token waiting for a gap
        await self.gapless()
        self.resume_completions()
        while len(runner.open) > 1:
            await self.cycles(10)
        runner.reading.clear()
        await self.cycles(50)
        pending = await registers.read("CPL_COUNT")
        await registers.write("IRQ_STATUS", IRQ_ALL)
        status = await registers.read("IRQ_STATUS")
        if pending or status & host.IRQ_COMPLETION or ticket.done.is_set():
            runner.fail(f"{text}: setup", "CPL_COUNT 0 and COMPLETION clear before the gap", f"CPL_COUNT {pending}, IRQ_STATUS {status:#x}")
        await self.cycles(20)

        # Clear the bit with the gap placed, then read it back
        start, accepted, gaps, returned = await self.timed_write(host.IRQ_COMPLETION, offset - POST_DELAY)
        status = await registers.read("IRQ_STATUS")
        await self.cycles(IRQ_FOLLOW + 1)
        end = self.cycle
        self.resume_completions()
        await ticket.done.wait()
        await self.loaded()

        # Check the alignment from the port monitor, and the commit from the results around the gap
        if accepted is None or len(gaps) != 1 or gaps[0] - accepted != offset - POST_DELAY:
            runner.fail(
                text,
                f"one request gap {offset - POST_DELAY:+d} cycles from the write's acceptance",
                f"write accepted in cycle {accepted}, gaps in {gaps}",
            )
            return
        gap = gaps[0]
        event = gap + POST_DELAY
        before, after = self.record.result_of(gap - 1), self.record.result_of(gap + 1)
        seen = tuple(None if result is None else result.next_hop_data for result in (before, after))
        if seen != (race_data(number - 1), race_data(number)):
            runner.fail(
                f"{text}: lookups accepted in cycles {gap - 1} and {gap + 1}, around the gap",
                f"next_hop_data {race_data(number - 1):#x}, then {race_data(number):#x}",
                " then ".join("no result" if data is None else f"{data:#x}" for data in seen),
            )

        # Check the bit and irq
        expect_set = offset >= 1
        if bool(status & host.IRQ_COMPLETION) != expect_set:
            runner.fail(
                f"{text} (event in cycle {event}, write accepted in cycle {accepted})",
                f"IRQ_STATUS COMPLETION {'set' if expect_set else 'clear'}",
                f"IRQ_STATUS {status:#x}",
            )
        self.expect_low(start, event - 1, f"{text}, before the event")
        settled = max(event, accepted) + 1 + IRQ_FOLLOW
        if expect_set:
            low = self.irq.first(0, settled, end)
            if low is not None:
                runner.fail(text, f"irq high from cycle {settled} to {end}", f"irq low in cycle {low}")
        else:
            self.expect_low(settled, end, f"{text}, after the write")
        self.logger.info(
            f"race: {text}: gap in cycle {gap}, event in cycle {event}, write accepted in cycle {accepted}, response in cycle {returned}, "
            f"IRQ_STATUS {status:#x}, irq {self.irq.level(end)} in cycle {end}"
        )
        await registers.write("IRQ_STATUS", IRQ_ALL)

    def expect_low(self, start, end, text):
        high = self.irq.first(1, start, end)
        if high is not None:
            self.runner.fail(text, f"irq low in cycles {start} to {end}", f"irq high in cycle {high}")


def test_top_irq_clear_race_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_irq",
        build="small",
        seed=RACE_SEED,
        name="top_irq/top_irq_clear_race_small",
        testcase=["InterruptClearRaceTest"],
    )


def test_top_irq_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_irq",
        build="small",
        seed=SEED,
        name="top_irq/top_irq_small",
        testcase=["InterruptTest"],
    )
