"""Top-level reset of the whole block state"""

import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import cocotb  # noqa: E402
import pyuvm  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

import acl_placement as placement  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import result_stage  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
from apl_axi import BLOCK_ID, COMPLETION_WINDOW, REGISTERS  # noqa: E402
from apl_model import IPV4  # noqa: E402
from route_commands import delete, insert  # noqa: E402
from test_top_ecmp import POOL_ALLOCATOR, BuddyPool  # noqa: E402
from test_top_host import HostTest  # noqa: E402

SEED = 7321
NEXT_HOP_TABLE = result_stage.TABLE_NEXT_HOP
RESP_OKAY, RESP_SLVERR = 0, 2

# Spare next hops that no route names, broken before the reset
DOUBLE_HOP = 200
SINGLE_HOP = 201

# Values left in the registers before the reset
SETTINGS = {
    "MISS_ACTION": model.ACTION_FORWARD,
    "MISS_DATA": 0x0BADF00D,
    "ACL_DEFAULT_ACTION": model.ACL_DENY | 0xC | 77 << 16,
    "ACL_DEFAULT_INDEX": 0x15550AAA,
    "IRQ_ENABLE": 0x3F,
}
SCRUB_SETTING = 48
CYCLE0_MISS_DATA = 0x5EED0001

# Channels offered from the edge that ends reset: name, port prefix and the cycle it must be accepted by
CYCLE0_CHANNELS = (
    ("s_axi read address", "s_axi_ar", 0),
    ("s_axil write address", "s_axil_aw", 0),
    ("s_axil write data", "s_axil_w", 1),
)

# Commands left in the queues at the reset
HELD_INSERTS = 6
HELD_NOPS = 4

# Beats 0x10 to 0x2F of a descriptor that is never finished: VRF 0x3FF, IPv4 /24 to next hop 1.
# A push after the reset that writes only its header and last beat must not see these bytes.
STALE_OFFSET = 0x10
STALE_BYTES = bytes([0xFF, 0x03, 0x00, 24, 0x01, 0x00, 0x00, 0x00] + [0] * 8 + [0x00, 0x00, 0x14, 0x0A] + [0] * 12)
PROBE = (0, IPV4, 0, 0)

IRQ_INIT_DONE = host.IRQ_INIT_DONE
STATUS_INIT_DONE = 1 << 0
STATUS_IDLE = commands.STATUS_IDLE


def reset_values(build):
    """Every register value of the register map in the first cycles after reset, before init ends"""
    geometry = commands.NODE_DEPTHS[build.name]
    values = {
        "ID": BLOCK_ID,
        "VERSION": 0x00010000,
        "BUILD_VRF_COUNT": build.vrf_count,
        "BUILD_RESULT_DEPTH": commands.RESULT_DEPTHS[build.name],
        "BUILD_HOST_BUCKETS": build.host_buckets,
        "BUILD_NEXT_HOP_DEPTH": build.next_hop_depth,
        "BUILD_ECMP_GROUPS": build.ecmp_groups,
        "BUILD_ECMP_MAX_BUCKETS": build.ecmp_max_buckets,
        "BUILD_ACL_GROUPS": build.acl_groups,
        "BUILD_ACL_BUCKETS": placement.BUCKETS[build.name],
        "BUILD_ACL_RULES": build.acl_rules,
        "BUILD_ACL_OVERFLOW": build.acl_overflow,
        "BUILD_LATENCY": build.lookup_latency,
        "BUILD_QUEUES": 0x10404020,
        "STATUS": 0,
        "CMD_SPACE": build.command_queue,
        "CMD_NEXT_SEQ": 0,
        "CPL_COUNT": 0,
        "CPL_NEXT_SEQ": 0,
        "IRQ_STATUS": 0,
        "IRQ_ENABLE": 0,
        "ECC_SINGLE_COUNT": 0,
        "ECC_DOUBLE_COUNT": 0,
        "ERRLOG_STATUS": 0,
        "ERRLOG_HEAD": 0,
        "ERRLOG_POP": 0,
        "EPOCH": 0,
        "ALLOC_LOST": 0,
        "MISS_ACTION": 1,
        "MISS_DATA": 0,
        "ACL_DEFAULT_ACTION": 0,
        "ACL_DEFAULT_INDEX": 0,
        "SCRUB_INTERVAL": 0,
        "ACL_RULES_USED": 0,
        "ACL_OVERFLOW_USED": 0,
        "ECC_INJECT": 0,
        "ECC_INJECT_ADDR": 0,
        "BUILD_EXT_DEPTH": build.ext_depth,
        "BUILD_ANCHOR_BUCKETS": build.anchor_buckets,
    }
    for stage, depth in enumerate(geometry, start=1):
        values[f"BUILD_NODE_DEPTH{stage}"] = depth
    return values


