"""Top-level corner cases: errors during commits, repairs behind updates, the reserve and reset"""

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

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import trie_image as trie  # noqa: E402
from apl_model import IPV4, IPV6, STATUS_ECC_ERROR, STATUS_OK  # noqa: E402
from route_commands import delete, insert, replace  # noqa: E402
from test_top_host import HostTest, error_counts_clear  # noqa: E402
from test_top_reset import check_first_handshakes, first_handshakes, restart  # noqa: E402
from test_top_routes import FullTableTest, fill_prefix, route_text  # noqa: E402

SEED = 7321
CHAIN = 0x0A1B2C3D
BROKEN_STAGE = 3


def chain_route(length, address=CHAIN, vrf=0):
    return vrf, IPV4, stimulus.top_bits(IPV4, address, length), length


# Channels offered from the edge that ends reset: name, port prefix and the cycle it must be accepted by
CYCLE0_CHANNELS = (
    ("s_axil read address", "s_axil_ar", 0),
    ("s_axi write address", "s_axi_aw", 0),
    ("s_axi write data", "s_axi_w", 1),
)

# Single /8 routes added before the result table is filled
SINGLE_ROUTES = 8


def node_route(vrf, first_byte, length, index):
    """IPv4 route of a stage-1 node: first byte, then index in the length - 8 bits below it"""
    return vrf, IPV4, (first_byte << 24 | index << (32 - length)) & 0xFFFFFFFF, length


class CornerTest(HostTest):
    audits_host = False


@pyuvm.test()
class NodeErrorCommitTest(CornerTest):
    """A double-bit error in a stage node mid-walk while commits run, logged, repaired and re-added"""

    seed_offset = 210
    window = 8

    async def scenario(self):
        runner = self.runner
        registers = self.env.registers
        walker = host.TrieWalker(runner, self.build)
        chain = [chain_route(length) for length in (8, 16, 20, 24, 28, 32)]
        siblings = [chain_route(24, CHAIN ^ 0x100), chain_route(20, CHAIN ^ 0x2000), chain_route(16, CHAIN ^ 0x10000)]
        elsewhere = [chain_route(24, 0xC0A80100), chain_route(16, CHAIN, vrf=1), (0, IPV6, fill_prefix(0x26), 64)]
        await runner.run_all(
            [insert(*route, 1 + number) for number, route in enumerate(chain + siblings + elsewhere)], strict=True
        )
        self.traffic.heat(chain + siblings)
        await error_counts_clear(registers)
        await registers.write("IRQ_STATUS", 0xFFFFFFFF)

        # Find the stage-3 node on the chain's /16 by audit reads and keep its word for the repair
        table, address, word = await walker.node(0, IPV4, CHAIN, BROKEN_STAGE)
        broken = model.word_node(0, IPV4, BROKEN_STAGE, CHAIN >> 16)
        self.logger.info(f"stage {BROKEN_STAGE} node of {route_text(chain[1])} at table {table} address {address}")

        # Break the node while commands elsewhere run, with lookups walking through it
        # Start the injection ahead of the inserts, so that its version precedes theirs. A lookup in
        # flight while it lands may show the error or not, and the model can offer that choice only
        # when no open command is numbered before the injection.
        busy = [chain_route(24, 0xC0A80200 + 0x100 * step) for step in range(6)]
        injection = cocotb.start_soon(runner.inject(table, address, 0, 2, broken))
        await self.cycles(2)
        tickets = [runner.submit(insert(*route, 20 + step), strict=True) for step, route in enumerate(busy)]
        await injection
        await runner.settle()
        if any(ticket.status != STATUS_OK for ticket in tickets):
            runner.fail("inserts in another /8 while the node broke", "OK", str([ticket.status for ticket in tickets]))
        await self.cycles(300)

        # Refuse every change whose path reads the node or that copies it, and commit others under traffic
        blocked = [insert(*chain_route(22), 7), replace(*chain[3], 8), delete(*chain[4]), delete(*siblings[1])]
        blocked += [insert(*chain_route(16, CHAIN ^ 0x70000), 11), delete(*siblings[2])]
        allowed = [insert(*chain_route(12), 9), delete(*busy[0]), insert(1, IPV6, fill_prefix(0x27), 64, 10)]
        results = await runner.run_all(blocked + allowed)
        for ticket in results[: len(blocked)]:
            if ticket.status != STATUS_ECC_ERROR:
                runner.fail(
                    f"{commands.describe(ticket.command)} with stage {BROKEN_STAGE} node {address} uncorrectable",
                    "status ECC_ERROR (a word on its path or in an array it copies is uncorrectable)",
                    f"status {commands.status_name(ticket.status)}",
                )
        for ticket in results[len(blocked) :]:
            if ticket.status != STATUS_OK:
                runner.fail(commands.describe(ticket.command), "status OK", commands.status_name(ticket.status))
        await self.check_log(table, address)

        # Repair with a plain audit write while updates are stopped, then re-add the refused changes
        repair = host.audit(model.OP_AUDIT_WRITE, table, address, 0, word, repairs=broken)
        await runner.run(repair)
        check = host.audit(model.OP_AUDIT_READ, table, address)
        await runner.run(check)
        if check.completion.ecc != host.ECC_CLEAN or check.completion.data != word:
            runner.fail(
                f"{host.audit_text(check)} after the audit write",
                f"ecc 0 and data {word:#x}",
                f"ecc {check.completion.ecc} data {check.completion.data:#x}",
            )
        await runner.run_all([ticket.command for ticket in results[: len(blocked)]], strict=True)
        self.traffic.heat(chain + siblings + [chain_route(22)])
        await self.cycles(1500)
        self.logger.info(f"node error: repaired, {len(blocked)} refused changes re-added in cycle {self.cycle}")

    async def check_log(self, table, address):
        registers = self.env.registers
        double = await registers.read("ECC_DOUBLE_COUNT")
        irq = await registers.read("IRQ_STATUS")
        entries = await host.error_log(registers)
        text = host.log_text(entries)
        self.logger.info(f"ECC_DOUBLE_COUNT {double}, IRQ_STATUS {irq:#x}, log: {text}")
        if not double or not irq & host.IRQ_ECC_DOUBLE:
            self.runner.fail("lookups through the broken node", "ECC_DOUBLE_COUNT above 0, IRQ bit 3", f"{double}, {irq:#x}")
        if not entries or entries[0][:2] != (table, address) or entries[0][2] != 0:
            self.runner.fail(
                "lookups through the broken node, then the error log",
                f"first entry table {table} address {address} source lookup",
                text,
            )


