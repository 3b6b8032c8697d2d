"""Top-level ECMP reserve restore"""

import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import cocotb  # noqa: E402
import pyuvm  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from pyuvm import uvm_subscriber  # noqa: E402

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
import host_stimulus as host  # noqa: E402
import result_stage  # noqa: E402
import route_commands as commands  # noqa: E402
import route_stimulus as stimulus  # noqa: E402
import secded  # noqa: E402
from apl_backdoor import TableLoader  # noqa: E402
from apl_model import IPV4, KIND_GROUP, STATUS_OK, STATUS_TABLE_FULL  # noqa: E402
from route_commands import delete, fence, insert  # noqa: E402
from test_top_host import HostTest, error_counts_clear  # noqa: E402

SEED = 4513
POOL_ALLOCATOR = commands.BUCKET_ALLOCATOR
LARGEST_CLASS = 5
BLOCK_WORDS = 8
GROUP_BASE_SHIFT = 11
CLASS5_WORDS = 32

# A lookup reads the pool this many cycles after the group descriptor (BucketReadCycle - GroupReadCycle)
POOL_READ_DELAY = 2

# Entry cycles, relative to the descriptor commit, whose descriptor read falls just before or after it
STRADDLE = range(-40, -27)
STRADDLE_MINIMUM = 4

SCRUB_FASTEST = 1
SCRUB_TRIES = 10
SCRUB_MEETINGS = 3

# Aim the sweep one word short of the old block at the first commit, so that it enters the block
# while the block is being rewritten
SWEEP_ENTRY = 1
COMPLETION_TAIL = 80


def group_route(group):
    return 0, IPV4, 0x0A000000 | group << 16, 16


def member_swap(group, old, new):
    return model.Command(model.OP_MEMBER_SWAP, {"group": group, "old_member": old, "new_member": new})


