"""ACL engine testbench: bank slots, commit sequencer and deferred free modelled cycle by cycle"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import apl_model as model
from acl_engine_placement import SLOT_BITS, AclPlacement, pack_location, slot_fields
from apl_axi import Completion, encode_descriptor

CLOCK_NS = 10
MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
TABLE_RULE, TABLE_BUCKET0, TABLE_SRC_RANGE, TABLE_DST_RANGE, TABLE_OVERFLOW, TABLE_NONE = 23, 24, 40, 41, 42, 63
RULE_ALLOCATOR = 16
LOOKUP_LOAD = 0.83
SLOTS = 4


class AclBench:
    """Drives the engine harness and checks every write that lookups could observe"""

    def __init__(self, dut, build="small", seed=1, load=LOOKUP_LOAD):
        self.dut = dut
        self.build = build
        self.placement = AclPlacement(build)
        self.groups = self.placement.groups
        self.banks = 2 * self.groups + 2
        self.overflow_bank = self.banks - 1
        self.rng = random.Random(seed)
        self.load = load
        self.cycle = 0
        self.seq = 0
        self.commands = deque()
        self.presented = None
        self.waiters = {}
        self.current = None
        self.tokens = {}
        self.swaps = {}
        self.swapping = None
        self.committing = {}
        self.unlinked = []
        self.releases = deque()
        self.forced_busy = {}
        self.words = {}
        self.staged = {}
        self.visible = {}
        self.live = set()
        self.ranges = [[(0, 0, 0)] * 64, [(0, 0, 0)] * 64]
        self.shadows = [[(0, 0, 0)] * 64, [(0, 0, 0)] * 64]
        self.patterns_written = {}
        self.release_hold = False
        self.move_writes = 0
        self.errors = []

    # Setup
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        for name in (
            "command_valid",
            "command_descriptor",
            "command_seq",
            "commit_free_ready",
            "commit_req_ready",
            "slot_busy",
            "token_commit",
            "inject_valid",
            "inject_flip_count",
            "inject_lane",
            "inject_table",
            "inject_addr",
            "range_src_entry",
            "range_dst_entry",
            "range_swapped",
            "rule_release_valid",
            "rule_release_id",
        ):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        while True:
            await FallingEdge(dut.clk)
            if dut.init_done.value == 1:
                break
        self.log(f"banks initialized, lookups on {self.load:.0%} of cycles")
        self.loop = cocotb.start_soon(self.run_cycles())

    def log(self, message):
        self.dut._log.info(message)

    async def reset(self, cycles=2, commands=()):
        """Reset the engine and its banks in mid-command, dropping every command and table model,
        and present the given commands from the reset on, returning their sequence numbers"""
        dut = self.dut
        dut.rst_n.value = 0
        self.commands.clear()
        self.presented = None
        self.current = None
        self.waiters.clear()
        self.tokens.clear()
        self.swaps.clear()
        self.committing.clear()
        self.unlinked = []
        self.releases.clear()
        self.forced_busy.clear()
        self.words.clear()
        self.staged.clear()
        self.visible.clear()
        self.live.clear()
        self.ranges = [[(0, 0, 0)] * 64, [(0, 0, 0)] * 64]
        self.shadows = [[(0, 0, 0)] * 64, [(0, 0, 0)] * 64]
        self.patterns_written.clear()
        self.placement = AclPlacement(self.build)
        seqs = [self.submit(command) for command in commands]
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.log(f"reset for {cycles} cycles at cycle {self.cycle}")
        return seqs

    # Commands
    def descriptor(self, command):
        return int.from_bytes(encode_descriptor(command), "little")

    def submit(self, command):
        """Queue one command and return its sequence number"""
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        self.waiters[seq] = None
        self.commands.append((seq, command, self.cycle))
        return seq

    async def run(self, command, limit=20000):
        """Issue one command and wait for its completion, returning it with its cycle count"""
        return await self.wait(self.submit(command), limit)

    async def wait(self, seq, limit=20000):
        start = self.cycle
        while self.waiters[seq] is None:
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"command {seq} took over {limit} cycles"
            if self.errors:
                raise AssertionError(self.errors[0])
        return self.waiters.pop(seq)

    # Per-cycle model
    async def run_cycles(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        busy = 0
        tokens = 0
        for bank in range(self.banks):
            if self.forced_busy.get(bank, 0) > self.cycle or self.rng.random() < self.load:
                busy |= 1 << bank
        for bank, command in self.tokens.pop(self.cycle, []):
            tokens |= 1 << bank
            self.committing[bank] = command
        dut.slot_busy.value = busy
        dut.token_commit.value = tokens

        # Copy a range table when its token reaches the intake register
        self.swapping = self.swaps.pop(self.cycle, None)
        dut.range_swapped.value = int(self.swapping is not None)

        # Present the next command until the engine takes it
        if self.presented is None and self.commands:
            self.presented = self.commands.popleft()
        if self.presented is not None:
            seq, command, _ = self.presented
            dut.command_valid.value = 1
            dut.command_descriptor.value = self.descriptor(command)
            dut.command_seq.value = seq
        else:
            dut.command_valid.value = 0

        # Grant commits at random turns and file frees at once
        dut.commit_req_ready.value = int(self.rng.random() < 0.5)
        dut.commit_free_ready.value = 1

        # Return rule IDs from deferred free once due
        if self.releases and self.releases[0][0] <= self.cycle and not self.release_hold:
            dut.rule_release_valid.value = 1
            dut.rule_release_id.value = self.releases[0][1]
        else:
            dut.rule_release_valid.value = 0

        # Answer range-table audit reads from the active copy of each table
        index = int(dut.range_read_index.value)
        for which, port in enumerate((dut.range_src_entry, dut.range_dst_entry)):
            valid, boundary, labels = self.ranges[which][index]
            port.value = labels | boundary << 16 | valid << 32

    def sample(self):
        dut = self.dut
        if dut.command_valid.value == 1 and dut.command_ready.value == 1:
            self.current = self.presented
            self.presented = None

        # Apply bank writes as the banks do, and check visibility after each cycle's writes
        grants = int(dut.tap_grant.value)
        commits = int(dut.tap_commit_done.value)
        if grants or commits:
            self.bank_writes(grants, commits)

        if dut.commit_free_valid.value == 1:
            free = int(dut.commit_free.value)
            allocator = free >> 23 & 0x1F
            if allocator != RULE_ALLOCATOR:
                self.errors.append(f"free filed for allocator {allocator}")
            self.unlinked.append(free >> 3 & 0xFFFFF)

        if dut.rule_release_valid.value == 1 and dut.rule_release_ready.value == 1:
            _, rule_id = self.releases.popleft()
            self.placement.release(rule_id)

        # Copy before this cycle's shadow write, which belongs to the next swap
        if self.swapping is not None:
            self.ranges[self.swapping] = list(self.shadows[self.swapping])

        if dut.pattern_write_valid.value == 1:
            self.patterns_written[int(dut.pattern_write_group.value)] = int(dut.pattern_write_value.value)
        if dut.range_write_valid.value == 1:
            which = 1 if int(dut.range_write_table.value) == TABLE_DST_RANGE else 0
            entry = int(dut.range_write_entry.value)
            self.shadows[which][int(dut.range_write_index.value)] = (
                entry >> 32 & 1,
                entry >> 16 & 0xFFFF,
                entry & 0xFFFF,
            )

        if dut.commit_req_valid.value == 1 and dut.commit_req_ready.value == 1:
            self.commit()

    def commit(self):
        dut = self.dut
        table = int(dut.commit_req_table.value)
        unlinks = int(dut.commit_req_unlinks.value)
        completion = Completion.decode(int(dut.commit_req_completion.value).to_bytes(32, "little"))
        if self.current is None or completion.seq != self.current[0]:
            self.errors.append(f"commit for seq {completion.seq} out of turn")
            return

        # Send the token to its bank, or to the front end's range table copy, after a delay
        if table in (TABLE_SRC_RANGE, TABLE_DST_RANGE):
            due = self.cycle + self.rng.randint(2, 30)
            self.swaps[due] = table - TABLE_SRC_RANGE
        elif table != TABLE_NONE:
            bank = self.bank_of(table)
            due = self.cycle + self.rng.randint(3, 30)
            self.tokens.setdefault(due, []).append((bank, self.current[1]))

        # Release deleted IDs once their epoch drains
        if unlinks:
            for rule_id in self.unlinked:
                self.releases.append((self.cycle + self.rng.randint(40, 300), rule_id))
        elif self.unlinked:
            self.errors.append("free filed with a commit that does not unlink")
        self.unlinked = []

        seq, command, start = self.current
        self.current = None
        self.waiters[seq] = (completion, self.cycle - start)

    def bank_of(self, table):
        if table == TABLE_RULE:
            return 0
        if table == TABLE_OVERFLOW:
            return self.overflow_bank
        return table - TABLE_BUCKET0 + 1

    # Visibility of every committed rule
    def slot_ids(self, bank, word):
        if bank == 0:
            return []
        slots = 1 if bank == self.overflow_bank else SLOTS
        found = []
        for slot in range(slots):
            fields = slot_fields(word >> (SLOT_BITS * slot))
            if fields["valid"]:
                found.append(fields["rule_id"])
        return found

    def set_word(self, bank, addr, word):
        for rule_id in self.slot_ids(bank, self.words.get((bank, addr), 0)):
            self.visible[rule_id] -= 1
        for rule_id in self.slot_ids(bank, word):
            self.visible[rule_id] = self.visible.get(rule_id, 0) + 1
        self.words[(bank, addr)] = word

    def merge(self, bank, word, slices, part):
        """Put one slot into a bucket word, as the bank's read-modify-write does"""
        if bank in (0, self.overflow_bank):
            return part
        slot = slices >> (2 * bank) & 3
        mask = ((1 << SLOT_BITS) - 1) << (SLOT_BITS * slot)
        return word & ~mask | (part & ((1 << SLOT_BITS) - 1)) << (SLOT_BITS * slot)

    def bank_writes(self, grants, commits):
        dut = self.dut
        data = int(dut.tap_data.value) if grants else 0
        ops = int(dut.tap_op.value) if grants else 0
        addrs = int(dut.tap_addr.value) if grants else 0
        slices = int(dut.tap_slice.value) if grants else 0
        width = len(dut.tap_data.value) // self.banks
        committed = None
        for bank in range(self.banks):
            if grants >> bank & 1:
                op = ops >> (2 * bank) & 3
                addr = addrs >> (20 * bank) & 0xFFFFF
                part = data >> (width * bank) & ((1 << width) - 1)
                if op == MAINT_WRITE:
                    self.set_word(bank, addr, self.merge(bank, self.words.get((bank, addr), 0), slices, part))
                    self.move_writes += bank != 0
                elif op == MAINT_STAGE:
                    # Further stages of the staged address go into the same word
                    base = self.words.get((bank, addr), 0)
                    if bank in self.staged and self.staged[bank][0] == addr:
                        base = self.staged[bank][1]
                    self.staged[bank] = (addr, self.merge(bank, base, slices, part))
            if commits >> bank & 1:
                addr, word = self.staged.pop(bank)
                before = set(self.slot_ids(bank, self.words.get((bank, addr), 0)))
                self.set_word(bank, addr, word)
                after = set(self.slot_ids(bank, word))
                self.live |= after - before
                committed = self.committing.pop(bank)
        self.check_visible(committed)

    def check_visible(self, command):
        allowed = set()
        if command is not None:
            if command.opcode == model.OP_RULE_DELETE:
                allowed.add(command.fields["rule_id"])
            if command.opcode in (model.OP_AUDIT_WRITE, model.OP_AUDIT_REPAIR):
                allowed = set(self.live)
        for rule_id in list(self.live):
            if self.visible.get(rule_id, 0) == 0:
                if rule_id in allowed:
                    self.live.discard(rule_id)
                else:
                    self.errors.append(f"cycle {self.cycle}: rule {rule_id} visible in no slot")

    # Checks against the placement reference
    def check_tables(self):
        placement = self.placement
        for group in range(self.groups):
            for table in (0, 1):
                bank = 1 + 2 * group + table
                for bucket in range(placement.buckets):
                    expected = placement.bucket_word(group, table, bucket)
                    seen = self.words.get((bank, bucket), 0)
                    assert seen == expected, (
                        f"group {group} table {table} bucket {bucket}: rules "
                        f"{self.slot_ids(bank, seen)}, expected {self.slot_ids(bank, expected)}"
                    )
        for index in range(placement.build.acl_overflow):
            seen = self.words.get((self.overflow_bank, index), 0)
            assert seen == placement.overflow_word(index), f"overflow entry {index} differs"
        for rule_id in placement.present - placement.broken_entries:
            word = self.words.get((0, rule_id), 0)
            assert word >> 62 & 1, f"rule table entry {rule_id} not valid"
            location = word >> 46 & 0xFFFF
            assert location == pack_location(placement.locations[rule_id]), (
                f"rule {rule_id} location {location:#x}, expected "
                f"{pack_location(placement.locations[rule_id]):#x}"
            )

    async def settle(self):
        """Wait until every token has written its bank or range table"""
        while self.tokens or self.staged or self.swaps:
            await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        if self.errors:
            raise AssertionError(self.errors[0])

    async def drain_releases(self):
        """Wait until every deleted rule ID is back"""
        while self.releases or self.unlinked:
            await FallingEdge(self.dut.clk)
        await self.settle()

    def force_busy(self, bank, cycles):
        self.forced_busy[bank] = self.cycle + cycles