@pyuvm.test()
class RepairBehindInsertTest(CornerTest):
    """An audit repair queued behind an insert that reuses the corrupted word completes NOT_REPAIRED"""

    seed_offset = 220
    window = 8

    async def scenario(self):
        runner = self.runner
        registers = self.env.registers
        walker = host.TrieWalker(runner, self.build)
        last = trie.node_table(14)
        await error_counts_clear(registers)

        # Corrupt a free word of node bank 14, which the first /64 insert will take, and read it
        await runner.inject(last, 0, 0, 2, None)
        corrupt = host.audit(model.OP_AUDIT_READ, last, 0)
        await runner.run(corrupt)
        entries = await host.error_log(registers)
        text = host.log_text(entries)
        self.logger.info(f"audit read of the corrupted word: ecc {corrupt.completion.ecc}, log: {text}")
        if corrupt.completion.ecc != host.ECC_UNCORRECTABLE or (last, 0, 1) not in entries:
            runner.fail(
                host.audit_text(corrupt),
                f"ecc 2 and a log entry table {last} address 0 source maintenance",
                f"ecc {corrupt.completion.ecc}, log {text}",
            )

        # Queue the insert that takes the word and the repair behind it, back to back
        route = (0, IPV6, fill_prefix(0x35), 64)
        self.traffic.heat([route])
        repair = host.audit(model.OP_AUDIT_REPAIR, last, 0, 0, 0, expect=(model.STATUS_NOT_REPAIRED,))
        await runner.run_all([insert(*route, 11), repair], strict=True)
        table, address, word = await walker.node(0, IPV6, route[2], 14)
        if address != 0:
            runner.fail(
                f"insert {route_text(route)} into an empty node bank 14",
                "its node at address 0, the lowest free block",
                f"address {address}",
            )
        check = host.audit(model.OP_AUDIT_READ, last, address)
        await runner.run(check)
        if check.completion.ecc != host.ECC_CLEAN or check.completion.data != word or not word:
            runner.fail(
                f"{host.audit_text(check)} after the repair",
                f"ecc 0 and the node word {word:#x}",
                f"ecc {check.completion.ecc} data {check.completion.data:#x}",
            )
        await self.cycles(1000)

        # Repair a word that stays corrupt, which commits
        await runner.inject(last, 9, 0, 2, None)
        await runner.run(host.audit(model.OP_AUDIT_REPAIR, last, 9, 0, 0))
        check = host.audit(model.OP_AUDIT_READ, last, 9)
        await runner.run(check)
        if check.completion.ecc != host.ECC_CLEAN or check.completion.data:
            runner.fail(host.audit_text(check), "ecc 0 and data 0 after the repair", f"ecc {check.completion.ecc}")
        await host.error_log(registers)
        self.logger.info(f"repair behind insert: done in cycle {self.cycle}")