def register_address(name):
    if name.startswith("BUILD_NODE_DEPTH"):
        return commands.node_depth_address(int(name[len("BUILD_NODE_DEPTH") :]))
    return REGISTERS[name]


async def restart(test, length):
    """Stop the runner's tasks and hold rst_n low for the given cycles; returns the stopped runner"""
    old = test.runner
    for task in old.tasks:
        task.cancel()
    await FallingEdge(test.dut.clk)
    test.dut.rst_n.value = 0
    for _ in range(length):
        await FallingEdge(test.dut.clk)
    test.dut.rst_n.value = 1
    return old


async def first_handshakes(dut, channels):
    """Cycles after reset in which each channel is first valid and first accepted"""
    handshakes = {name: (getattr(dut, f"{port}valid"), getattr(dut, f"{port}ready")) for name, port, _ in channels}
    offered, accepted = {}, {}
    await RisingEdge(dut.clk)
    for cycle in range(200):
        await RisingEdge(dut.clk)
        for name, (valid, ready) in handshakes.items():
            if int(valid.value):
                offered.setdefault(name, cycle)
                if int(ready.value):
                    accepted.setdefault(name, cycle)
        if len(accepted) == len(handshakes):
            break
    return {name: offered.get(name) for name in handshakes}, {name: accepted.get(name) for name in handshakes}


def check_first_handshakes(runner, offered, accepted, channels):
    """Fail each channel not offered in cycle 0 or not accepted by its limit"""
    for channel, _, limit in channels:
        if offered[channel] != 0 or accepted[channel] is None or accepted[channel] > limit:
            runner.fail(
                f"{channel} offered from cycle 0 after reset",
                f"accepted by cycle {limit}",
                f"offered in cycle {offered[channel]}, accepted in cycle {accepted[channel]}",
            )