class BuddyPool:
    """Free class-3 to class-5 blocks of the bucket pool by the buddy rules, in class-3 block units"""

    def __init__(self, blocks):
        self.free = {3: set(), 4: set(), LARGEST_CLASS: set(range(blocks))}
        self.groups = {}
        self.classes = {}
        self.broken = []
        self.logged = []
        self.swaps = 0

    def take(self, size_class=3):
        """Lowest free block of the smallest class that fits, split down to size_class"""
        found = next(found for found in range(size_class, LARGEST_CLASS + 1) if self.free[found])
        block = min(self.free[found])
        self.free[found].remove(block)
        while found > size_class:
            found -= 1
            block *= 2
            self.free[found].add(block + 1)
        return block << (size_class - 3)

    def release(self, group):
        self.free_block(self.groups.pop(group), self.classes.pop(group))

    def free_block(self, block, size_class=3):
        block >>= size_class - 3
        while size_class < LARGEST_CLASS and block ^ 1 in self.free[size_class]:
            self.free[size_class].remove(block ^ 1)
            block //= 2
            size_class += 1
        self.free[size_class].add(block)

    def allocate(self, group, size_class=3):
        self.groups[group] = self.take(size_class)
        self.classes[group] = size_class

    def move(self, group):
        old = self.groups[group]
        self.groups[group] = self.take(self.classes[group])
        self.free_block(old, self.classes[group])
        self.swaps += 1

    def free_words(self):
        return sorted({(size_class, block // 64) for size_class in (3, 4) for block in self.free[size_class]})

    def counts(self):
        return {size_class: len(blocks) for size_class, blocks in self.free.items()}

    def lose_broken(self):
        """Drop the free blocks of every broken word, as the allocation that finds it does"""
        for size_class, word in self.broken:
            self.free[size_class] = {block for block in self.free[size_class] if block // 64 != word}
        self.logged, self.broken = self.broken, []


class RequestLog(uvm_subscriber):
    """Entry cycles of the lookups aimed at one route"""

    def build_phase(self):
        self.target = None
        self.cycles = []

    def write(self, seen):
        if self.target is None:
            return
        vrf, family, prefix, length = self.target
        request = seen.request
        width = model.ADDRESS_BITS[family]
        address = request.dst_addr & model.mask(width)
        inside = address >> (width - length) == prefix >> (width - length)
        if request.vrf == vrf and request.family & 1 == family and inside:
            self.cycles.append(seen.cycle)


@dataclass
class Restore:
    """What the backdoor saw of one member remove, in monitor cycles"""

    group: int
    old_base: int
    bases: list = field(default_factory=list)
    commits: list = field(default_factory=list)
    rewrites: list = field(default_factory=list)
    scrub_inside: list = field(default_factory=list)
    entries: list = field(default_factory=list)
    sweep_at_commit: int = None


class PoolLostCounts:
    """Free-count check that leaves out the pool allocator once it has lost a bitmap word"""

    async def check_free_counts(self, when):
        if not getattr(self, "pool_lost", False):
            return await super().check_free_counts(when)
        seen = await commands.read_free_counts(self.env.registers, self.build)
        kept = [key for key in self.reset_counts if key[0] != POOL_ALLOCATOR]
        expected = {key: self.reset_counts[key] for key in kept}
        differences = commands.count_differences(expected, {key: seen[key] for key in kept})
        lost = await self.env.registers.read("ALLOC_LOST")
        if differences or lost != 1 << POOL_ALLOCATOR:
            self.runner.fail(
                f"read every FREE_COUNT but the pool's {when}",
                f"the reset values and ALLOC_LOST {1 << POOL_ALLOCATOR:#x}",
                f"ALLOC_LOST {lost:#x}, {len(differences)} differ: " + "; ".join(differences[:8]),
            )
        else:
            self.logger.info(f"free counts {when}: all but the pool's as after reset, ALLOC_LOST {lost:#x}")
        return seen


class PoolChecks:
    """Group bases and pool words of the bucket pool, read through self.descriptors"""

    async def check_bases(self, pool, when):
        """Compare every group's descriptor base with the buddy rules"""
        wrong = [
            f"group {group} at word {self.group_base(group)}, expected {block * BLOCK_WORDS}"
            for group, block in pool.groups.items()
            if self.group_base(group) != block * BLOCK_WORDS
        ]
        if wrong:
            self.runner.fail(f"pool blocks {when}", "the lowest free block of the smallest class", "; ".join(wrong[:4]))
        return not wrong

    def group_base(self, group):
        data, status = self.descriptors.read_data(group)
        if status != "clean":
            raise AssertionError(f"group {group} descriptor is {status} in the bank")
        return data >> GROUP_BASE_SHIFT

    async def check_pool_words(self, groups, when):
        """Audit-read each group's pool words and compare them with the model's bucket map"""
        reads = []
        for group in groups:
            buckets = self.model.tables().groups[group].buckets
            base = self.group_base(group)
            for word in range(len(buckets) // model.BUCKETS_PER_POOL_WORD):
                expected = result_stage.bucket_word(buckets[8 * word : 8 * word + 8])
                reads.append((group, word, expected, host.audit(model.OP_AUDIT_READ, result_stage.TABLE_BUCKET, base + word)))
        await self.runner.run_all([read for *_, read in reads])
        wrong = 0
        for group, word, expected, read in reads:
            completion = read.completion
            if completion.ecc == host.ECC_UNCORRECTABLE or completion.data != expected:
                wrong += 1
                self.runner.fail(
                    f"{host.audit_text(read)} (group {group} word {word}) {when}",
                    f"data {expected:#x}",
                    f"ecc {completion.ecc} data {completion.data:#x}",
                )
        self.logger.info(f"pool audit {when}: {len(reads)} words read, {wrong} differ from the model")


@pyuvm.test()
class EcmpReserveTest(PoolLostCounts, PoolChecks, HostTest):
    """Member removes that take the pool reserve and restore it under lookups aimed at the group"""

    seed_offset = 310
    window = 8
    audits_host = False
    ready = 1.0
    watchdog_cycles = 600000

    def build_phase(self):
        super().build_phase()
        self.requests = RequestLog("requests", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.monitor.request_port.connect(self.requests.analysis_export)

    async def scenario(self):
        self.pool_lost = False
        self.delays = []
        self.loader = TableLoader(self.dut, self.build.name)
        self.descriptors = self.loader.side_banks[result_stage.TABLE_GROUP]
        self.pool = self.loader.side_banks[result_stage.TABLE_BUCKET]
        self.traffic.hot_share = 0.97
        await self.fill_groups()
        reserve = await self.bring_pool_to_reserve()
        if reserve is None:
            return

        # Remove a member of each group in turn, every remove taking the reserve and restoring it
        self.logger.info("reserve: member removes with the scrubber off")
        for group in self.kept[:6]:
            restore = await self.remove_member(group)
            self.check_restore(restore, reserve)
        await self.check_pool_words(self.kept[:6], "after the removes with the scrubber off")

        # Repeat with the scrubber at its fastest rate and single-bit errors kept in the old block
        await self.scrub_case(reserve)

    # Setup
    async def fill_groups(self):
        """Create every group (64 buckets each) and one route per group"""
        hops = stimulus.FORWARD_HOPS
        creates = []
        for group in range(len(stimulus.GROUP_MEMBERS), self.build.ecmp_groups):
            members = [hops[(4 * group + step) % len(hops)] for step in range(4)]
            creates.append(commands.group_create(group, members))
        await self.runner.run_all(creates, strict=True)
        routes = [group_route(group) for group in range(self.build.ecmp_groups)]
        await self.runner.run_all([insert(*route, group, KIND_GROUP) for group, route in enumerate(routes)], strict=True)
        self.traffic.heat(routes)
        await self.cycles(600)

        # Check that the groups fill the low class-5 blocks exactly
        counts = await self.fence_and_counts("after every group was created")
        blocks = self.build.ecmp_groups + 8
        expected = {3: 0, 4: 0, 5: blocks - self.build.ecmp_groups * BLOCK_WORDS // 32}
        seen = {size_class: counts[(POOL_ALLOCATOR, size_class)] for size_class in expected}
        self.logger.info(f"pool after {self.build.ecmp_groups} groups: free blocks by class {seen}")
        if seen != expected:
            self.runner.fail(f"{self.build.ecmp_groups} group creates, then a fence", f"pool free counts {expected}", f"{seen}")

    async def bring_pool_to_reserve(self):
        """Take every class-5 block but the last out of use, which leaves the last one as the reserve.

        The pool keeps eight spare class-5 blocks, so commands alone never reach the reserve. A
        member swap splits a new class-5 block only when no smaller block is free, so before each
        swap the bitmap words that hold free class-3 and class-4 blocks are broken by ECC_INJECT.
        The swap's allocation finds them, the allocator drops their free blocks for good, and the
        class-5 count stays exact because the class-5 word is never broken."""
        registers = self.env.registers
        pool = BuddyPool(self.build.ecmp_groups + 8)
        for group in range(self.build.ecmp_groups):
            pool.allocate(group)
        await self.check_bases(pool, "after the creates")
        await registers.write("IRQ_STATUS", 0xFFFFFFFF)
        await error_counts_clear(registers)

        # Split one class-5 block per swap until a single one is left
        group = 0
        while len(pool.free[LARGEST_CLASS]) > 1:
            if not await self.break_free_words(pool):
                return None
            members = self.model.tables().groups[group].members()
            spare = next(hop for hop in stimulus.FORWARD_HOPS if hop not in members)
            await self.runner.run(member_swap(group, members[0], spare), strict=True)
            pool.lose_broken()
            pool.move(group)
            await self.runner.run(fence(), strict=True)
            if not await self.check_bases(pool, f"after the swap on group {group}"):
                return None
            group = (group + 1) % self.build.ecmp_groups
        self.logger.info(f"reserve: {pool.swaps} swaps, class-5 block {min(pool.free[LARGEST_CLASS])} left free")

        # Free one group, break every word with a free block, and check that a create is refused
        freed = self.build.ecmp_groups - 1
        self.kept = list(range(freed))
        await self.runner.run(delete(*group_route(freed)), strict=True)
        await self.runner.run(commands.group_delete(freed), strict=True)
        await self.runner.run(fence(), strict=True)
        pool.release(freed)
        if not await self.break_free_words(pool):
            return None
        create = await self.runner.run(commands.group_create(freed, (1, 2)))
        pool.lose_broken()
        lost = await registers.read("ALLOC_LOST")
        self.pool_lost = True
        if create.status != STATUS_TABLE_FULL or lost != 1 << POOL_ALLOCATOR:
            self.runner.fail(
                f"group create {freed} with one class-5 block and no smaller block free in the pool",
                f"TABLE_FULL (the block is the reserve), ALLOC_LOST {1 << POOL_ALLOCATOR:#x}",
                f"{commands.status_name(create.status)}, ALLOC_LOST {lost:#x}",
            )
            return None
        self.traffic.heat([group_route(group) for group in self.kept])
        base = min(pool.free[LARGEST_CLASS]) * CLASS5_WORDS
        self.logger.info(f"reserve: pool down to the class-5 block at word {base}, group create refused")
        return base

    async def break_free_words(self, pool):
        """Inject a double-bit error into each class-3 and class-4 bitmap word that holds a free block"""
        registers = self.env.registers
        for size_class, word in pool.free_words():
            address = size_class << 17 | word
            await registers.write("ECC_INJECT_ADDR", address)
            await registers.write(
                "ECC_INJECT",
                host.INJECT_GO | 2 << host.INJECT_BITS_SHIFT | POOL_ALLOCATOR << host.INJECT_TARGET_SHIFT | host.INJECT_ALLOCATOR,
            )
            for _ in range(400):
                state = await registers.read("ECC_INJECT")
                if not state & host.INJECT_GO:
                    break
            if state & (host.INJECT_GO | host.INJECT_SKIPPED):
                self.runner.fail(
                    f"ECC_INJECT two bits into pool bitmap word {address:#x}", "GO 0 and SKIPPED 0", f"{state:#x}"
                )
                return False
            pool.broken.append((size_class, word))

        # Check that the losses of the last swap were logged with source allocator
        entries = await host.error_log(registers)
        expected = [(POOL_ALLOCATOR, size_class << 17 | word, host.SOURCE_ALLOCATOR) for size_class, word in pool.logged]
        if sorted(entries) != sorted(expected):
            self.runner.fail(
                "allocations that found broken pool bitmap words, then the error log",
                host.log_text(expected),
                host.log_text(entries),
            )
            return False
        pool.logged = []
        return True

    # One remove
    async def remove_member(self, group, errors=False):
        """Remove the group's highest member while watching its descriptor and old block every cycle"""
        members = self.model.tables().groups[group].members()
        old_base = self.group_base(group)
        restore = Restore(group, old_base)
        self.requests.target = group_route(group)
        self.requests.cycles = []
        self.traffic.heat([group_route(group)])
        await self.cycles(200)

        ticket = self.runner.submit(commands.member_remove(group, members[-1]), strict=True)
        watch = cocotb.start_soon(self.watch(ticket, restore, errors))
        await ticket.done.wait()
        await watch
        await self.cycles(300)
        self.requests.target = None
        restore.entries = list(self.requests.cycles)
        if restore.commits and not errors:
            self.delays.append(restore.commits[0] - ticket.pushed)
        if ticket.status != STATUS_OK:
            self.runner.fail(f"member remove {group} {members[-1]}", "status OK", commands.status_name(ticket.status))
        return restore

    async def watch(self, ticket, restore, errors):
        descriptor = self.descriptors.read(restore.group)
        old_words = range(restore.old_base, restore.old_base + BLOCK_WORDS)
        contents = {address: self.pool.read(address) for address in old_words}
        scrubber = self.scrubber() if errors else None

        # Keep watching past the completion, which is posted when the last token enters, 32 cycles
        # before that token writes the descriptor
        tail = COMPLETION_TAIL
        while tail:
            if ticket.done.is_set():
                tail -= 1
            if errors:
                self.keep_single_errors(old_words)
            await RisingEdge(self.dut.clk)
            cycle = self.cycle
            code = self.descriptors.read(restore.group)
            if code != descriptor:
                descriptor = code
                data, _ = self.descriptors.read_data(restore.group)
                restore.bases.append(data >> GROUP_BASE_SHIFT)
                restore.commits.append(cycle)
                if scrubber is not None and len(restore.commits) == 1:
                    restore.sweep_at_commit = int(scrubber.sweep_addr.value)
            for address in old_words:
                code = self.pool.read(address)
                if code != contents[address] and self.pool_data(code) != self.pool_data(contents[address]):
                    restore.rewrites.append((cycle, address))
                contents[address] = code
            if scrubber is not None and int(scrubber.sweep_addr.value) in old_words:
                restore.scrub_inside.append(cycle)

    def pool_data(self, code):
        data, _ = secded.decode(code, self.pool.width)
        return data

    def check_restore(self, restore, reserve):
        """The descriptor goes to the reserve and back, and the old block is rewritten late enough"""
        text = f"member remove on group {restore.group} (old block at word {restore.old_base}) at the pool reserve"
        if restore.bases != [reserve, restore.old_base]:
            self.runner.fail(text, f"descriptor base {reserve}, then back to {restore.old_base}", f"bases {restore.bases}")
            return
        first, second = restore.commits
        written = [cycle for cycle, _ in restore.rewrites]
        if not written:
            self.runner.fail(text, "the old block rewritten between the two commits", "no word of it changed")
            return
        if min(written) < first + POOL_READ_DELAY or max(written) >= second:
            self.runner.fail(
                text,
                f"old block rewritten from {POOL_READ_DELAY} cycles after the first commit (cycle {first}) "
                f"and before the second (cycle {second})",
                f"rewrites in cycles {min(written)} to {max(written)}",
            )
        straddling = sorted({entry - first for entry in restore.entries if entry - first in STRADDLE})
        self.logger.info(
            f"restore of group {restore.group}: commits in cycles {first} and {second}, old block rewritten "
            f"in cycles {min(written)} to {max(written)} ({min(written) - first} cycles after the first commit), "
            f"lookups of the group entered {len(straddling)} of the {len(STRADDLE)} cycles {STRADDLE.start} "
            f"to {STRADDLE.stop - 1} from it"
        )
        if len(straddling) < STRADDLE_MINIMUM:
            self.runner.fail(
                text,
                f"lookups of the group entering in at least {STRADDLE_MINIMUM} of the cycles whose descriptor read "
                "meets the first commit",
                f"{len(straddling)} ({straddling})",
            )

    # Scrubber case
    async def scrub_case(self, reserve):
        """Removes with the scrubber at interval 1 until a scrub read lands in the old block during the rewrite"""
        registers = self.env.registers
        await registers.write("SCRUB_INTERVAL", SCRUB_FASTEST)
        self.logger.info("reserve: member removes with SCRUB_INTERVAL 1 and single-bit errors in the old block")
        met = []
        self.sweep_correction = 0
        groups = self.kept[6:] + self.kept[:6]
        for group in groups[:SCRUB_TRIES]:
            await self.wait_for_scrubber(group)
            restore = await self.remove_member(group, errors=True)
            self.check_restore(restore, reserve)
            if restore.commits and restore.rewrites:
                first, second = restore.commits[0], restore.commits[-1]
                inside = [cycle for cycle in restore.scrub_inside if first <= cycle <= second]
                self.logger.info(
                    f"scrub: sweep address {restore.sweep_at_commit} at the first commit, inside the old block "
                    f"of group {group} in {len(inside)} cycles between the two commits"
                )
                if inside:
                    met.append(group)

                # Correct the lead by how far the sweep was from the block's first word at the commit
                depth = (self.build.ecmp_groups + 8) * 32
                miss = (restore.sweep_at_commit - restore.old_base + depth // 2) % depth - depth // 2
                self.sweep_correction += miss + SWEEP_ENTRY
            self.restore_single_errors(group)
            await self.check_pool_words([group], f"after the remove on group {group} under scrubbing")
            if len(met) >= SCRUB_MEETINGS:
                break
        await registers.write("SCRUB_INTERVAL", 0)
        single = await registers.read("ECC_SINGLE_COUNT")
        self.logger.info(f"scrub: the sweep met the rewrite for groups {met}, ECC_SINGLE_COUNT {single}")
        if len(met) < SCRUB_MEETINGS:
            self.runner.fail(
                f"{SCRUB_TRIES} removes at the reserve with SCRUB_INTERVAL 1",
                f"the scrubber reading the old block between the two commits in {SCRUB_MEETINGS} removes",
                f"{len(met)} ({met})",
            )

    def scrubber(self):
        return self.pool.bank.u_scrubber

    async def wait_for_scrubber(self, group):
        """Push the remove when the sweep is about to reach the group's old block at the first commit"""
        sweep = self.scrubber().sweep_addr
        depth = (self.build.ecmp_groups + 8) * 32
        old_base = self.group_base(group)

        # Measure the sweep rate, then wait for the lead that the remove's time to its first commit needs
        start, first = int(sweep.value), self.cycle
        await self.cycles(400)
        rate = ((int(sweep.value) - start) % depth) / (self.cycle - first)
        lead = int(rate * self.commit_delay) + self.sweep_correction
        target = (old_base - lead) % depth
        for _ in range(40000):
            if (int(sweep.value) - target) % depth < 4:
                break
            await RisingEdge(self.dut.clk)
        self.logger.info(
            f"scrub: sweep at {int(sweep.value)}, {rate:.3f} words per cycle, remove on group {group} pushed "
            f"{lead} words ahead of its old block at {old_base}"
        )

    @property
    def commit_delay(self):
        return sum(self.delays) / len(self.delays)

    def keep_single_errors(self, addresses):
        """Invert one bit of every clean word, so that each scrub read finds a correctable error"""
        for address in addresses:
            _, status = self.pool.read_data(address)
            if status == "clean":
                self.pool.flip(address, (0,))

    def restore_single_errors(self, group):
        base = self.group_base(group)
        for address in range(base, base + BLOCK_WORDS):
            _, status = self.pool.read_data(address)
            if status == "corrected":
                self.pool.flip(address, (0,))

def test_top_ecmp_reserve_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_ecmp",
        build="small",
        seed=SEED,
        name="top_ecmp/top_ecmp_reserve_small",
        testcase=["EcmpReserveTest"],
    )