@pyuvm.test()
class ReserveRepeatTest(FullTableTest):
    """Several deletes in a row at the full table, each taking the reserve that the one before restored"""

    seed_offset = 230
    window = 4

    async def scenario(self):
        rng = self.rng
        vrfs = list(range(min(self.build.vrf_count, 2)))
        pairs = []
        for first_byte in (0x21, 0x22, 0x23, 0x24, 0x25, 0x26):
            low = (0, IPV6, fill_prefix(first_byte), 64)
            high = (0, IPV6, fill_prefix(first_byte) ^ 1 << 87, 64)
            pairs.append((low, high))
        await self.runner.run_all([insert(*route, 14) for pair in pairs for route in pair], strict=True)
        self.free_bytes = [(vrf, byte) for vrf in vrfs for byte in range(0x30, 0x100)]
        rng.shuffle(self.free_bytes)
        self.filled = []
        full = await self.fill()
        if full is None:
            self.runner.fail("inserts of /64 routes on fresh first bytes", "TABLE_FULL", "no TABLE_FULL")
            return
        self.logger.info(f"fill: {len(self.filled)} routes in, first TABLE_FULL at {route_text(full)}")

        # Delete one route of every pair back to back, each copying shared nodes at the full banks
        self.traffic.heat([route for pair in pairs for route in pair])
        await self.runner.run_all([delete(*low) for low, _ in pairs], strict=True)
        counts = await self.fence_and_counts("after the deletes in a row")
        broken = [bank for bank in range(1, 15) if counts[(bank - 1, 4)] == 0]
        if broken:
            self.runner.fail(
                f"{len(pairs)} deletes in a row at the full table, then a fence",
                "a free class-4 block in every node bank (the reserve is whole again)",
                f"none in node banks {broken}",
            )
        for line in commands.usage_lines(self.build, counts)[:14]:
            self.logger.info(f"after the deletes: {line}")
        await self.runner.run_all([delete(*high) for _, high in pairs], strict=True)
        self.logger.info(f"reserve: {2 * len(pairs)} deletes at the full table done in cycle {self.cycle}")


