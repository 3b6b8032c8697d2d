"""Result stage testbench: drives walk and side results cycle by cycle and checks each result"""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import result_stage as model
from trie_image import BankBackdoor, width_of

CLOCK_NS = 10

# Schedule, in cycles after the result table read
ACL_DELAY = 6
RETIRE_DELAY = 6
COMMIT_DELAY = {
    model.TABLE_RESULT: 0,
    model.TABLE_GROUP: 2,
    model.TABLE_BUCKET: 4,
    model.TABLE_NEXT_HOP: 6,
}
COMMIT_DONE_DELAY = 1
OUTPUT_FIFO_DEPTH = 64

# Table sizes of each build, told apart by the width of the result pointer
BUILD_SIZES = {
    "small": {"result_depth": 512, "next_hop_depth": 256, "ecmp_groups": 16},
    "scale16": {"result_depth": 16384, "next_hop_depth": 4096, "ecmp_groups": 256},
    "default": {"result_depth": 262144, "next_hop_depth": 65536, "ecmp_groups": 4096},
}
BUILD_OF_POINTER_WIDTH = {9: "small", 14: "scale16", 18: "default"}

MAINT_READ, MAINT_STAGE = 0, 2
TABLE_NAMES = {
    model.TABLE_RESULT: "result",
    model.TABLE_GROUP: "group",
    model.TABLE_BUCKET: "bucket",
    model.TABLE_NEXT_HOP: "next_hop",
}
FOREIGN_TABLES = (0, 3, 16, 18, 23, 40, 63)


def build_sizes(build):
    """Table sizes and word widths of a build"""
    sizes = dict(BUILD_SIZES[build])
    sizes["pool_words"] = (sizes["ecmp_groups"] + 8) * 32
    sizes["pool_ptr_width"] = width_of(sizes["pool_words"])
    sizes["init_cycles"] = max(sizes["result_depth"], sizes["pool_words"], sizes["next_hop_depth"])
    return sizes


@dataclass
class Lookup:
    walk: model.Walk
    host: model.Host = field(default_factory=model.Host)
    acl: model.Acl = field(default_factory=model.Acl)
    label: str = ""
    ext: model.Ext = field(default_factory=model.Ext)


@dataclass
class Slot:
    lookup: Lookup = None
    token: int = None
    on_token: object = None
    expected: model.Result = None
    reads: list = field(default_factory=list)
    cycle: int = 0


class Watchdog:
    def __init__(self, limit):
        self.limit = limit
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        if self.cycles > self.limit:
            raise AssertionError(f"watchdog: test ran past {self.limit} cycles")


