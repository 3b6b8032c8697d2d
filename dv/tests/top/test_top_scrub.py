"""Top-level scrub correction test"""

import os
import sys
from dataclasses import dataclass
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402

import acl_model  # noqa: E402
import acl_placement as placement  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import result_stage  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import secded  # noqa: E402
import trie_image as trie  # noqa: E402
from apl_backdoor import GROUP_BLOCK_WORDS, AclBucketBackdoor, TableLoader  # noqa: E402
from apl_model import IPV4, IPV6  # noqa: E402
from route_commands import insert  # noqa: E402
from test_top_ecmp import PoolChecks  # noqa: E402
from test_top_host import HostTest, error_counts_clear  # noqa: E402
from test_top_routes import COMPLETION_QUEUE_DEPTH  # noqa: E402

SEED = 8837
SCRUB_INTERVAL = 16

# A scrub read waits for a cycle that no lookup uses, so a sweep of a bank may take longer than
# depth x SCRUB_INTERVAL cycles. Each word must be corrected within this many sweep times.
SWEEP_ALLOWANCE = 1.5
POLL_CYCLES = 16
COMMIT_SETTLE = 100

IPV6_ROUTE = (0, IPV6, stimulus.ANCHORS[IPV6][1] | 2 << 72 | 1 << 64, 64)
SPARE_HOPS = (250, 251, 252, 253)
SPARE_GROUP_MEMBERS = (1, 2, 3, 4, 5)
ACL_LANE_WIDTHS = secded.lane_widths(acl_model.BUCKET_WORD_BITS // placement.SLOTS) * placement.SLOTS

# Deferred correction, with a node word staged in node bank 10 and errors in two other nodes there
DEFER_SEED = 9157
DEFER_STAGE = 10
DEFER_INTERVAL = 2
STAGE_CYCLES = 3000
HOLD_SWEEPS = 6
STAGED_PATH = (0, IPV6, stimulus.ANCHORS[IPV6][1])
DEFER_TARGETS = (
    (0, IPV6, stimulus.ANCHORS[IPV6][0] | 0x3C << 64, 64),
    (0, IPV6, stimulus.ANCHORS[IPV6][2] | 0x5A << 64, 64),
)

# Injection into every target
INJECT_SEED = 9203
HOST_WAY_TABLES = (18, 19)
ANCHOR_WAY_TABLE = 44
EXT_FIRST_TABLE = 47
EXT_FIRST_ALLOCATOR = 17
# Smallest size class of each allocator whose classes do not start at 0
ALLOCATOR_CLASS = {15: 3}


def sibling(route, length, bit):
    """A prefix of length in the same stage node as route, with one bit from the top inverted"""
    vrf, family, prefix, _ = route
    return vrf, family, stimulus.top_bits(family, prefix ^ 1 << (128 - bit), length), length


def acl_lane_offset(lane):
    """Code bit of an ACL bucket lane's data bit 0, with every slot split into lanes of its own"""
    return sum(width + secded.check_bits(width) for width in ACL_LANE_WIDTHS[:lane])


def bit_list(value):
    return [bit for bit in range(value.bit_length()) if value >> bit & 1]


@dataclass
class Target:
    """One table word with injected errors and what the scrubber did to it"""

    name: str
    table: int
    address: int
    lanes: tuple
    depth: int
    read: object
    bits: int = 1
    offsets: tuple = (0,)
    data: tuple = ()
    clean: int = None
    injected: int = None
    corrected: int = None
    changed: int = None

    @property
    def deadline(self):
        return int(SWEEP_ALLOWANCE * self.depth * SCRUB_INTERVAL)

    def injected_bits(self):
        """Code bits that ECC_INJECT inverts: data bit 0, and bit 1 for two bits, of each lane"""
        return sum(1 << (offset + bit) for offset in self.offsets for bit in range(self.bits))

    def text(self):
        lanes = ", ".join(str(lane) for lane in self.lanes)
        return f"{self.name} (table {self.table} address {self.address} lane {lanes})"


@pyuvm.test()
class ScrubCorrectionTest(PoolChecks, HostTest):
    """Single-bit errors in words no lookup reads, corrected by the scrubber under IPv4 traffic"""

    seed_offset = 510
    window = 8
    audits_host = False
    watchdog_cycles = 300000

    async def scenario(self):
        registers = self.env.registers
        self.loader = TableLoader(self.dut, self.build.name)
        self.descriptors = self.loader.side_banks[result_stage.TABLE_GROUP]
        self.buckets = AclBucketBackdoor(self.dut, self.build.acl_groups, acl_model.BUCKET_WORD_BITS, placement.SLOTS)

        # Load routes of both families, but send IPv4 lookups only, so that no lookup reads
        # node banks 7 to 14 or the spare next hops and group
        self.traffic.families = (IPV4,)
        routes = stimulus.family_tree(self.build.vrf_count)
        hops = [commands.next_hop(index, data=0x5C000000 | index << 8 | index) for index in SPARE_HOPS]
        spare_group = self.build.ecmp_groups - 1
        commands_in = [insert(*route, *stimulus.route_index(self.rng)) for route in routes + [IPV6_ROUTE]]
        commands_in += hops + [commands.group_create(spare_group, SPARE_GROUP_MEMBERS)]
        await self.runner.run_all(commands_in, strict=True)
        self.traffic.heat([route for route in routes if route[1] == IPV4])
        await self.cycles(300)

        targets = await self.targets(spare_group)
        if targets is None:
            return
        await error_counts_clear(registers)
        await registers.write("IRQ_STATUS", 0x3F)

        # Inject with the scrubber off, and check that each word now holds the error
        for target in targets:
            for lane in target.lanes:
                word = model.word_next_hop(target.address) if target.bits == 2 else None
                await self.runner.inject(target.table, target.address, lane, target.bits, word)
            target.injected = target.read()
            flipped = target.injected ^ target.clean
            if flipped != target.injected_bits():
                self.runner.fail(
                    f"ECC_INJECT of {target.bits} bits into {target.text()}",
                    f"code bits {bit_list(target.injected_bits())} inverted",
                    f"code bits {bit_list(flipped)}",
                )
        counts = [await registers.read(name) for name in ("ECC_SINGLE_COUNT", "ECC_DOUBLE_COUNT", "ERRLOG_STATUS")]
        if counts != [0, 0, 0]:
            self.runner.fail("injections with the scrubber off and no read of the words", "ECC counts and log empty", f"{counts}")

        # Let the scrubber pass every bank, watching the words by backdoor
        await self.sweep(targets)
        await self.check_registers(targets)
        await self.audit(targets)

    # Setup
    async def targets(self, spare_group):
        """Words that hold data and that no IPv4 lookup reads, plus two ACL buckets of zero data"""
        walker = host.TrieWalker(self.runner, self.build)
        geometry = trie.BUILDS[self.build.name]
        targets = []
        for stage in (10, 14):
            table, address, word = await walker.node(IPV6_ROUTE[0], IPV6, IPV6_ROUTE[2], stage)
            bank = self.loader.trie_banks[table]
            targets.append(Target(f"node bank {stage}", table, address, (0,), geometry.depth(table), self.reader(bank, address)))

        # Add the route's root word and the one result word of its stage-14 node
        vrf, family, prefix, _ = IPV6_ROUTE
        root = trie.root_address(vrf, family, prefix >> (model.ADDRESS_BITS[IPV6] - 8) & 0xFF)
        result = geometry.split_node(word)[3]
        for table, address, name in ((trie.TABLE_ROOT, root, "root bank"), (trie.TABLE_RESULT, result, "result table")):
            bank = self.loader.trie_banks[table]
            targets.append(Target(name, table, address, (0,), geometry.depth(table), self.reader(bank, address)))

        side = self.loader.side_banks
        pool_depth = (self.build.ecmp_groups + 8) * GROUP_BLOCK_WORDS
        for table, address, depth, name in (
            (result_stage.TABLE_GROUP, spare_group, self.build.ecmp_groups, "group descriptor"),
            (result_stage.TABLE_BUCKET, self.group_base(spare_group) + 3, pool_depth, "bucket pool word"),
            (result_stage.TABLE_NEXT_HOP, SPARE_HOPS[0], self.build.next_hop_depth, "next hop"),
        ):
            targets.append(Target(name, table, address, (0,), depth, self.reader(side[table], address)))

        # With every ACL pattern zero, each lookup reads one bucket per table, the home of a zero key.
        # Two other buckets get lane data by audit write, in lanes of different slots.
        buckets = placement.BUCKETS[self.build.name]
        writes = []
        for group, table, lanes in ((0, 0, (0, 17)), (self.build.acl_groups - 1, 1, (5, 23))):
            read = placement.home(table, 0, buckets)
            bucket = (read + 1 + self.rng.randrange(buckets - 1)) % buckets
            table_id = acl_model.TABLE_BUCKET_FIRST + 2 * group + table
            data = tuple(self.rng.getrandbits(ACL_LANE_WIDTHS[lane]) for lane in lanes)
            writes += [host.audit(model.OP_AUDIT_WRITE, table_id, bucket, lane, value) for lane, value in zip(lanes, data)]
            targets.append(
                Target(
                    f"ACL group {group} bucket table {table}",
                    table_id,
                    bucket,
                    lanes,
                    buckets,
                    lambda group=group, table=table, bucket=bucket: self.buckets.read(group, table, bucket),
                    offsets=tuple(acl_lane_offset(lane) for lane in lanes),
                    data=data,
                )
            )
        await self.runner.run_all(writes)

        # A commit lands in its bank some cycles after its completion is posted. Check each lane
        # written with OK where the lane layout puts it.
        await self.cycles(COMMIT_SETTLE)
        for write in writes:
            fields = write.fields
            if write.completion is None or write.completion.status != model.STATUS_OK:
                continue
            group, table = divmod(fields["table"] - acl_model.TABLE_BUCKET_FIRST, 2)
            code = self.buckets.read(group, table, fields["address"]) >> acl_lane_offset(fields["lane"])
            width = ACL_LANE_WIDTHS[fields["lane"]]
            stored = secded.decode(code & model.mask(width + secded.check_bits(width)), width)
            if stored != (fields["data"], "clean"):
                self.runner.fail(
                    f"{host.audit_text(write)}, then a backdoor read of the bucket",
                    f"lane {fields['lane']} clean with the data at code bit {acl_lane_offset(fields['lane'])}",
                    f"{stored[1]}, data {stored[0]:#x}",
                )

        # Break one spare next hop with two bits, which the scrubber reports and never writes
        hop = SPARE_HOPS[-1]
        targets.append(
            Target("next hop, two bits", result_stage.TABLE_NEXT_HOP, hop, (0,), self.build.next_hop_depth, self.reader(side[result_stage.TABLE_NEXT_HOP], hop), bits=2)
        )

        # Keep each word's clean code and the data of its single-lane words
        for target in targets:
            target.clean = target.read()
            bank = self.loader.trie_banks.get(target.table) or side.get(target.table)
            status = "clean"
            if bank is not None:
                data, status = bank.read_data(target.address)
                target.data = (data,)
            if status != "clean" or not target.clean:
                self.runner.fail(f"backdoor read of {target.text()} before injection", "a clean word holding data", f"{status}, code {target.clean:#x}")
                return None
        self.logger.info("scrub: targets " + "; ".join(target.text() for target in targets))
        return targets

    @staticmethod
    def reader(bank, address):
        return lambda: bank.read(address)

    # Scrub
    async def sweep(self, targets):
        registers = self.env.registers
        pool = self.loader.side_banks[result_stage.TABLE_BUCKET]
        scrubber = pool.bank.u_scrubber
        depth = (self.build.ecmp_groups + 8) * GROUP_BLOCK_WORDS
        await registers.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
        start = self.cycle
        last = max(target.deadline for target in targets)
        position = int(scrubber.sweep_addr.value)
        advance = 0
        self.logger.info(f"scrub: SCRUB_INTERVAL {SCRUB_INTERVAL} from cycle {start}, watching for {last} cycles")
        while self.cycle - start < last:
            await self.cycles(POLL_CYCLES)
            now = int(scrubber.sweep_addr.value)
            advance += (now - position) % depth
            position = now
            for target in targets:
                code = target.read()
                if target.bits == 1 and target.corrected is None and code == target.clean:
                    target.corrected = self.cycle - start
                if target.bits == 2 and target.changed is None and code != target.injected:
                    target.changed = self.cycle - start
            if all(target.corrected is not None for target in targets if target.bits == 1) and self.cycle - start >= max(
                target.deadline for target in targets if target.bits == 2
            ):
                break
        elapsed = self.cycle - start
        await registers.write("SCRUB_INTERVAL", 0)
        self.elapsed = elapsed

        # The pool's sweep must step no faster than SCRUB_INTERVAL and no slower than the allowance
        fastest = elapsed // SCRUB_INTERVAL + 1
        slowest = int(elapsed / (SWEEP_ALLOWANCE * SCRUB_INTERVAL)) - 1
        self.logger.info(
            f"scrub: {elapsed} cycles, pool sweep advanced {advance} words ({elapsed / max(advance, 1):.1f} cycles a word)"
        )
        if not slowest <= advance <= fastest:
            self.runner.fail(
                f"SCRUB_INTERVAL {SCRUB_INTERVAL} for {elapsed} cycles under IPv4 lookups on 83% of cycles",
                f"the pool's sweep address advancing {max(slowest, 0)} to {fastest} words",
                f"{advance} words",
            )

        for target in targets:
            if target.bits == 2:
                if target.changed is not None:
                    self.runner.fail(
                        f"scrub over {target.text()} with a double-bit error",
                        "the word never written",
                        f"changed {target.changed} cycles after SCRUB_INTERVAL was set",
                    )
                continue
            if target.corrected is None or target.corrected > target.deadline + POLL_CYCLES:
                self.runner.fail(
                    f"scrub over {target.text()} with a single-bit error in each lane",
                    f"the word rewritten with its clean code within {target.deadline} cycles "
                    f"({SWEEP_ALLOWANCE} x {target.depth} words x SCRUB_INTERVAL {SCRUB_INTERVAL})",
                    "not rewritten" if target.corrected is None else f"rewritten after {target.corrected} cycles",
                )
            else:
                self.logger.info(f"scrub: {target.text()} rewritten clean by cycle {target.corrected} of the sweep")

    async def check_registers(self, targets):
        """Corrected words are counted only, the double-bit word is counted and logged as scrub"""
        registers = self.env.registers
        singles = sum(1 for target in targets if target.bits == 1)
        double = next(target for target in targets if target.bits == 2)
        single_count = await registers.read("ECC_SINGLE_COUNT")
        double_count = await registers.read("ECC_DOUBLE_COUNT")
        irq = await registers.read("IRQ_STATUS")
        status = await registers.read("ERRLOG_STATUS")
        entries = await host.error_log(registers)
        passes = self.elapsed // (double.depth * SCRUB_INTERVAL) + 1
        expected = [(double.table, double.address, host.SOURCE_SCRUB)]
        self.logger.info(
            f"scrub: ECC_SINGLE_COUNT {single_count}, ECC_DOUBLE_COUNT {double_count}, IRQ_STATUS {irq:#x}, "
            f"ERRLOG_STATUS {status:#x}, log: {host.log_text(entries)}"
        )
        if single_count != singles:
            self.runner.fail(
                f"scrub over {singles} words with single-bit errors that nothing else reads",
                f"ECC_SINGLE_COUNT {singles}, one corrected read per word",
                f"{single_count}",
            )
        if not 1 <= double_count <= passes:
            self.runner.fail(
                f"scrub over {double.text()} for {self.elapsed} cycles",
                f"ECC_DOUBLE_COUNT 1 to {passes}, one per pass",
                f"{double_count}",
            )
        if irq & (host.IRQ_ECC_SINGLE | host.IRQ_ECC_DOUBLE) != host.IRQ_ECC_SINGLE | host.IRQ_ECC_DOUBLE:
            self.runner.fail("scrub corrections and a double-bit error", "IRQ_STATUS ECC_SINGLE and ECC_DOUBLE set", f"{irq:#x}")
        if entries != expected or status >> host.ERRLOG_DROPPED_SHIFT:
            self.runner.fail(
                "scrub over single-bit errors and one double-bit word, then the error log",
                f"{host.log_text(expected)} only (corrected errors are counted, not logged), none dropped",
                f"{host.log_text(entries)}, ERRLOG_STATUS {status:#x}",
            )

    async def audit(self, targets):
        """Audit-read every lane that had an error, then repair the double-bit word"""
        reads = []
        for target in targets:
            for lane, data in zip(target.lanes, target.data):
                reads.append((target, data, host.audit(model.OP_AUDIT_READ, target.table, target.address, lane)))
        await self.runner.run_all([read for *_, read in reads])
        for target, data, read in reads:
            # An uncorrectable lane reads back as stored, with data bits 0 and 1 inverted
            expected = (host.ECC_UNCORRECTABLE, data ^ 0b11) if target.bits == 2 else (host.ECC_CLEAN, data)
            completion = read.completion
            seen = None
            if completion is not None and completion.status == model.STATUS_OK:
                seen = (completion.ecc, completion.data)
            if seen != expected:
                self.runner.fail(
                    f"{host.audit_text(read)} after the scrub ({target.name})",
                    f"ecc {expected[0]} data {expected[1]:#x}",
                    "no OK completion" if seen is None else f"ecc {seen[0]} data {seen[1]:#x}",
                )

        double = next(target for target in targets if target.bits == 2)
        repair = host.audit(
            model.OP_AUDIT_REPAIR, double.table, double.address, 0, double.data[0], repairs=model.word_next_hop(double.address)
        )
        check = host.audit(model.OP_AUDIT_READ, double.table, double.address)
        await self.runner.run_all([repair, check])
        if repair.completion.status != model.STATUS_OK or (check.completion.ecc, check.completion.data) != (host.ECC_CLEAN, double.data[0]):
            self.runner.fail(
                f"{host.audit_text(repair)}, then an audit read",
                f"OK, then ecc 0 data {double.data[0]:#x}",
                f"{commands.status_name(repair.completion.status)}, then ecc {check.completion.ecc} data {check.completion.data:#x}",
            )
        self.logger.info(f"scrub: {len(reads)} lanes audited after the sweep, {host.audit_text(repair)} done")

        # Clear the ACL buckets that were written by audit
        clears = [
            host.audit(model.OP_AUDIT_WRITE, target.table, target.address, flags=host.ZERO_LANES)
            for target in targets
            if target.table >= acl_model.TABLE_BUCKET_FIRST
        ]
        await self.runner.run_all(clears)
        await error_counts_clear(self.env.registers)


@pyuvm.test()
class ScrubDeferTest(HostTest):
    """A scrub correction in node bank 10 deferred while a route insert holds the bank's staged word.

    Completion reads stop until the completion queue is full, so that the insert stages its node
    word in node bank 10 and then waits for its turn. Only then is the scrubber turned on. Lookups
    are IPv4 and never read the bank, so the scrubber reaches the broken word within a sweep. The
    collision shows at the testbench as ECC_SINGLE_COUNT reading 1 while the broken word keeps its
    error and the scrubber's sweep address stops, until the insert commits."""

    seed_offset = 520
    window = 80
    audits_host = False
    watchdog_cycles = 300000

    async def scenario(self):
        registers = self.env.registers
        self.loader = TableLoader(self.dut, self.build.name)
        self.traffic.families = (IPV4,)
        routes = stimulus.family_tree(self.build.vrf_count) + list(DEFER_TARGETS)
        await self.runner.run_all([insert(*route, *stimulus.route_index(self.rng)) for route in routes], strict=True)
        self.traffic.heat([route for route in routes if route[1] == IPV4])
        await self.cycles(300)

        # Find the staged node and the two target nodes, all in node bank 10
        walker = host.TrieWalker(self.runner, self.build)
        table, staged, _ = await walker.node(*STAGED_PATH, DEFER_STAGE)
        addresses = [(await walker.node(*route[:3], DEFER_STAGE))[:2] for route in DEFER_TARGETS]
        if any(target != table for target, _ in addresses) or len({staged, *(address for _, address in addresses)}) != 3:
            self.runner.fail("audit walk of the staged path and the two targets", f"three nodes of table {table}", f"{addresses}, staged {staged}")
            return
        self.bank = self.loader.trie_banks[table]
        self.table = table
        self.staged = staged
        self.depth = trie.BUILDS[self.build.name].depth(table)
        self.logger.info(f"defer: staged node at address {staged}, targets at {[address for _, address in addresses]} of table {table}")

        staged_route = (*STAGED_PATH, 44)
        inserts = (sibling(staged_route, 46, 46), sibling(staged_route, 45, 45))
        await self.defer_case(addresses[0][1], inserts[0], turn_off=False)
        await self.defer_case(addresses[1][1], inserts[1], turn_off=True)

        # Aim lookups of both families at every route, which now reads only clean words
        await error_counts_clear(registers)
        self.traffic.families = (IPV4, IPV6)
        self.traffic.heat(list(self.model.present()))
        await self.cycles(3000)
        counts = [await registers.read(name) for name in ("ECC_SINGLE_COUNT", "ECC_DOUBLE_COUNT", "ERRLOG_STATUS")]
        if counts != [0, 0, 0]:
            self.runner.fail("lookups of both families after both corrections", "ECC counts and log empty", f"{counts}")
        self.logger.info(f"defer: lookups of both families checked by cycle {self.cycle}")

    async def defer_case(self, address, route, turn_off):
        registers = self.env.registers
        runner = self.runner
        text = f"single-bit error at table {self.table} address {address}, insert {route} staged at address {self.staged}"

        # Break the target with the scrubber off
        await error_counts_clear(registers)
        clean = self.bank.read(address)
        await runner.inject(self.table, address, 0, 1, None)
        broken = self.bank.read(address)
        if self.bank.read_data(address)[1] != "corrected":
            runner.fail(f"ECC_INJECT of one bit at table {self.table} address {address}", "a correctable word", f"code {broken:#x}")
            return

        # Hold the insert at its commit behind a full completion queue
        await self.hold_completions()
        old_node = self.bank.read(self.staged)
        ticket = runner.submit(insert(*route, stimulus.FORWARD_HOPS[0]), strict=True)
        await self.cycles(STAGE_CYCLES)

        # Turn the scrubber on and wait for its read of the target
        scrubber = self.bank.bank.u_scrubber
        await registers.write("SCRUB_INTERVAL", DEFER_INTERVAL)
        sweep = self.depth * DEFER_INTERVAL
        start = self.cycle
        count = 0
        while not count and self.cycle - start < 3 * sweep:
            count = await registers.read("ECC_SINGLE_COUNT")
        found = self.cycle
        if count != 1:
            runner.fail(f"{text}, SCRUB_INTERVAL {DEFER_INTERVAL} for {found - start} cycles", "ECC_SINGLE_COUNT 1 after the scrub read of the word", f"{count}")

        # Hold the staged word for several sweeps: the word keeps its error and the sweep stays put
        positions = set()
        for _ in range(HOLD_SWEEPS * sweep // 16):
            await self.cycles(16)
            positions.add(int(scrubber.sweep_addr.value))
            if self.bank.read(address) != broken or self.bank.read(self.staged) != old_node:
                break
        held = {
            "word": "broken" if self.bank.read(address) == broken else "rewritten",
            "node": "old" if self.bank.read(self.staged) == old_node else "rewritten",
            "CPL_COUNT": await registers.read("CPL_COUNT"),
            "ECC_SINGLE_COUNT": await registers.read("ECC_SINGLE_COUNT"),
            "sweep": sorted(positions),
        }
        expected = {"word": "broken", "node": "old", "CPL_COUNT": COMPLETION_QUEUE_DEPTH, "ECC_SINGLE_COUNT": 1}
        if any(held[name] != value for name, value in expected.items()) or len(positions) != 1 or ticket.done.is_set():
            runner.fail(
                f"{text}, held {HOLD_SWEEPS} sweeps after the scrub read",
                "the word still broken, the node word old, CPL_COUNT 64, ECC_SINGLE_COUNT 1 and one sweep address",
                f"{held}",
            )
        self.logger.info(f"defer: scrub read the word by cycle {found}, held until cycle {self.cycle}: {held}")
        if turn_off:
            await registers.write("SCRUB_INTERVAL", 0)

        # Resume completion reads, so that the insert commits and frees the register
        released = self.cycle
        self.resume_completions()
        await ticket.done.wait()
        committed = self.cycle
        limit = committed + (4 if turn_off else 2) * sweep + 200
        corrected = None
        while self.cycle < limit and corrected is None:
            await self.cycles(4)
            if self.bank.read(address) == clean:
                corrected = self.cycle
        single = await registers.read("ECC_SINGLE_COUNT")
        status = await registers.read("ERRLOG_STATUS")
        node_changed = self.bank.read(self.staged) != old_node
        seen = f"corrected in cycle {corrected}" if corrected is not None else "still broken"
        seen += f", ECC_SINGLE_COUNT {single}, ERRLOG_STATUS {status:#x}, staged node {'rewritten' if node_changed else 'old'}"
        if turn_off:
            expected = "the word still broken, ECC_SINGLE_COUNT 1, ERRLOG_STATUS 0, the node rewritten"
            passed = corrected is None and single == 1
        else:
            # The scrub read that deferred and the read after the commit each count the word
            expected = "the word corrected, ECC_SINGLE_COUNT 2, ERRLOG_STATUS 0, the node rewritten"
            passed = corrected is not None and single == 2
        if not passed or status or not node_changed:
            stimulus_text = f"{text}, completion reads resumed in cycle {released}, insert completed by cycle {committed}"
            if turn_off:
                stimulus_text += ", SCRUB_INTERVAL written 0 before the resume"
            runner.fail(stimulus_text, expected, seen)
        self.logger.info(f"defer: completion reads resumed in cycle {released}, insert completed by cycle {committed}, {seen}")

        # Let a scrubber turned off pass the word again, then stop it
        if turn_off:
            await registers.write("SCRUB_INTERVAL", DEFER_INTERVAL)
            start = self.cycle
            while self.cycle - start < SWEEP_ALLOWANCE * sweep + POLL_CYCLES and self.bank.read(address) != clean:
                await self.cycles(4)
            if self.bank.read(address) != clean:
                runner.fail(f"{text}, then SCRUB_INTERVAL {DEFER_INTERVAL} again", f"the word corrected within {SWEEP_ALLOWANCE} sweeps", "still broken")
        await registers.write("SCRUB_INTERVAL", 0)


@pyuvm.test()
class InjectEveryTargetTest(HostTest):
    """One single-bit injection into word 0 of every table and allocator bitmap the build can inject.

    Each injection must end with GO at 0 and SKIPPED clear, and a backdoor read must then show code
    bit 0 of that word inverted and word 0 of every other RAM unchanged. The word is repaired by
    backdoor before the next injection."""

    seed_offset = 530
    window = 8
    audits_host = False

    async def scenario(self):
        rams = self.target_rams()
        targets = [(table, 0, False) for table in sorted(rams["tables"])]
        targets += [(allocator, ALLOCATOR_CLASS.get(allocator, 0) << 17, True) for allocator in sorted(rams["allocators"])]
        everything = {("table", key): ram for key, ram in rams["tables"].items()}
        everything.update({("allocator", key): ram for key, ram in rams["allocators"].items()})
        self.logger.info(f"inject: {len(rams['tables'])} tables and {len(rams['allocators'])} allocators")

        for table, address, allocator in targets:
            key = ("allocator" if allocator else "table", table)
            before = {name: ram.read(0) for name, ram in everything.items()}
            await self.runner.inject(table, address, 0, 1, None, allocator=allocator)
            after = {name: ram.read(0) for name, ram in everything.items()}
            changed = {name: before[name] ^ after[name] for name in everything if before[name] != after[name]}
            if changed != {key: 1}:
                self.runner.fail(
                    f"ECC_INJECT of one bit into {key[0]} {table} address {address:#x}",
                    f"code bit 0 of word 0 of {key[0]} {table} inverted, every other RAM unchanged",
                    f"{ {name: hex(bits) for name, bits in changed.items()} }",
                )
            everything[key].flip(0, [0])
            await self.cycles(2)
        self.logger.info(f"inject: {len(targets)} injections each changed exactly their own word")

    def target_rams(self):
        """Backdoors to the RAM of every injectable table and allocator bitmap, by id"""
        dut = self.dut
        loader = TableLoader(dut, self.build.name)
        tables = dict(loader.trie_banks)
        tables.update(loader.side_banks)
        tables[HOST_WAY_TABLES[0]] = trie.BankBackdoor(dut.u_host_table.u_way0_bank, 0)
        tables[HOST_WAY_TABLES[1]] = trie.BankBackdoor(dut.u_host_table.u_way1_bank, 0)
        tables[acl_model.TABLE_RULE] = trie.BankBackdoor(dut.u_acl_lookup.u_rule_bank, 0)
        for group in range(self.build.acl_groups):
            unit = dut.u_acl_lookup.gen_group[group].u_group
            for table, bank in enumerate((unit.u_table0.u_bank, unit.u_table1.u_bank)):
                tables[acl_model.TABLE_BUCKET_FIRST + 2 * group + table] = trie.BankBackdoor(bank, 0)
        allocation = dut.u_alloc_set
        allocators = {stage - 1: trie.BankBackdoor(allocation.gen_node[stage].u_allocator.u_bitmap, 0) for stage in range(1, 15)}
        allocators[14] = trie.BankBackdoor(allocation.u_result_allocator.u_bitmap, 0)
        allocators[15] = trie.BankBackdoor(allocation.u_bucket_allocator.u_bitmap, 0)
        if self.build.ext_depth:
            extension = dut.gen_extension.u_extension
            for way in range(2):
                tables[ANCHOR_WAY_TABLE + way] = trie.BankBackdoor(extension.u_anchor_table.gen_way[way].u_bank, 0)
            for stage in range(2, 17):
                tables[EXT_FIRST_TABLE + stage - 2] = trie.BankBackdoor(extension.gen_stage[stage].u_bank, 0)
                allocators[EXT_FIRST_ALLOCATOR + stage - 2] = trie.BankBackdoor(
                    allocation.gen_ext[stage].gen_present.u_allocator.u_bitmap, 0
                )
        return {"tables": tables, "allocators": allocators}


def test_top_inject_every_target_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_scrub",
        build="small",
        seed=INJECT_SEED,
        name="top_scrub/top_inject_every_target_small",
        testcase=["InjectEveryTargetTest"],
    )


def test_top_scrub_deferred_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_scrub",
        build="small",
        seed=DEFER_SEED,
        name="top_scrub/top_scrub_deferred_small",
        testcase=["ScrubDeferTest"],
    )


def test_top_scrub_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_scrub",
        build="small",
        seed=SEED,
        name="top_scrub/top_scrub_small",
        testcase=["ScrubCorrectionTest"],
    )