@pyuvm.test()
class ResultFullTest(FullTableTest):
    """Deletes and an insert right after a delete at a full result table, whose allocator fills first"""

    seed_offset = 240
    window = 4
    node_limit = 40

    async def scenario(self):
        rng = self.rng
        vrfs = range(min(self.build.vrf_count, 2))
        self.free_bytes = [(vrf, byte) for vrf in vrfs for byte in range(0x30, 0x100)]
        rng.shuffle(self.free_bytes)

        # Add single /8 routes of one result word each, for the deletes and inserts at the full table
        self.singles = []
        await self.fill_singles(SINGLE_ROUTES)

        # Fill whole stage-1 nodes (/8 to /11, 15 results each) until the result table refuses one
        self.nodes = []
        refused = await self.fill_nodes()
        if refused is None:
            self.runner.fail(f"{len(self.nodes)} stage-1 nodes of 15 IPv4 routes", "TABLE_FULL", "no TABLE_FULL")
            return

        # Take what the full nodes left with more single routes
        refused = await self.fill_singles()
        if refused is None:
            self.runner.fail(f"{len(self.singles)} single /8 routes at a full result table", "TABLE_FULL", "none")
            return
        counts = await self.fence_and_counts("at the full result table")
        self.logger.info(
            f"result full: {len(self.nodes)} full nodes and {len(self.singles)} single /8 routes in, "
            f"{commands.usage_lines(self.build, counts)[commands.RESULT_ALLOCATOR]}"
        )
        free = [counts[(commands.RESULT_ALLOCATOR, size)] for size in range(commands.SIZE_CLASSES)]
        spare = [size for size, count in enumerate(free) if count]
        if spare != [commands.SIZE_CLASSES - 1] or free[-1] != 1:
            self.runner.fail(
                f"fill the result table with {len(self.nodes)} full nodes and {len(self.singles)} single routes",
                "no free result block but the reserve (one block of class 5)",
                f"free classes {spare}",
            )
            return

        await self.delete_then_reinsert()
        await self.shrink_with_reserve()

    async def fill_nodes(self):
        """Insert the 15 prefixes of fresh stage-1 nodes; returns the first refused route"""
        while self.free_bytes and len(self.nodes) < self.node_limit:
            vrf, first_byte = self.free_bytes.pop()
            routes = [
                node_route(vrf, first_byte, length, index)
                for length in range(8, 12)
                for index in range(1 << (length - 8))
            ]
            tickets = [self.runner.submit(insert(*route, self.rng.choice(stimulus.FORWARD_HOPS))) for route in routes]
            await self.runner.settle()
            refused = [route for route, ticket in zip(routes, tickets) if ticket.status == model.STATUS_TABLE_FULL]
            if refused:
                self.logger.info(f"result full: node {len(self.nodes) + 1} refused at {route_text(refused[0])}")
                return refused[0]
            self.nodes.append(routes)
            self.traffic.heat([route for node in self.nodes[-4:] for route in node])
        return None

    async def fill_singles(self, limit=None):
        """Insert single /8 routes on fresh first bytes up to limit or to the first refused one"""
        while self.free_bytes and (limit is None or len(self.singles) < limit):
            vrf, first_byte = self.free_bytes.pop()
            route = node_route(vrf, first_byte, 8, 0)
            ticket = await self.runner.run(insert(*route, self.rng.choice(stimulus.FORWARD_HOPS)))
            if ticket.status == model.STATUS_TABLE_FULL:
                return route
            self.singles.append(route)
        return None

    async def delete_then_reinsert(self):
        """A delete frees a single's result word, and an insert queued right behind it must wait for it"""
        for step in range(4):
            deleted = self.singles.pop(self.rng.randrange(len(self.singles)))
            vrf, first_byte = self.free_bytes.pop()
            inserted = node_route(vrf, first_byte, 8, 0)
            self.traffic.heat([deleted, inserted] + self.singles[-4:])
            await self.cycles(80)
            hop = self.rng.choice(stimulus.FORWARD_HOPS)
            await self.runner.run_all([delete(*deleted), insert(*inserted, hop)], strict=True)
            self.singles.append(inserted)
            await self.cycles(self.rng.randint(40, 120))
        self.logger.info(f"result full: 4 deletes each followed at once by an insert, done in cycle {self.cycle}")

    async def shrink_with_reserve(self):
        """Delete one /11 of a full node, which copies 14 results with the reserve, then check the reserve"""
        for number in range(4):
            node = self.nodes[number]
            route = node[-1 - number]
            self.traffic.heat(node)
            await self.runner.run(delete(*route), strict=True)
            counts = await self.fence_and_counts("after a delete at the full result table")
            whole = counts[(commands.RESULT_ALLOCATOR, commands.SIZE_CLASSES - 1)]
            if whole < 1:
                self.runner.fail(
                    f"delete {route_text(route)} at the full result table, then a fence",
                    "a free class-5 result block (the reserve is whole again)",
                    commands.usage_lines(self.build, counts)[commands.RESULT_ALLOCATOR],
                )
        self.logger.info(f"result full: 4 deletes that each took the reserve done in cycle {self.cycle}")