class ResultBench:
    """One result stage, its tables in a model, and a cycle loop that drives and checks it"""

    def __init__(self, dut, seed, cycle_limit, resets):
        self.dut = dut
        self.log = dut._log
        self.build = BUILD_OF_POINTER_WIDTH[len(dut.walk_result_ptr)]
        self.rng = random.Random(seed)
        geometry = build_sizes(self.build)
        self.sizes = model.Sizes(
            next_hop_depth=geometry["next_hop_depth"],
            ecmp_groups=geometry["ecmp_groups"],
        )
        self.result_depth = geometry["result_depth"]
        self.watchdog = Watchdog(cycle_limit + resets * geometry["init_cycles"])
        self.widths = {
            model.TABLE_RESULT: 17,
            model.TABLE_GROUP: geometry["pool_ptr_width"] + 11,
            model.TABLE_BUCKET: 128,
            model.TABLE_NEXT_HOP: 35,
        }
        stage = dut.u_stage
        banks = {
            model.TABLE_RESULT: stage.u_result_bank,
            model.TABLE_GROUP: stage.u_group_bank,
            model.TABLE_BUCKET: stage.u_bucket_bank,
            model.TABLE_NEXT_HOP: stage.u_next_hop_bank,
        }
        self.backdoors = {
            table: BankBackdoor(bank, self.widths[table]) for table, bank in banks.items()
        }
        self.tables = model.Tables(self.sizes)
        self.miss_action = model.ACTION_DROP
        self.miss_data = 0

        # Stream state
        self.slots = deque()
        self.expected = deque()
        self.acl_line = deque([None] * ACL_DELAY)
        self.retire_line = deque([None] * RETIRE_DELAY)
        self.commit_line = deque()
        self.credits = OUTPUT_FIFO_DEPTH
        self.ready_policy = lambda: True
        self.reset_cycles = 0
        self.after_reset = None
        self.reset_end = None
        self.maint_queue = {table: deque() for table in TABLE_NAMES}
        self.maint_granted = {table: False for table in TABLE_NAMES}
        self.responses = {table: [] for table in TABLE_NAMES}
        self.commits_seen = {table: 0 for table in TABLE_NAMES}
        self.next_tag = 0

        # Figures
        self.cycle = 0
        self.issued = 0
        self.received = 0
        self.reasons = [0] * len(model.REASON_NAMES)
        self.broken_reads = {table: 0 for table in TABLE_NAMES}
        self.credit_stalls = 0
        self.max_outstanding = 0
        self.latencies = set()
        self.ext_carries = 0
        self.ext_wraps = 0

    # Start-up

    @classmethod
    async def start(cls, dut, seed, cycle_limit, resets=0):
        """Reset the stage and wait for its init sweep, with a watchdog that allows for resets"""
        bench = cls(dut, seed, cycle_limit, resets)
        bench._drive_idle()
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await FallingEdge(dut.clk)
        dut.reset_held.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await bench.wait_init()
        bench.loop = cocotb.start_soon(bench._cycle_loop())
        bench.log.info(f"{bench.build} build, seed {seed}")
        return bench

    async def wait_init(self):
        """Wait for every bank's init sweep"""
        dut = self.dut
        for name in TABLE_NAMES.values():
            done = getattr(dut, f"{name}_init_done")
            while not int(done.value):
                await RisingEdge(done)
        await FallingEdge(dut.clk)
        self.log.info("init sweeps done")

    def _drive_idle(self):
        dut = self.dut
        dut.m_axis_res_tready.value = 1
        dut.scrub_interval.value = 0
        dut.miss_action.value = self.miss_action
        dut.miss_data.value = self.miss_data
        self._drive_walk(None, None)
        self._drive_acl(None)
        for name in TABLE_NAMES.values():
            getattr(dut, f"{name}_req_valid").value = 0
            getattr(dut, f"{name}_req_op").value = 0
            getattr(dut, f"{name}_req_addr").value = 0
            getattr(dut, f"{name}_req_data").value = 0
            getattr(dut, f"{name}_req_tag").value = 0

    # Tables

    def set_miss(self, action, data):
        """Change the miss action while no lookup is in flight"""
        self.miss_action, self.miss_data = action, data
        self.dut.miss_action.value = action
        self.dut.miss_data.value = data

    def write(self, table, address, value):
        """Store an entry in the model and its encoded word in the bank"""
        self.tables.store(table, address, value)
        self.tables.broken.discard((table, address))
        self.backdoors[table].write(address, self.tables.word(table, address))

    def write_route(self, address, kind, index):
        self.write(model.TABLE_RESULT, address, (kind, index))

    def write_group(self, index, group):
        self.write(model.TABLE_GROUP, index, group)

    def write_buckets(self, address, next_hops):
        self.write(model.TABLE_BUCKET, address, list(next_hops))

    def write_next_hop(self, index, entry):
        self.write(model.TABLE_NEXT_HOP, index, entry)

    def corrupt(self, table, address, bits):
        """Rewrite a word with bits flipped: two bits make it uncorrectable, one is corrected"""
        positions = self.rng.sample(range(self.widths[table]), bits)
        self.backdoors[table].write(address, self.tables.word(table, address), positions)
        if bits >= 2:
            self.tables.broken.add((table, address))
        else:
            self.tables.broken.discard((table, address))

    def clear_tables(self):
        """Forget the model's contents after an init sweep zeroed the banks"""
        self.tables = model.Tables(self.sizes)

    # Stimulus

    def lookup(self, walk=None, host=None, acl=None, label="", ext=None):
        """Queue a lookup and return its slot, which gets its expected result as it enters"""
        walk = walk or model.Walk()
        walk.tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFFFF
        lookup = Lookup(walk, host or model.Host(), acl or model.Acl(), label, ext or model.Ext())
        slot = Slot(lookup=lookup)
        self.slots.append(slot)
        return slot

    def token(self, table, on_token=None):
        """Queue a commit token; on_token runs when the token enters, to update the model"""
        self.slots.append(Slot(token=table, on_token=on_token))

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.slots.append(Slot())

    def maint(self, table, op, address, data=0):
        tag = self.rng.getrandbits(8)
        self.maint_queue[table].append((op, address, data, tag))
        return tag

    async def stage_commit(self, table, address, data):
        """Stage a commit word through the maintenance port and wait for its acknowledgement"""
        count = len(self.responses[table])
        tag = self.maint(table, MAINT_STAGE, address, data)
        while len(self.responses[table]) == count:
            await FallingEdge(self.dut.clk)
        op, rsp_tag = self.responses[table][-1][:2]
        assert (op, rsp_tag) == (MAINT_STAGE, tag), f"stage response {op}/{rsp_tag}, tag {tag}"
        assert int(getattr(self.dut, f"{TABLE_NAMES[table]}_staged").value) == 1

    async def drain(self):
        """Wait until every queued slot has been driven and every result has left"""
        while self.slots or self.expected:
            await FallingEdge(self.dut.clk)

        # Let a trailing token reach the next-hop bank
        for _ in range(ACL_DELAY + 2):
            await FallingEdge(self.dut.clk)
        assert not self.expected

    async def reset(self, cycles, after=None):
        """Assert rst_n for some cycles in the middle of whatever is running

        The loop calls after() in the last reset cycle, so the slots it queues start in the first
        cycle after reset.
        """
        self.reset_cycles = cycles
        self.after_reset = after
        while self.reset_cycles:
            await FallingEdge(self.dut.clk)

    # Cycle loop

    def _drive_walk(self, lookup, token):
        dut = self.dut
        rng = self.rng
        walk = lookup.walk if lookup else None
        host = lookup.host if lookup else None
        ext = lookup.ext if lookup else None

        # Fill idle fields with noise, because nothing may depend on them
        dut.walk_valid.value = int(lookup is not None)
        dut.walk_epoch.value = walk.epoch if walk else rng.getrandbits(2)
        dut.walk_tag.value = walk.tag if walk else rng.getrandbits(16)
        dut.walk_bad_vrf.value = int(walk.bad_vrf) if walk else rng.getrandbits(1)
        dut.walk_flow_hash.value = walk.flow_hash if walk else rng.getrandbits(16)
        dut.walk_route_hit.value = int(walk.route_hit) if walk else rng.getrandbits(1)
        dut.walk_result_ptr.value = walk.result_ptr if walk else rng.randrange(self.result_depth)
        dut.walk_ecc_error.value = int(walk.ecc_error) if walk else rng.getrandbits(1)
        dut.host_hit.value = int(host.hit) if host else rng.getrandbits(1)
        dut.host_route_kind.value = host.kind if host else rng.getrandbits(1)
        dut.host_route_index.value = host.index if host else rng.getrandbits(16)
        dut.host_ecc_error.value = int(host.ecc_error) if host else rng.getrandbits(1)
        dut.ext_inline_hit.value = int(ext.inline_hit) if ext else rng.getrandbits(1)
        dut.ext_route_kind.value = ext.kind if ext else rng.getrandbits(1)
        dut.ext_route_index.value = ext.index if ext else rng.getrandbits(16)
        dut.ext_trie_hit.value = int(ext.trie_hit) if ext else rng.getrandbits(1)
        # Split the extension's pointer into a node base and an offset, the base wrapping below zero
        pointer = ext.result_ptr if ext else rng.randrange(self.result_depth)
        offsets = 1 << len(dut.ext_result_offset)
        offset = rng.randrange(offsets)
        dut.ext_result_base.value = (pointer - offset) % (1 << len(dut.ext_result_base))
        dut.ext_result_offset.value = offset
        if ext and ext.trie_hit:
            self.ext_carries += int(pointer % offsets < offset)
            self.ext_wraps += int(pointer < offset)
        dut.ext_ecc_error.value = int(ext.ecc_error) if ext else rng.getrandbits(1)
        dut.token_valid.value = int(token is not None)
        dut.token_table_id.value = token if token is not None else rng.getrandbits(6)
        dut.token_epoch_advance.value = rng.getrandbits(1)

    def _drive_acl(self, acl):
        dut = self.dut
        rng = self.rng
        if acl is None:
            acl = model.Acl(
                hit=bool(rng.getrandbits(1)),
                rule_id=rng.getrandbits(13),
                action=rng.getrandbits(2),
                redirect=rng.getrandbits(16),
                policer_valid=bool(rng.getrandbits(1)),
                policer=rng.getrandbits(12),
                counter_valid=bool(rng.getrandbits(1)),
                counter=rng.getrandbits(14),
                ecc_error=bool(rng.getrandbits(1)),
            )
        dut.acl_hit.value = int(acl.hit)
        dut.acl_rule_id.value = acl.rule_id
        dut.acl_action.value = acl.action
        dut.acl_redirect.value = acl.redirect
        dut.acl_policer_valid.value = int(acl.policer_valid)
        dut.acl_policer.value = acl.policer
        dut.acl_counter_valid.value = int(acl.counter_valid)
        dut.acl_counter.value = acl.counter
        dut.acl_ecc_error.value = int(acl.ecc_error)

    def _next_slot(self):
        """Take the next slot, holding a lookup back while no credit is left"""
        if not self.slots:
            return Slot()
        if self.slots[0].lookup is not None and self.credits == 0:
            self.credit_stalls += 1
            return Slot()
        return self.slots.popleft()

    def _enter(self, slot):
        """Compute the expected result as the slot enters, in stream order"""
        if slot.token is not None and slot.on_token is not None:
            slot.on_token()
        if slot.lookup is None:
            return
        lookup = slot.lookup
        slot.expected = model.resolve(
            lookup.walk,
            lookup.host,
            lookup.acl,
            self.tables,
            self.miss_action,
            self.miss_data,
            slot.reads,
            lookup.ext,
        )
        for read in slot.reads:
            if read in self.tables.broken:
                self.broken_reads[read[0]] += 1
        slot.cycle = self.cycle
        self.expected.append(slot)
        self.credits -= 1
        self.issued += 1
        self.max_outstanding = max(self.max_outstanding, OUTPUT_FIFO_DEPTH - self.credits)

    def _drive_maint(self):
        dut = self.dut
        for table, name in TABLE_NAMES.items():
            queue = self.maint_queue[table]
            if self.maint_granted[table]:
                queue.popleft()
                self.maint_granted[table] = False
            valid = getattr(dut, f"{name}_req_valid")
            if queue:
                op, address, data, tag = queue[0]
                valid.value = 1
                getattr(dut, f"{name}_req_op").value = op
                getattr(dut, f"{name}_req_addr").value = address
                getattr(dut, f"{name}_req_data").value = data
                getattr(dut, f"{name}_req_tag").value = tag
            else:
                valid.value = 0

    def _sample_maint(self):
        dut = self.dut
        for table, name in TABLE_NAMES.items():
            if self.maint_queue[table] and int(getattr(dut, f"{name}_req_ready").value):
                self.maint_granted[table] = True
            if int(getattr(dut, f"{name}_rsp_valid").value):
                self.responses[table].append(
                    (
                        int(getattr(dut, f"{name}_rsp_op").value),
                        int(getattr(dut, f"{name}_rsp_tag").value),
                        int(getattr(dut, f"{name}_rsp_data").value),
                    )
                )
            if int(getattr(dut, f"{name}_commit_done").value):
                self.commits_seen[table] += 1

    def _restart(self):
        """Drop everything in flight, as a reset does"""
        self.slots.clear()
        self.expected.clear()
        self.acl_line = deque([None] * ACL_DELAY)
        self.retire_line = deque([None] * RETIRE_DELAY)
        self.commit_line.clear()
        self.credits = OUTPUT_FIFO_DEPTH
        for table in TABLE_NAMES:
            self.maint_queue[table].clear()
            self.maint_granted[table] = False

    async def _cycle_loop(self):
        dut = self.dut
        first_after_reset = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.watchdog.tick()

            # Hold reset, dropping the stream
            if self.reset_cycles:
                dut.rst_n.value = 0
                self._restart()
                self._drive_walk(None, None)
                self._drive_acl(None)
                self._drive_maint()
                self.reset_cycles -= 1
                first_after_reset = self.reset_cycles == 0
                if first_after_reset:
                    self.reset_end = self.cycle
                    if self.after_reset:
                        self.after_reset()
                continue
            dut.rst_n.value = 1

            # Drive this cycle's slot, its ACL result and the output ready
            slot = self._next_slot()
            self._enter(slot)
            self._drive_walk(slot.lookup, slot.token)
            self._drive_acl(self.acl_line.popleft())
            self.acl_line.append(slot.lookup.acl if slot.lookup else None)
            expected_retire = self.retire_line.popleft()
            self.retire_line.append(slot.lookup.walk.epoch if slot.lookup else None)
            if slot.token in COMMIT_DELAY:
                # A bank reports its commit in the cycle after the write
                done = self.cycle + COMMIT_DELAY[slot.token] + COMMIT_DONE_DELAY
                self.commit_line.append((done, slot.token))
            self._drive_maint()
            ready = int(self.ready_policy())
            dut.m_axis_res_tready.value = ready

            await ReadOnly()

            # Check the first cycle out of reset
            tvalid = int(dut.m_axis_res_tvalid.value)
            if first_after_reset:
                assert tvalid == 0, "m_axis_res tvalid in the first cycle after reset"
                first_after_reset = False

            # Check retirement and commits against the slots that entered
            retire = int(dut.retire.value)
            expected = int(expected_retire is not None)
            assert retire == expected, f"cycle {self.cycle}: retire {retire}, expected {expected}"
            if retire:
                assert int(dut.retire_epoch.value) == expected_retire, "retire epoch"
            self._check_commits()

            self._sample_maint()
            self.credits += int(dut.release_credit.value)
            assert self.credits <= OUTPUT_FIFO_DEPTH, "more credits returned than taken"
            if tvalid and ready:
                self._check_result(int(dut.m_axis_res_tdata.value))

    def _check_commits(self):
        dut = self.dut
        due = {table for cycle, table in self.commit_line if cycle == self.cycle}
        self.commit_line = deque(entry for entry in self.commit_line if entry[0] > self.cycle)
        for table, name in TABLE_NAMES.items():
            done = int(getattr(dut, f"{name}_commit_done").value)
            assert done == int(table in due), (
                f"cycle {self.cycle}: {name} commit_done {done}, token due {table in due}"
            )

    def _check_result(self, bits):
        assert self.expected, f"cycle {self.cycle}: result {bits:#034x} with no lookup in flight"
        slot = self.expected.popleft()
        got = model.Result.unpack(bits)
        assert model.Result.reserved_bits(bits) == 0, f"reserved result bits set in {bits:#034x}"
        if got != slot.expected:
            lookup = slot.lookup
            raise AssertionError(
                f"cycle {self.cycle}: {lookup.label or 'lookup'} tag {lookup.walk.tag}\n"
                f"  walk {lookup.walk}\n  ext {lookup.ext}\n  host {lookup.host}\n  acl {lookup.acl}\n"
                f"  reads {slot.reads}\n  expected {slot.expected}\n  got      {got}"
            )
        self.received += 1
        self.reasons[got.reason] += 1
        self.latencies.add(self.cycle - slot.cycle)
        if self.received % 2000 == 0:
            self.log.info(f"{self.received} results checked at cycle {self.cycle}")

    def report(self):
        reasons = ", ".join(
            f"{name} {count}" for name, count in zip(model.REASON_NAMES, self.reasons) if count
        )
        self.log.info(f"{self.received} results of {self.issued} lookups in {self.cycle} cycles")
        self.log.info(f"outcomes: {reasons}")
        broken = ", ".join(
            f"{TABLE_NAMES[table]} {count}" for table, count in self.broken_reads.items()
        )
        self.log.info(f"reads of double-bit words: {broken}")
        self.log.info(
            f"extension pointers with a carry out of the offset {self.ext_carries}, "
            f"wrapped below zero {self.ext_wraps}"
        )
        self.log.info(
            f"most results outstanding {self.max_outstanding}, "
            f"slots held for credit {self.credit_stalls}"
        )
        if self.latencies:
            self.log.info(
                f"cycles from the result table read to m_axis_res: {min(self.latencies)} to "
                f"{max(self.latencies)}"
            )