@pyuvm.test()
class ResetStateTest(HostTest):
    """Reset with every register, queue, counter, log and allocator away from its reset value, then
    the register map, the free counts, the init sweep and accesses in cycle 0"""

    seed_offset = 260
    window = 16
    audits_host = False
    checks_reset_rules = True

    async def scenario(self):
        # Drop what the first sample saw, because no edge had sampled rst_n low before it
        errors = self.scoreboard.reset_errors
        errors[:] = [error for error in errors if not error.startswith("cycle 0:")]

        routes = stimulus.family_tree(self.build.vrf_count)
        await self.runner.run_all([insert(*route, *stimulus.route_index(self.rng)) for route in routes], strict=True)
        self.traffic.heat(routes)

        # Leave state behind in every part of the block
        await self.set_registers()
        await self.break_words()
        await self.lose_pool_word()
        await self.env.registers.write("SCRUB_INTERVAL", SCRUB_SETTING)
        await self.hold_queues()
        await self.write_stale_beats()
        await self.check_left_state()

        # Reset under full request load, then check the block from cycle 0 to the end of init
        self.driver.set_load(1.0)
        in_flight = self.scoreboard.in_flight
        irq_high = await self.reset_with_accesses(3)
        self.logger.info(f"reset for 3 cycles with {in_flight} lookups in flight")
        await self.check_reset_registers()
        await self.wait_init()
        await self.cycles(2)
        self.driver.set_load(self.load)
        await self.check_after_init(irq_high)

        # Rebuild the tables under traffic, so that the base test deletes them and checks the counts
        await self.runner.run_all(stimulus.setup_commands(), strict=True)
        await self.runner.run_all([insert(*route, 2) for route in routes], strict=True)
        await self.cycles(600)

    # State before the reset
    async def set_registers(self):
        registers = self.env.registers
        words = {"MISS_ACTION": 1, "MISS_DATA": 0, "ACL_DEFAULT_ACTION": 0, "ACL_DEFAULT_INDEX": 0}
        for name, value in SETTINGS.items():
            issued = self.cycle
            await registers.write(name, value)
            if name in words:
                words[name] = value
                self.scoreboard.register_written(model.Registers.from_words(*words.values()), issued, self.cycle)
        await self.cycles(300)

    async def break_words(self):
        """A double-bit and a single-bit error in spare next hops, each read once by audit"""
        runner = self.runner
        await runner.inject(NEXT_HOP_TABLE, DOUBLE_HOP, 0, 2, model.word_next_hop(DOUBLE_HOP))
        await runner.inject(NEXT_HOP_TABLE, SINGLE_HOP, 0, 1, None)
        reads = [host.audit(model.OP_AUDIT_READ, NEXT_HOP_TABLE, index) for index in (DOUBLE_HOP, SINGLE_HOP)]
        await runner.run_all(reads)
        for command, ecc in zip(reads, (host.ECC_UNCORRECTABLE, host.ECC_CORRECTED)):
            if command.completion is None or command.completion.ecc != ecc:
                seen = None if command.completion is None else command.completion.ecc
                runner.fail(f"{host.audit_text(command)} before the reset", f"ecc {ecc}", f"ecc {seen}")

    async def lose_pool_word(self):
        """Break a pool bitmap word that holds a free block, then let a group create find it"""
        pool = BuddyPool(self.build.ecmp_groups + 8)
        for group in range(len(stimulus.GROUP_MEMBERS)):
            pool.allocate(group)
        size_class, word = pool.free_words()[0]
        address = size_class << 17 | word
        await self.runner.inject(POOL_ALLOCATOR, address, 0, 2, None, allocator=True)
        group = len(stimulus.GROUP_MEMBERS)
        await self.runner.run(commands.group_create(group, stimulus.FORWARD_HOPS[:3]), strict=True)
        self.logger.info(f"pool bitmap word {address:#x} broken and found by group create {group}")

    async def hold_queues(self):
        """Stop completion reads with inserts and NOPs completed but unread"""
        runner = self.runner
        runner.reading.clear()
        base = stimulus.ANCHORS[IPV4][1]
        for step in range(HELD_INSERTS):
            runner.submit(insert(0, IPV4, stimulus.top_bits(IPV4, base + (step << 8), 24), 24, 3), strict=True)
        for _ in range(HELD_NOPS):
            runner.submit(model.Command(model.OP_NOP))
        await self.until_register("CPL_COUNT", HELD_INSERTS + HELD_NOPS)

    async def write_stale_beats(self):
        if self.runner.waiting:
            raise AssertionError("stimulus: commands still waiting to be pushed before the stale beats")
        response = await self.env.commands.master.write(STALE_OFFSET, STALE_BYTES, size=3)
        if response.resp != RESP_OKAY:
            self.runner.fail("write beats 0x10 to 0x2F of a descriptor", "response OKAY", f"{response.resp}")

    async def check_left_state(self):
        """Every register that the reset must clear is away from its reset value"""
        expected = reset_values(self.build)
        left = {}
        for name in list(SETTINGS) + [
            "SCRUB_INTERVAL",
            "STATUS",
            "CMD_NEXT_SEQ",
            "CPL_COUNT",
            "CPL_NEXT_SEQ",
            "IRQ_STATUS",
            "ECC_SINGLE_COUNT",
            "ECC_DOUBLE_COUNT",
            "ERRLOG_STATUS",
            "ERRLOG_HEAD",
            "ALLOC_LOST",
            "ECC_INJECT",
            "ECC_INJECT_ADDR",
        ]:
            left[name] = await self.env.registers.read(name)
        same = [name for name, value in left.items() if value == expected[name]]
        self.logger.info("before the reset: " + ", ".join(f"{name} {value:#x}" for name, value in left.items()))
        if same:
            raise AssertionError(f"stimulus: {same} still at the reset value before the reset")
        if not int(self.dut.irq.value):
            raise AssertionError("stimulus: irq low before the reset with IRQ_ENABLE set")

    # Reset and cycle 0
    async def reset_with_accesses(self, length):
        """Reset, then offer a completion read and a register write from the edge that ends reset.

        Returns the cycles after reset in which irq was high, sampled until the caller's checks end."""
        old = await restart(self, length)

        # Start both accesses at once, so that they are offered in cycle 0
        read = cocotb.start_soon(self.env.commands.master.read(COMPLETION_WINDOW, 8, size=3))
        write = cocotb.start_soon(self.env.registers.master.write_dword(REGISTERS["MISS_DATA"], CYCLE0_MISS_DATA))
        watch = cocotb.start_soon(first_handshakes(self.dut, CYCLE0_CHANNELS))
        irq_high = []
        self.irq_watch = cocotb.start_soon(self.watch_irq(irq_high))
        issued = self.cycle

        # Hand over to a fresh runner once the scoreboard has taken the reset
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.runner = host.HostRunner(self, self.window)
        self.runner.cases = old.cases
        self.runner.start()

        response = await read
        await write
        self.scoreboard.register_written(model.Registers.from_words(1, CYCLE0_MISS_DATA, 0, 0), issued, self.cycle)
        offered, accepted = await watch
        self.logger.info(
            f"after reset: completion read {response.resp} data {bytes(response.data).hex()}, "
            f"first offered {offered}, first accepted {accepted}"
        )
        if response.resp != RESP_SLVERR or any(bytes(response.data)):
            self.runner.fail(
                "completion window read offered in cycle 0 with the queue emptied by reset",
                "SLVERR and zero data",
                f"response {response.resp}, data {bytes(response.data).hex()}",
            )
        check_first_handshakes(self.runner, offered, accepted, CYCLE0_CHANNELS)
        return irq_high

    async def watch_irq(self, high):
        dut = self.dut
        await RisingEdge(dut.clk)
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq.value):
                high.append(cycle)
            cycle += 1

    # Checks after the reset
    async def check_reset_registers(self):
        """Every register of the map at its reset value, read while the init sweep runs"""
        expected = reset_values(self.build)
        expected["MISS_DATA"] = CYCLE0_MISS_DATA
        wrong = []
        for name, value in expected.items():
            seen = await self.env.registers.master.read_dword(register_address(name))
            if seen != value:
                wrong.append(f"{name} {seen:#x}, expected {value:#x}")
        progress = await self.env.registers.read("INIT_PROGRESS")
        since = self.scoreboard.since_reset
        if since > self.build.init_depth:
            raise AssertionError(f"stimulus: register reads ran past the init sweep (cycle {since})")
        if not 0 < progress <= since:
            wrong.append(f"INIT_PROGRESS {progress} in cycle {since} of init")
        self.logger.info(
            f"register map read by cycle {since} after reset, INIT_PROGRESS {progress}, {len(wrong)} wrong"
        )
        if wrong:
            self.runner.fail(
                "reset in mid-traffic with every register changed, then the register map read during init",
                "the reset values of the register map (MISS_DATA as written in cycle 0)",
                "; ".join(wrong),
            )

    async def check_after_init(self, irq_high):
        runner = self.runner
        registers = self.env.registers
        first_accept = self.scoreboard.first_accept
        if first_accept != self.build.init_depth + 1:
            runner.fail(
                "request offered from cycle 0 after reset",
                f"accepted in cycle {self.build.init_depth + 1}",
                f"accepted in cycle {first_accept}",
            )

        # Check status, interrupts, allocators and the error counters after init
        status = await registers.read("STATUS")
        irq_status = await registers.read("IRQ_STATUS")
        self.irq_watch.cancel()
        if status != STATUS_INIT_DONE | STATUS_IDLE or irq_status != IRQ_INIT_DONE or irq_high:
            runner.fail(
                "init after the reset, with nothing pushed",
                "STATUS INIT_DONE and IDLE, IRQ_STATUS INIT_DONE alone, irq low throughout (IRQ_ENABLE 0)",
                f"STATUS {status:#x}, IRQ_STATUS {irq_status:#x}, irq high in {len(irq_high)} cycles "
                f"from cycle {irq_high[0] if irq_high else None}",
            )
        await self.check_free_counts("after the reset and init")
        lost = await registers.read("ALLOC_LOST")
        if lost:
            runner.fail("allocator bitmap word lost before the reset, then init", "ALLOC_LOST 0", f"{lost:#x}")

        # Push a descriptor whose unwritten beats must read zero, then audit the words broken before the reset
        self.env.commands.split = random.Random(self.seed + self.seed_offset + 5)
        probe_ticket = await runner.run(delete(*PROBE), strict=True)
        self.env.commands.split = None
        reads = [host.audit(model.OP_AUDIT_READ, NEXT_HOP_TABLE, index) for index in (DOUBLE_HOP, SINGLE_HOP)]
        await runner.run_all(reads)
        for command in reads:
            completion = command.completion
            if completion is None or (completion.ecc, completion.data) != (host.ECC_CLEAN, 0):
                seen = "none" if completion is None else f"ecc {completion.ecc} data {completion.data:#x}"
                runner.fail(f"{host.audit_text(command)} after reset and init", "ecc 0 and data 0", seen)
        counts = [await registers.read(name) for name in ("ECC_SINGLE_COUNT", "ECC_DOUBLE_COUNT", "ERRLOG_STATUS")]
        if any(counts):
            runner.fail(
                "audit reads of the next hops broken before the reset",
                "ECC_SINGLE_COUNT, ECC_DOUBLE_COUNT and ERRLOG_STATUS 0",
                f"{counts}",
            )
        self.logger.info(
            f"after init: STATUS {status:#x}, IRQ_STATUS {irq_status:#x}, probe delete answered "
            f"{commands.status_name(probe_ticket.status)} as seq {probe_ticket.seq}"
        )


def run(testcase, name):
    os.environ["APL_BUILD"] = "small"
    apl_sim.run("apl_top", "test_top_reset", build="small", seed=SEED, name=f"top_reset/{name}", testcase=testcase)


def test_top_reset_state_small():
    run(["ResetStateTest"], "top_reset_state_small")