@pyuvm.test()
class ResetAccessTest(CornerTest):
    """Reset with commands and lookups in flight, then a request, a descriptor push and a register read in cycle 0"""

    seed_offset = 240
    window = 8
    checks_reset_rules = True

    async def scenario(self):
        # Drop what the first sample saw, because no edge had sampled rst_n low before it
        errors = self.scoreboard.reset_errors
        first = [error for error in errors if error.startswith("cycle 0:")]
        errors[:] = [error for error in errors if error not in first]
        for error in first:
            self.logger.info(f"before the first reset edge, not checked: {error}")

        routes = [chain_route(length) for length in (8, 16, 24)] + [(1, IPV6, fill_prefix(0x29), 64)]
        await self.runner.run_all([insert(*route, 2) for route in routes], strict=True)
        self.traffic.heat(routes)

        for round_number, length in enumerate((3, 1)):
            # Reset with commands queued and lookups running
            for step in range(6):
                self.runner.submit(insert(*chain_route(28, CHAIN + (step << 4)), 3))
            await self.cycles(self.rng.randint(30, 120))
            in_flight = self.scoreboard.in_flight
            await self.reset_with_accesses(length)
            self.logger.info(f"round {round_number}: reset for {length} cycles with {in_flight} lookups in flight")

            # Check the command pushed in cycle 0, then rebuild the tables
            await self.wait_init()
            await self.runner.settle()
            if self.first_push.status != STATUS_OK or self.first_push.seq != 0:
                self.runner.fail(
                    f"{commands.describe(self.first_push.command)} pushed in cycle 0",
                    "seq 0, status OK after init",
                    f"seq {self.first_push.seq} status {commands.status_name(self.first_push.status)}",
                )
            await self.runner.run_all(stimulus.setup_commands(), strict=True)
            await self.runner.run_all([insert(*route, 2) for route in routes], strict=True)
            await self.cycles(600)

    async def reset_with_accesses(self, length):
        """Reset, and offer a request, a descriptor and a register read from the edge that ends reset"""
        old = await restart(self, length)

        # Start the accesses at once, so that they are offered in cycle 0
        command = insert(*chain_route(8, 0x0B000000), 4)
        push = cocotb.start_soon(self.env.commands.push(command))
        read = cocotb.start_soon(self.env.registers.read("STATUS"))
        watch = cocotb.start_soon(first_handshakes(self.dut, CYCLE0_CHANNELS))

        # Hand the pushed descriptor to a fresh runner once the scoreboard has taken the reset
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.runner = host.HostRunner(self, self.window)
        self.runner.cases = old.cases
        ticket = commands.Ticket(command, True, seq=0, pushed=self.cycle)
        ticket.number = self.scoreboard.command_pushed(ticket.pushed)
        self.runner.open.append(ticket)
        self.runner.next_seq = 1
        self.runner.idle.clear()
        self.runner.start()
        self.runner.wake_poller.set()
        self.first_push = ticket

        status = await read
        offered, accepted = await watch
        response = await push
        self.logger.info(f"after reset: STATUS read {status:#x}, first offered {offered}, first accepted {accepted}")
        if response != 0:
            self.runner.fail(f"{commands.describe(command)} pushed from cycle 0", "write response OKAY", f"{response}")
        if status & 1:
            self.runner.fail("STATUS read in cycle 0", "INIT_DONE 0", f"{status:#x}")
        check_first_handshakes(self.runner, offered, accepted, CYCLE0_CHANNELS)


SMALL_TESTS = ["NodeErrorCommitTest", "RepairBehindInsertTest", "ResetAccessTest"]


def run(testcase, name):
    os.environ["APL_BUILD"] = "small"
    apl_sim.run("apl_top", "test_top_corner", build="small", seed=SEED, name=f"top_corner/{name}", testcase=testcase)


def test_top_corner_small():
    run(SMALL_TESTS, "top_corner_small")


def test_top_corner_reserve_small():
    run(["ReserveRepeatTest"], "top_corner_reserve_small")


def test_top_corner_result_full_small():
    run(["ResultFullTest"], "top_corner_result_full_small")
