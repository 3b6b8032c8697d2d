"""Table bank unit tests"""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[3] / "model")]

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

import apl_sim  # noqa: E402
import secded  # noqa: E402

CONFIGS = {
    "flop": {"DEPTH": 48, "DATA_W": 66, "LANE_W": 128},
    "macro": {"DEPTH": 2048, "DATA_W": 74, "LANE_W": 128},
    "lanes": {"DEPTH": 64, "DATA_W": 200, "LANE_W": 128},
    "uneven": {"DEPTH": 16, "DATA_W": 201, "LANE_W": 64},
    "early": {"DEPTH": 64, "DATA_W": 200, "LANE_W": 128, "EARLY_SLOT": 1},
    "slices": {"DEPTH": 32, "DATA_W": 2680, "LANE_W": 128, "EARLY_SLOT": 1, "SLICES": 4},
    "registered": {"DEPTH": 64, "DATA_W": 128, "LANE_W": 128, "MAINT_REGISTER": 1},
}

MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
SOURCE_LOOKUP, SOURCE_MAINT, SOURCE_SCRUB = 0, 1, 2
BANK_READ_LATENCY = 2
CLOCK_NS = 2.778
TABLE_NODE1, TABLE_HOST_WAY0 = 3, 18
INJECT_WAIT_LIMIT = 2000
# The harness puts one fan-out in front of the bank. Its request flop and the bank's claim flop
# delay the bank's start by two cycles, and its answer flop delays owned and done by one more.
INJECT_START_DELAY = 2
INJECT_ANSWER_DELAY = INJECT_START_DELAY + 1
# After done the bank holds the word until it sees the request fall, which it does through the
# same flops, so it is busy for three cycles past the last cycle of the request
INJECT_HOLD_CYCLES = 3


def secded_check_bits(data_width):
    """Extended Hamming check bits for one lane"""
    hamming = 1
    while (1 << hamming) < data_width + hamming + 1:
        hamming += 1
    return hamming + 1


def lane_layout(data_width, lane_width, slices=1):
    """Stored bit range of each lane's code word, lowest lane first, each slice whole lanes"""
    slice_width = data_width // slices
    lanes = -(-slice_width // lane_width)
    layout = []
    base = 0
    for _ in range(slices):
        for lane in range(lanes):
            width = (slice_width + lanes - 1 - lane) // lanes
            code = width + secded_check_bits(width)
            layout.append(range(base, base + code))
            base += code
    return layout


class RamBackdoor:
    """Reads and flips stored bits of the bank's RAM, flop array or macro grid"""

    def __init__(self, ram):
        if hasattr(ram, "gen_flop"):
            self.tiles = [[ram.gen_flop.mem]]
            self.tile_depth = len(ram.gen_flop.mem)
            self.tile_width = len(ram.gen_flop.mem[0])
            self.width = self.tile_width
            self.shape = f"flop array of {self.tile_depth} x {self.width} bits"
            return
        grid = ram.gen_macro
        rows = []
        for row in grid.gen_row:
            columns = []
            for column in row.gen_column:
                shape = next(child for child in column if hasattr(child, "u_macro"))
                columns.append(shape.u_macro.mem)
            rows.append(columns)
        self.tiles = rows
        self.tile_depth = len(rows[0][0])
        self.tile_width = len(rows[0][0][0])
        self.width = self.tile_width * len(rows[0])
        self.shape = (f"{len(rows)} x {len(rows[0])} grid of {self.tile_depth} x {self.tile_width} "
                      "macros")

    def _words(self, addr):
        row = self.tiles[addr // self.tile_depth]
        return [tile[addr % self.tile_depth] for tile in row]

    def peek(self, addr, width):
        value = 0
        for index, word in enumerate(self._words(addr)):
            value |= int(word.value) << (index * self.tile_width)
        return value & ((1 << width) - 1)

    def flip(self, addr, bits):
        words = self._words(addr)
        masks = [0] * len(words)
        for bit in bits:
            masks[bit // self.tile_width] ^= 1 << (bit % self.tile_width)
        for word, mask in zip(words, masks):
            if mask:
                word.value = int(word.value) ^ mask


class BankBench:
    """Drives the bank one cycle at a time and checks it against a model of the stored words"""

    def __init__(self, dut, seed, cycle_limit):
        config = CONFIGS[os.environ.get("APL_BANK_CONFIG", "flop")]
        self.dut = dut
        self.log = dut._log
        self.depth = config["DEPTH"]
        self.data_width = config["DATA_W"]
        self.slices = config.get("SLICES", 1)
        self.slice_width = self.data_width // self.slices
        self.lanes = lane_layout(config["DATA_W"], config["LANE_W"], self.slices)
        self.lanes_per_slice = len(self.lanes) // self.slices
        self.early_slot = bool(config.get("EARLY_SLOT", 0))
        self.register_cycles = config.get("MAINT_REGISTER", 0)
        self.slot_latency = 1 if self.early_slot else BANK_READ_LATENCY
        self.lane_widths = secded.lane_widths(self.slice_width, config["LANE_W"]) * self.slices
        self.code_width = self.lanes[-1].stop
        self.random = random.Random(seed)
        self.cycle_limit = cycle_limit
        self.cycle = 0
        self.in_reset = True
        self.reset_end = 0
        self.scrub_interval = 0
        self.backdoor = None
        self.backdoor_actions = []
        self.maint_queue = deque()
        self.held = deque()
        self.buffer_open = False
        self.accepted = {}
        self.granted = {}
        self.next_tag = 0
        self.injection = None
        self.inject_results = []
        self.held_injection = None
        self.inject_release = -1
        self.inject_busy_until = -1
        self.pending_flip = None
        self._clear_model()

        # Figures
        self.lookups = 0
        self.grants = 0
        self.free_cycles = 0
        self.scrub_events = []
        self.error_sources = Counter()
        self.merge_writes = []
        self.track_scrub = False
        self.scrub_repairs = 0
        self.seen = deque(maxlen=BANK_READ_LATENCY)

        # The slot is planned a cycle ahead, so the owner can reserve it
        self.planned = (None, False)
        self.extra_reserve = 0.0
        self.reserved = False
        self.reserved_cycles = 0
        self.previous = None

    def _clear_model(self):
        self.words = {}
        self.faults = {}
        self.staged = None
        self.merge = None
        self.expected_slot = {}
        self.expected_response = {}
        self.expected_error = {}
        self.completed = {}
        self.response_data = {}

    # Model

    def lane_status(self, faults):
        """ECC status of every lane for a set of flipped stored bits"""
        statuses = []
        for lane in self.lanes:
            count = len([bit for bit in faults if bit in lane])
            statuses.append(ECC_UNCORRECTABLE if count >= 2 else ECC_CORRECTED if count else ECC_CLEAN)
        return statuses

    def status(self, addr, faults=None):
        statuses = self.lane_status(self.faults.get(addr, set()) if faults is None else faults)
        return max(statuses)

    def slice_lanes(self, index):
        return range(index * self.lanes_per_slice, (index + 1) * self.lanes_per_slice)

    def slice_of(self, data, index):
        return (data >> (index * self.slice_width)) & ((1 << self.slice_width) - 1)

    def replace_slice(self, data, index, value):
        mask = ((1 << self.slice_width) - 1) << (index * self.slice_width)
        return (data & ~mask) | (value << (index * self.slice_width))

    def merged(self, addr, index, value):
        """Word, faults and kept-lane status after a slice merge of the stored word"""
        faults = self.faults.get(addr, set())
        kept = set()
        status = ECC_CLEAN
        for lane_index, lane in enumerate(self.lanes):
            if lane_index in self.slice_lanes(index):
                continue
            bits = {bit for bit in faults if bit in lane}
            if len(bits) >= 2:
                kept |= bits
                status = ECC_UNCORRECTABLE
            elif bits and status == ECC_CLEAN:
                status = ECC_CORRECTED
        return self.replace_slice(self.words.get(addr, 0), index, value), kept, status

    def needs_word(self, op):
        """A stage, or a slice write, takes the bank's code-word register"""
        return op == MAINT_STAGE or (op == MAINT_WRITE and self.slices > 1)

    def injection_busy(self):
        """The bank works on an injection from the cycle after it starts until it leaves its hold"""
        if self.cycle <= self.inject_busy_until:
            return True
        request = self.injection
        return (request is not None and request["owned"] and request["claim"] is not None
                and request["claim"] < self.cycle)

    def may_offer(self, head):
        """An engine offers a port without the buffer no word operation to another staged word"""
        op, addr = head[0], head[1]
        if self.register_cycles or not self.needs_word(op):
            return True
        if self.staged is not None:
            staged_addr = self.staged[0]
        elif self.merge is not None and self.merge["op"] == MAINT_STAGE:
            staged_addr = self.merge["addr"]
        else:
            return True
        return op == MAINT_STAGE and addr == staged_addr

    def can_commit(self):
        """A word is staged and no commit of it is planned yet"""
        return self.staged is not None and not self.planned[1]

    def expected_open(self):
        """Ready of a bank without the buffer, from the last cycle's reservation and state"""
        previous = self.previous
        if previous is None or not previous["init_done"] or previous["reserved"]:
            return False
        if self.merge is not None:
            return False
        return previous["staged"] or not (previous["inject_busy"] or previous["deferred"])

    def expected_ready(self, head, init_done, slot_used):
        if not init_done or slot_used or self.merge is not None:
            return False
        if head is None or not self.needs_word(head[0]):
            return True
        if self.staged is not None:
            return head[0] == MAINT_STAGE and head[1] == self.staged[0]

        # The register goes first to an injection or to a correction the scrubber deferred
        deferred = int(self.dut.u_bank.u_scrubber.waiting.value)
        return not self.injection_busy() and not deferred

    def _store(self, addr, data, faults=None):
        self.words[addr] = data
        if faults:
            self.faults[addr] = set(faults)
        else:
            self.faults.pop(addr, None)

    def _flip_model(self, addr, bits):
        self.faults[addr] = self.faults.get(addr, set()) ^ set(bits)

    def stored_word(self, addr):
        """Code word the model expects in the RAM: each lane encoded, then the faults applied"""
        data = self.words.get(addr, 0)
        code = 0
        data_base = 0
        for width, lane in zip(self.lane_widths, self.lanes):
            lane_data = (data >> data_base) & ((1 << width) - 1)
            code |= secded.encode(lane_data, width) << lane.start
            data_base += width
        for bit in self.faults.get(addr, ()):
            code ^= 1 << bit
        return code

    def data_base(self, lane):
        return sum(self.lane_widths[:lane])

    def _expect_error(self, cycle, source, addr, status):
        if status != ECC_CLEAN:
            self.expected_error[cycle] = (source, addr, status == ECC_UNCORRECTABLE)

    # Stimulus

    def request(self, op, addr, data=0, index=0):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 256
        self.maint_queue.append((op, addr, data, tag, index))
        return tag

    def flip(self, addr, bits):
        self.backdoor_actions.append((addr, list(bits)))

    def inject(self, addr, lane, count, table=TABLE_NODE1, allocator=False, expect_skip=False,
               hold=0):
        """Hold an injection request from the next cycle until hold cycles past its done"""
        assert self.injection is None, "test issued a second injection before the first was done"
        owned = (table == TABLE_NODE1 and not allocator and addr < self.depth
                 and lane < len(self.lanes))
        self.injection = {
            "addr": addr,
            "lane": lane,
            "count": count,
            "table": table,
            "allocator": allocator,
            "owned": owned,
            "expect_skip": expect_skip,
            "hold": hold,
            "start": None,
            "claim": None,
        }

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.backdoor = RamBackdoor(self.dut.u_bank.u_ram)
        self.log.info(
            "bank of %d words, %d data bits, %d SECDED lane(s), %d stored bits, %s",
            self.depth,
            self.data_width,
            len(self.lanes),
            self.code_width,
            self.backdoor.shape,
        )

        # Flop arrays hold exactly the code word, macro grids pad the last column
        if self.backdoor.shape.startswith("flop"):
            assert self.backdoor.width == self.code_width, "stored word width"
        else:
            assert self.backdoor.width >= self.code_width, "stored word width"
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        from_traffic = self.cycle > 0
        for index in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = 0

            # Leave the last cycle's inputs in place for the first reset cycle in traffic
            if index > 0 or not from_traffic:
                self._drive_idle()
            await ReadOnly()

            # Ready is a flop, cleared by the first reset edge
            if index > 0:
                assert int(dut.maint_req_ready.value) == 0, "maintenance ready in reset"
        self.in_reset = True
        self._clear_model()
        self.maint_queue.clear()
        self.held.clear()
        self.buffer_open = False
        self.injection = None
        self.held_injection = None
        self.inject_busy_until = -1
        self.pending_flip = None
        self.planned = (None, False)
        self.reserved = False
        self.previous = None

    def _drive_idle(self):
        dut = self.dut
        dut.slot_read.value = 0
        dut.slot_commit.value = 0
        dut.slot_reserve.value = 0
        dut.slot_addr.value = 0
        dut.maint_req_valid.value = 0
        dut.maint_req_op.value = 0
        dut.maint_req_addr.value = 0
        dut.maint_req_data.value = 0
        dut.maint_req_tag.value = 0
        dut.maint_req_slice.value = 0
        dut.inject_valid.value = 0
        dut.inject_flip_count.value = 0
        dut.inject_lane.value = 0
        dut.inject_table.value = 0
        dut.inject_allocator.value = 0
        dut.inject_addr.value = 0
        dut.scrub_interval.value = self.scrub_interval

    async def step(self, read=None, commit=False):
        """Plan the slot of the next cycle, reserving it now, and drive the one planned before"""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > self.cycle_limit:
            raise AssertionError(f"watchdog: test ran past {self.cycle_limit} cycles")
        (read, commit), self.planned = self.planned, (read, commit)
        reserve = self.planned[0] is not None or self.planned[1]
        if not reserve and self.extra_reserve and self.random.random() < self.extra_reserve:
            reserve = True
        self.reserved = reserve
        dut.slot_reserve.value = int(reserve)

        # Drive the slot, the head request and the scrub interval
        dut.rst_n.value = 1
        dut.slot_read.value = int(read is not None)
        dut.slot_commit.value = int(commit)
        dut.slot_addr.value = read if read is not None else self.random.randrange(self.depth)
        head = self.maint_queue[0] if self.maint_queue else None
        if head is not None and not self.may_offer(head):
            head = None
        dut.maint_req_valid.value = int(head is not None)
        dut.maint_req_op.value = MAINT_READ
        if head is not None:
            op, addr, data, tag, index = head
            dut.maint_req_op.value = op
            dut.maint_req_addr.value = addr
            dut.maint_req_data.value = data
            dut.maint_req_tag.value = tag
            dut.maint_req_slice.value = index

        # Drive a pending or held injection, with valid low for one cycle after the last one
        if self.held_injection is not None and self.cycle < self.inject_release:
            injection = self.held_injection
        elif self.cycle > self.inject_release:
            injection = self.injection
        else:
            injection = None
        dut.inject_valid.value = int(injection is not None)
        if injection is not None:
            if injection["start"] is None:
                injection["start"] = self.cycle
            dut.inject_flip_count.value = injection["count"]
            dut.inject_lane.value = injection["lane"]
            dut.inject_table.value = injection["table"]
            dut.inject_allocator.value = int(injection["allocator"])
            dut.inject_addr.value = injection["addr"]
        dut.scrub_interval.value = self.scrub_interval

        # Corrupt stored words
        for addr, bits in self.backdoor_actions:
            self.backdoor.flip(addr, bits)
            self.faults[addr] = self.faults.get(addr, set()) ^ set(bits)
        self.backdoor_actions = []

        await ReadOnly()
        self._check(read, commit, head)

    # Checks

    def _check(self, read, commit, head):
        dut = self.dut
        cycle = self.cycle
        init_done = int(dut.init_done.value)
        if self.in_reset:
            self.in_reset = False
            self.reset_end = cycle

        # Take the injected bits into the model once the RAM holds them
        if self.pending_flip is not None:
            self._flip_model(*self.pending_flip)
            self.pending_flip = None
        ready = int(dut.maint_req_ready.value)
        slot_used = read is not None or commit
        if self.merge is not None and self.merge["op"] == MAINT_STAGE and cycle >= self.merge["due"]:
            self.staged = self.merge["staged"]
            self.merge = None
        # A buffered bank grants its oldest request and is ready while it held at most one
        # request at the end of the last cycle
        if self.register_cycles:
            grant = bool(self.held) and self.expected_ready(self.held[0], init_done, slot_used)
            expected = self.buffer_open
            slot_busy = slot_used
        else:
            expected = self.expected_open()
            grant = head is not None and expected
            slot_busy = self.previous is not None and self.previous["reserved"]
        previous_commit = self.previous is not None and self.previous["commit"]
        assert ready == int(expected), (
            f"cycle {cycle}: req_ready {ready} with init_done {init_done} slot used {slot_used}, "
            f"staged {self.staged is not None}, merge {self.merge is not None}, "
            f"held {len(self.held)}, expected {expected}"
        )
        assert int(dut.maint_staged.value) == int(self.staged is not None), (
            f"cycle {cycle}: staged flag does not match"
        )
        assert int(dut.maint_commit_done.value) == int(previous_commit), (
            f"cycle {cycle}: commit_done does not follow the commit cycle"
        )
        self.previous = {
            "init_done": bool(init_done),
            "reserved": self.reserved,
            "staged": self.staged is not None,
            "inject_busy": self.injection_busy(),
            "deferred": bool(int(dut.u_bank.u_scrubber.waiting.value)),
            "commit": commit,
        }
        self._check_slot(cycle)
        self._check_response(cycle)
        self._check_error(cycle)
        self._check_inject(cycle)
        if self.track_scrub:
            self._follow_scrub()

        # Apply this cycle's accesses to the model
        if init_done and not slot_busy:
            self.free_cycles += 1
        if slot_busy and not slot_used:
            self.reserved_cycles += 1
        if read is not None:
            self.lookups += 1
            status = self.status(read)
            self.expected_slot[cycle + self.slot_latency] = (read, self.words.get(read, 0), status)
            self._expect_error(cycle + BANK_READ_LATENCY, SOURCE_LOOKUP, read, status)
        if commit:
            assert self.staged is not None, f"cycle {cycle}: test committed with nothing staged"
            self._store(*self.staged)
            self.staged = None
        if self.merge is not None and self.merge["op"] == MAINT_WRITE and not slot_busy:
            self._write_merge(cycle)
        if grant:
            request = self.held.popleft() if self.register_cycles else head
            self._grant(cycle, request)
        if head is not None and ready:
            self.maint_queue.popleft()
            self.accepted[head[3]] = cycle
            if self.register_cycles:
                self.held.append(head)
        self.buffer_open = bool(init_done) and len(self.held) <= 1

        # Remember what a scrub read in this cycle sees, for its event two cycles later
        self.seen.append((cycle, {addr: self.status(addr) for addr in self.faults}))

    def _grant(self, cycle, head):
        op, addr, data, tag, index = head
        self.grants += 1
        self.granted[tag] = cycle
        due = cycle + BANK_READ_LATENCY
        if op == MAINT_READ:
            status = self.status(addr)
            lanes = self.lane_status(self.faults.get(addr, set()))
            word = self.slice_of(self.words.get(addr, 0), index)
            self.expected_response[due] = (op, tag, word, (status, lanes, index))
            self._expect_error(due, SOURCE_MAINT, addr, status)
            return
        if self.slices == 1:
            self.expected_response[due] = (op, tag, None, None)
            if op == MAINT_WRITE:
                self._store(addr, data)
            else:
                self.staged = (addr, data, set())
            return

        # Replace the slice in the staged word, without a read
        if op == MAINT_STAGE and self.staged is not None:
            staged_addr, word, faults = self.staged
            assert staged_addr == addr, f"cycle {cycle}: stage to {addr} granted while {staged_addr} is staged"
            lanes = self.slice_lanes(index)
            faults = {bit for bit in faults if not any(bit in self.lanes[lane] for lane in lanes)}
            self.staged = (addr, self.replace_slice(word, index, data), faults)
            self.expected_response[due] = (op, tag, None, ECC_CLEAN)
            return

        # Read the word in the grant cycle and merge the slice in the next
        word, kept, status = self.merged(addr, index, data)
        self._expect_error(due, SOURCE_MAINT, addr, self.status(addr))
        self.merge = {"op": op, "tag": tag, "addr": addr, "grant": cycle, "status": status,
                      "staged": (addr, word, kept), "due": due}
        if op == MAINT_STAGE:
            self.expected_response[due] = (op, tag, None, status)

    def _write_merge(self, cycle):
        """The merged word goes to the RAM in the first free cycle two or more after the grant"""
        merge = self.merge
        if cycle < merge["grant"] + 2:
            return
        self._store(*merge["staged"])
        self.expected_response[cycle + BANK_READ_LATENCY] = (MAINT_WRITE, merge["tag"], None,
                                                             merge["status"])
        self.merge_writes.append(cycle - merge["grant"])
        self.merge = None

    def _check_slot(self, cycle):
        dut = self.dut
        single = int(dut.slot_single_error.value)
        double = int(dut.slot_double_error.value)
        expected = self.expected_slot.pop(cycle, None)
        if expected is None:
            assert not single and not double, f"cycle {cycle}: error flags without a lookup read"
            return
        addr, data, status = expected
        assert single == int(status == ECC_CORRECTED), (
            f"cycle {cycle}: lookup of {addr} single_error {single}, expected status {status}"
        )
        assert double == int(status == ECC_UNCORRECTABLE), (
            f"cycle {cycle}: lookup of {addr} double_error {double}, expected status {status}"
        )
        if status != ECC_UNCORRECTABLE:
            actual = int(dut.slot_data.value)
            assert actual == data, (
                f"cycle {cycle}: lookup of {addr} read {actual:#x}, model {data:#x}"
            )

    def _check_response(self, cycle):
        dut = self.dut
        valid = int(dut.maint_rsp_valid.value)
        expected = self.expected_response.pop(cycle, None)
        assert valid == int(expected is not None), (
            f"cycle {cycle}: response valid {valid}, expected {expected is not None}"
        )
        if expected is None:
            return
        op, tag, data, status = expected
        assert int(dut.maint_rsp_op.value) == op, f"cycle {cycle}: response op"
        assert int(dut.maint_rsp_tag.value) == tag, f"cycle {cycle}: response tag"
        ecc = int(dut.maint_rsp_ecc.value)
        if op == MAINT_READ:
            status, lanes, index = status
            self.response_data[tag] = int(dut.maint_rsp_data.value)
            assert ecc == status, f"cycle {cycle}: maintenance read ecc {ecc}, expected {status}"
            lane_ecc = int(dut.maint_rsp_lane_ecc.value)
            actual_lanes = [(lane_ecc >> (2 * lane)) & 3 for lane in range(len(lanes))]
            assert actual_lanes == lanes, (
                f"cycle {cycle}: lane status {actual_lanes}, expected {lanes}"
            )
            if all(lanes[lane] != ECC_UNCORRECTABLE for lane in self.slice_lanes(index)):
                actual = int(dut.maint_rsp_data.value)
                assert actual == data, (
                    f"cycle {cycle}: maintenance read {actual:#x}, model {data:#x}"
                )
        elif status is not None:
            assert ecc == status, f"cycle {cycle}: slice write or stage ecc {ecc}, expected {status}"
        self.completed[tag] = cycle

    def _check_error(self, cycle):
        dut = self.dut
        expected = self.expected_error.pop(cycle, None)
        if not int(dut.error_valid.value):
            assert expected is None, f"cycle {cycle}: missing error event {expected}"
            return
        event = (
            int(dut.error_source.value),
            int(dut.error_addr.value),
            bool(int(dut.error_double.value)),
        )
        self.error_sources[event[0]] += 1
        if event[0] != SOURCE_SCRUB:
            assert event == expected, f"cycle {cycle}: error event {event}, expected {expected}"
            return
        assert expected is None, f"cycle {cycle}: scrub event in a lookup or maintenance read cycle"
        source, addr, double = event
        read_cycle, statuses = self.seen[0]
        assert read_cycle == cycle - BANK_READ_LATENCY, f"cycle {cycle}: no model state of the read"
        status = statuses.get(addr, ECC_CLEAN)
        assert status != ECC_CLEAN, f"cycle {cycle}: scrub reported clean word {addr}"
        assert double == (status == ECC_UNCORRECTABLE), f"cycle {cycle}: scrub event type at {addr}"
        self.scrub_events.append((cycle, addr, double))

    def _check_inject(self, cycle):
        dut = self.dut
        done = int(dut.inject_done.value)
        skipped = int(dut.inject_skipped.value)
        write_back = int(dut.u_bank.inject_write.value)
        request = self.injection
        if request is None or request["start"] is None:
            assert not done and not skipped, f"cycle {cycle}: injection answer without a request"
            assert not write_back, f"cycle {cycle}: injection write-back without a request"
            return
        owned = int(dut.inject_owned.value)
        waited = cycle - request["start"]

        # The bank starts in the first cycle that it sees the request with init done
        if (request["owned"] and request["claim"] is None and int(dut.init_done.value)
                and waited >= INJECT_START_DELAY):
            request["claim"] = cycle

        # Invert the lowest data bits of the lane, the lowest bits of its code word, at the
        # write-back, which reaches the RAM before the registered done reaches the port. The RAM
        # shows the write in the next cycle, so the model takes it then.
        if write_back:
            assert request["owned"] and not request.get("written"), f"cycle {cycle}: stray write-back"
            request["written"] = True
            base = self.lanes[request["lane"]].start
            self.pending_flip = (request["addr"], range(base, base + request["count"]))
        if waited >= INJECT_ANSWER_DELAY:
            assert owned == int(request["owned"]), (
                f"cycle {cycle}: injection owned {owned}, model {request['owned']}"
            )
        if not done:
            assert request["owned"] or waited < INJECT_ANSWER_DELAY, (
                f"cycle {cycle}: unowned injection not answered after {INJECT_ANSWER_DELAY} cycles"
            )
            limit = INJECT_WAIT_LIMIT + self.depth
            assert waited < limit, f"watchdog: injection not done in {limit} cycles"
            return
        if not request["owned"]:
            assert skipped and waited == INJECT_ANSWER_DELAY, (
                f"cycle {cycle}: unowned injection skipped {skipped} after {waited} cycles"
            )
        else:
            assert skipped == int(request["expect_skip"]), (
                f"cycle {cycle}: injection at {request['addr']} skipped {skipped}, "
                f"expected {int(request['expect_skip'])}"
            )

            assert request.get("written", False) != bool(skipped), (
                f"cycle {cycle}: injection done with skipped {skipped} after write-back "
                f"{request.get('written', False)}"
            )
        self.inject_results.append((cycle, waited, bool(skipped)))
        self.inject_release = cycle + request["hold"] + 1
        self.held_injection = request if request["hold"] else None
        if request["owned"]:
            self.inject_busy_until = cycle + request["hold"] + INJECT_HOLD_CYCLES
        self.injection = None

    def scrubbed(self, faults):
        """Faults left after a write-back that corrects every lane with one flipped bit"""
        left = set()
        for lane in self.lanes:
            bits = {bit for bit in faults if bit in lane}
            if len(bits) >= 2:
                left |= bits
        return left

    def _follow_scrub(self):
        """Take a scrub write-back into the model once the RAM shows it"""
        for addr in list(self.faults):
            left = self.scrubbed(self.faults[addr])
            if left == self.faults[addr]:
                continue
            raw = self.backdoor.peek(addr, self.code_width)
            if raw == self.stored_word(addr):
                continue
            self._store(addr, self.words.get(addr, 0), left)
            assert raw == self.stored_word(addr), (
                f"cycle {self.cycle}: word {addr} changed to {raw:#x} outside the model"
            )
            self.scrub_repairs += 1

    # Sequences

    async def wait_init(self):
        """Step idle until init_done and return the cycles it was low"""
        low = 0
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                return low
            low += 1

    def near_sweep(self, offset):
        """Address a few words ahead of the scrubber, to keep scrub tests short"""
        return (int(self.dut.u_bank.u_scrubber.sweep_addr.value) + offset) % self.depth

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        """Step idle until every request has been answered"""
        while (self.maint_queue or self.held or self.merge or self.expected_response
               or self.expected_slot or self.planned != (None, False)):
            await self.step()

    async def wait_granted(self):
        """Step until every queued request has been granted"""
        while self.maint_queue or self.held:
            await self.step()

    async def write(self, addr, data):
        self.request(MAINT_WRITE, addr, data)
        await self.drain()

    async def lookup(self, addr):
        await self.step(read=addr)
        await self.drain()

    async def maint_read(self, addr):
        self.request(MAINT_READ, addr)
        await self.drain()

    async def wait_scrub(self, addr, limit):
        """Step idle until the scrubber reports an error at addr"""
        seen = len(self.scrub_events)
        for _ in range(limit):
            await self.step()
            for cycle, event_addr, double in self.scrub_events[seen:]:
                if event_addr == addr:
                    return cycle, double
            seen = len(self.scrub_events)
        raise AssertionError(f"no scrub event at {addr} within {limit} cycles")

    async def finish_injection(self):
        """Step idle until the injection is done and return (cycle, cycles waited, skipped)"""
        while self.injection is not None:
            await self.step()
        return self.inject_results[-1]

    def check_stored(self, addr):
        raw = self.backdoor.peek(addr, self.code_width)
        expected = self.stored_word(addr)
        differ = raw ^ expected
        lanes = sorted({index for index, lane in enumerate(self.lanes) for bit in lane
                        if differ >> bit & 1})
        assert raw == expected, (
            f"word {addr} holds {raw:#x}, model {expected:#x} (differ in {differ:#x}, lanes {lanes})"
        )

    def random_data(self):
        return self.random.getrandbits(self.data_width)

    def random_slice(self):
        return self.random.getrandbits(self.slice_width)

    async def write_slice(self, addr, index, value):
        self.request(MAINT_WRITE, addr, value, index)
        await self.drain()

    async def read_slice(self, addr, index):
        tag = self.request(MAINT_READ, addr, 0, index)
        await self.drain()
        return self.response_data[tag]

    def lane_of(self, bit):
        return next(lane for lane in self.lanes if bit in lane)


async def start_bench(dut, seed, cycle_limit):
    bench = BankBench(dut, seed, cycle_limit)
    await bench.start()
    return bench


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_init(dut):
    """Init sweep: no grant before init_done, DEPTH cycles, every word zero and clean"""
    bench = await start_bench(dut, seed=11, cycle_limit=40000)

    # Hold a request from the first cycle after reset
    for round_index in range(2):
        tag = bench.request(MAINT_READ, bench.depth - 1)
        cycles = await bench.wait_init()
        assert cycles == bench.depth, f"init took {cycles} cycles, expected {bench.depth}"
        await bench.drain()
        accepted = bench.accepted[tag] - bench.reset_end
        granted = bench.granted[tag] - bench.reset_end
        # Ready is a flop that follows init_done by one cycle
        assert accepted == bench.depth + 1, (
            f"first request accepted in cycle {accepted} after reset"
        )
        assert granted == accepted + bench.register_cycles, (
            f"first request granted in cycle {granted} after reset"
        )
        bench.log.info("init round %d: %d cycles, first request accepted in cycle %d and granted "
                       "in cycle %d", round_index, cycles, accepted, granted)

        # Read every word back through both ports
        for addr in range(bench.depth):
            await bench.step(read=addr)
        for addr in range(bench.depth):
            bench.request(MAINT_READ, addr)
        await bench.drain()
        bench.log.info("init round %d: %d words read back zero and clean", round_index, bench.depth)

        # Dirty every word, then reset in mid-traffic
        if round_index == 0:
            for addr in range(bench.depth):
                bench.request(MAINT_WRITE, addr, bench.random_data())
            await bench.idle(bench.depth // 2)
            bench.flip(3, [0, 1])
            for _ in range(3):
                await bench.step(read=bench.random.randrange(bench.depth))
            bench.request(MAINT_STAGE, 0, bench.random_data())
            await bench.step()
            await bench.reset()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_arbitration(dut):
    """Random lookups on 83% of cycles against random maintenance traffic and commits"""
    bench = await start_bench(dut, seed=23, cycle_limit=60000)
    await bench.wait_init()
    bench.scrub_interval = 5
    bench.extra_reserve = 0.1
    cycles = 6000
    stage_pending = False
    start_grants = bench.grants
    start_free = bench.free_cycles
    for index in range(cycles):
        # Offer maintenance traffic on a random half of cycles
        if not bench.maint_queue and bench.random.random() < 0.5:
            op = bench.random.choice([MAINT_READ, MAINT_READ, MAINT_WRITE, MAINT_STAGE])
            if op == MAINT_STAGE and (stage_pending or bench.staged is not None):
                op = MAINT_WRITE
            addr = bench.random.randrange(bench.depth)
            bench.request(op, addr, bench.random_data() if op != MAINT_READ else 0)
            stage_pending = stage_pending or op == MAINT_STAGE

        # Fill the slot, with the odd commit
        read = None
        commit = False
        if bench.random.random() < 0.83:
            if bench.can_commit() and bench.random.random() < 0.05:
                commit = True
                stage_pending = False
            else:
                read = bench.random.randrange(bench.depth)
        await bench.step(read=read, commit=commit)
        if index % 2000 == 1999:
            bench.log.info("arbitration: %d cycles, %d lookups, %d grants", index + 1,
                           bench.lookups, bench.grants - start_grants)
    await bench.drain()
    grants = bench.grants - start_grants
    free = bench.free_cycles - start_free
    bench.log.info("arbitration: %d maintenance grants in %d free cycles (%.1f%%)", grants, free,
                   100.0 * grants / free)
    assert grants > cycles // 10, "maintenance port starved"
    bench.log.info("arbitration: %d reserved cycles without a lookup granted nothing",
                   bench.reserved_cycles)

    # Reset in mid-traffic and check the sweep again, without spare reservations that would
    # slow the sweep
    bench.extra_reserve = 0.0
    for _ in range(20):
        bench.request(MAINT_WRITE, bench.random.randrange(bench.depth), bench.random_data())
        await bench.step(read=bench.random.randrange(bench.depth))
    await bench.reset(cycles=1)
    cycles = await bench.wait_init()
    assert cycles == bench.depth, f"init after reset took {cycles} cycles"
    for addr in range(bench.depth):
        await bench.step(read=addr)
    await bench.drain()
    bench.log.info("arbitration: reset in traffic, %d words zero after the sweep", bench.depth)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_timing(dut):
    """Commit between lookup reads of the same word"""
    bench = await start_bench(dut, seed=37, cycle_limit=20000)
    await bench.wait_init()
    trials = 24
    for trial in range(trials):
        addr = bench.random.randrange(bench.depth)
        old = bench.random_data()
        new = bench.random_data()
        await bench.write(addr, old)
        bench.request(MAINT_STAGE, addr, new)
        await bench.wait_granted()
        variant = trial % 3

        # Plan the commit in the cycle after the stage grant, or between two reads
        if variant == 1:
            await bench.step(commit=True)
        else:
            await bench.step(read=addr)
            await bench.step(commit=True)

        # Read at once, or stage again first and read behind it
        if variant == 2:
            bench.request(MAINT_STAGE, addr, old)
            bench.request(MAINT_READ, addr)
            await bench.step()
            assert bench.words[addr] == new
            await bench.step(read=addr)
            await bench.drain()
            await bench.step(read=addr)
            await bench.step(commit=True)
            await bench.step(read=addr)
        else:
            await bench.step(read=addr)
            assert bench.words[addr] == new
            await bench.step(read=addr)
        await bench.drain()
    bench.log.info("commit timing: %d commits, each read saw the old word before it and the new "
                   "word after it", trials)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_ecc_every_bit(dut):
    """Single- and double-bit errors at every stored bit, seen by lookups and maintenance reads"""
    bench = await start_bench(dut, seed=41, cycle_limit=200000)
    await bench.wait_init()
    for bit in range(bench.code_width):
        addr = bench.random.randrange(bench.depth)
        await bench.write(addr, bench.random_data())

        # Single error
        bench.flip(addr, [bit])
        await bench.lookup(addr)
        await bench.maint_read(addr)

        # Double error with a random partner in the same lane
        lane = bench.lane_of(bit)
        partner = bench.random.choice([other for other in lane if other != bit])
        bench.flip(addr, [partner])
        await bench.lookup(addr)
        await bench.maint_read(addr)
        if bit % 32 == 31:
            bench.log.info("ecc: bits 0 to %d of %d done", bit, bench.code_width)

    # One single error in every lane at once
    if len(bench.lanes) > 1:
        addr = bench.random.randrange(bench.depth)
        await bench.write(addr, bench.random_data())
        bench.flip(addr, [bench.random.choice(lane) for lane in bench.lanes])
        await bench.lookup(addr)
        bench.flip(addr, [bench.random.choice([bit for bit in bench.lanes[0] if bit not in
                                               bench.faults[addr]])])
        await bench.lookup(addr)
        await bench.maint_read(addr)
        bench.log.info("ecc: errors in %d lanes at once", len(bench.lanes))
    bench.log.info("ecc: %d stored bits checked", bench.code_width)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_scrub(dut):
    """Scrubber corrects in place, leaves doubles, yields to writes after its read, keeps its copy"""
    bench = await start_bench(dut, seed=53, cycle_limit=400000)
    await bench.wait_init()
    bench.scrub_interval = 1
    limit = 4 * bench.depth + 100

    # Correct in place, with unrelated traffic and writes elsewhere
    for trial in range(4):
        addr = bench.near_sweep(8 + trial)
        await bench.write(addr, bench.random_data())
        clean = bench.backdoor.peek(addr, bench.code_width)
        bit = bench.random.randrange(bench.code_width)
        bench.flip(addr, [bit])
        cycle, double = await bench.wait_scrub(addr, limit)
        assert not double
        if trial % 2:
            other = (addr + 1) % bench.depth
            bench.request(MAINT_WRITE, other, bench.random_data())
        await bench.idle(4)
        await bench.drain()
        raw = bench.backdoor.peek(addr, bench.code_width)
        assert raw == clean, f"scrubber left {raw:#x} at {addr}, expected {clean:#x}"
        bench.faults.pop(addr)
        await bench.lookup(addr)
        bench.log.info("scrub: bit %d at %d corrected in place (event in cycle %d)", bit, addr,
                       cycle)

    # Leave a double-bit error alone
    addr = bench.near_sweep(8)
    await bench.write(addr, bench.random_data())
    lane = bench.lanes[-1]
    bits = bench.random.sample(list(lane), 2)
    bench.flip(addr, bits)
    await bench.step()
    corrupt = bench.backdoor.peek(addr, bench.code_width)
    first, double = await bench.wait_scrub(addr, limit)
    assert double
    second, double = await bench.wait_scrub(addr, limit)
    assert double
    assert bench.backdoor.peek(addr, bench.code_width) == corrupt, "scrubber wrote a double error"
    bench.log.info("scrub: double error at %d reported in cycles %d and %d, left alone", addr,
                   first, second)
    await bench.write(addr, 0)

    # Yield to a maintenance write or a commit between the scrub read and the write-back
    for trial in range(6):
        addr = bench.near_sweep(6)
        await bench.write(addr, bench.random_data())
        fresh = bench.random_data()
        use_commit = trial % 2 == 1
        if use_commit:
            bench.request(MAINT_STAGE, addr, fresh)
            await bench.drain()
        bench.flip(addr, [bench.random.randrange(bench.code_width)])
        busy = 0.5 if trial < 2 else 0.9
        seen = len(bench.scrub_events)
        while True:
            other = (addr + 1 + bench.random.randrange(bench.depth - 1)) % bench.depth
            read = other if bench.random.random() < busy else None
            await bench.step(read=read)
            if any(event[1] == addr for event in bench.scrub_events[seen:]):
                break
            seen = len(bench.scrub_events)
        if use_commit:
            await bench.step(commit=True)
        else:
            bench.request(MAINT_WRITE, addr, fresh)
        await bench.idle(6)
        await bench.drain()
        await bench.lookup(addr)
        await bench.maint_read(addr)
        kind = "commit" if use_commit else "maintenance write"
        bench.log.info("scrub: %s at %d after the scrub read kept its word", kind, addr)

    # Write back the correction even when a maintenance read comes between the scrub read and it
    addr = bench.near_sweep(8)
    other = (addr + 1) % bench.depth
    await bench.write(addr, bench.random_data())
    clean = bench.backdoor.peek(addr, bench.code_width)
    bench.flip(addr, [bench.random.randrange(bench.code_width)])
    cycle, double = await bench.wait_scrub(addr, limit)
    assert not double
    bench.request(MAINT_READ, other)
    await bench.step()
    await bench.step(read=other)
    await bench.drain()
    await bench.idle(4)
    raw = bench.backdoor.peek(addr, bench.code_width)
    assert raw == clean, f"scrubber left {raw:#x} at {addr} after a maintenance read, expected {clean:#x}"
    bench.faults.pop(addr)
    await bench.lookup(addr)
    bench.log.info("scrub: write-back at %d kept across a maintenance read (event in cycle %d)", addr,
                   cycle)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_scrub_rate(dut):
    """Scrub reads come exactly scrub_interval cycles apart on an idle port and wrap"""
    bench = await start_bench(dut, seed=67, cycle_limit=100000)
    await bench.wait_init()

    # Put a single-bit error in every word
    for addr in range(bench.depth):
        bench.flip(addr, [bench.random.randrange(bench.code_width)])
    await bench.step()
    interval = 12
    bench.scrub_interval = interval
    target = bench.depth + 4
    repaired = 0
    reinjected = False
    while len(bench.scrub_events) < target:
        await bench.step()

        # Words are written back before the next scrub read
        while repaired < len(bench.scrub_events) - 1:
            bench.faults.pop(bench.scrub_events[repaired][1])
            repaired += 1

        # Break the first words again before the sweep wraps
        if not reinjected and bench.scrub_events and bench.scrub_events[-1][1] == bench.depth // 2:
            for addr in range(4):
                bench.flip(addr, [bench.random.randrange(bench.code_width)])
            reinjected = True
    bench.scrub_interval = 0
    await bench.idle(4)
    bench.faults.pop(bench.scrub_events[-1][1])

    gaps = {b[0] - a[0] for a, b in zip(bench.scrub_events, bench.scrub_events[1:])}
    assert gaps == {interval}, f"scrub gaps {sorted(gaps)}, expected {interval}"
    addrs = [event[1] for event in bench.scrub_events]
    assert addrs[0] == 0, f"first scrub read at {addrs[0]}"
    for first, second in zip(addrs, addrs[1:]):
        assert second == (first + 1) % bench.depth, f"scrub went from {first} to {second}"
    bench.log.info("scrub rate: %d words, one every %d cycles, wrapped at %d", len(addrs),
                   interval, bench.depth)

    # Corrected words read back clean
    for addr in range(bench.depth):
        await bench.step(read=addr)
    await bench.drain()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_inject(dut):
    """Single- and double-bit injections seen by lookups, maintenance reads and error events"""
    bench = await start_bench(dut, seed=71, cycle_limit=60000)

    # Request an injection from the first cycle after reset, served once init is done
    addr = bench.depth - 1
    bench.inject(addr, len(bench.lanes) - 1, 1)
    await bench.wait_init()
    cycle, waited, _ = await bench.finish_injection()
    assert cycle - bench.reset_end > bench.depth, f"injection done in cycle {cycle} during init"
    bench.check_stored(addr)
    await bench.lookup(addr)
    bench.log.info("inject: request held from reset done %d cycles later, after init", waited)

    # Every lane, one and two bits, at random and edge addresses
    trials = 0
    for lane in range(len(bench.lanes)):
        for count in (1, 2):
            for addr in (0, bench.depth - 1, bench.random.randrange(bench.depth)):
                data = bench.random_data()
                await bench.write(addr, data)
                bench.inject(addr, lane, count)
                _, waited, _ = await bench.finish_injection()
                bench.check_stored(addr)
                await bench.lookup(addr)
                tag = bench.request(MAINT_READ, addr)
                await bench.drain()

                # An uncorrectable lane reads back as stored, with its data bits 0 and 1 inverted
                if count == 2:
                    expected = data ^ (3 << bench.data_base(lane))
                    actual = bench.response_data[tag]
                    assert actual == expected, (
                        f"read {actual:#x} after a double injection, expected {expected:#x}"
                    )
                trials += 1
        bench.log.info("inject: lane %d, one and two bits at 3 addresses, last done in %d cycles",
                       lane, waited)

    # Two injections in one word: two lanes stay correctable, one lane twice is clean again
    addr = bench.random.randrange(bench.depth)
    await bench.write(addr, bench.random_data())
    for lane in (0, len(bench.lanes) - 1, len(bench.lanes) - 1):
        bench.inject(addr, lane, 1)
        await bench.finish_injection()
        bench.check_stored(addr)
        await bench.lookup(addr)
    bench.log.info("inject: repeated injections in one word match the model")

    # Requests no bank owns complete at once as skipped and change nothing
    unowned = [
        (TABLE_HOST_WAY0, False, 0, 0, "another table"),
        (TABLE_NODE1, True, 0, 0, "an allocator"),
        (TABLE_NODE1, False, bench.depth, 0, "an address past the depth"),
        (TABLE_NODE1, False, 0, len(bench.lanes), "a lane past the last"),
    ]
    for table, allocator, addr, lane, what in unowned:
        bench.inject(addr, lane, 2, table=table, allocator=allocator)
        for _ in range(INJECT_ANSWER_DELAY + 1):
            await bench.step()
        assert bench.injection is None, f"injection into {what} still pending"
        await bench.idle(6)
        bench.check_stored(addr % bench.depth)
        bench.log.info("inject: %s skipped after %d cycles", what, INJECT_ANSWER_DELAY)

    lookups = bench.error_sources[SOURCE_LOOKUP]
    maint = bench.error_sources[SOURCE_MAINT]
    bench.log.info("inject: %d injections, %d lookup and %d maintenance error events", trials + 4,
                   lookups, maint)
    assert lookups >= trials and maint >= trials, "error sideband missed injected errors"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_inject_race(dut):
    """A write between the injection's read and write-back skips it, a staged word holds it off

    A bank that opens its port from the reserved slot takes no request while the injection is in
    progress, so there a write after the read waits and the injection lands first.
    """
    bench = await start_bench(dut, seed=79, cycle_limit=40000)
    await bench.wait_init()
    variants = [
        ("maintenance write after the read", True),
        ("maintenance write while the write-back waits", True),
        ("commit while the injection waits for the staged word", False),
        ("write to another word after the read", False),
        ("write before the read", False),
        ("stage of the word after the read", False),
        ("stage of another word after the read", False),
    ]
    for trial in range(2 * len(variants)):
        variant = trial % len(variants)
        what, skip = variants[variant]
        addr = bench.random.randrange(bench.depth)
        other = (addr + 1 + bench.random.randrange(bench.depth - 1)) % bench.depth
        lane = bench.random.randrange(len(bench.lanes))
        count = bench.random.choice((1, 2))
        fresh = bench.random_data()
        await bench.write(addr, bench.random_data())
        if variant == 2:
            bench.request(MAINT_STAGE, addr, fresh)
            await bench.drain()
        bench.inject(addr, lane, count, expect_skip=skip and bool(bench.register_cycles))

        # Hold the read off behind lookups, so the write goes first
        if variant == 4:
            bench.request(MAINT_WRITE, addr, fresh)
            for _ in range(3):
                await bench.step(read=other)

        # Hold the injection off while its word is staged, then commit
        if variant == 2:
            for _ in range(8):
                await bench.step()
                assert not int(dut.u_bank.inject_read.value), "injection read a staged word"
            await bench.step(commit=True)

        # Find the injection's read, then write behind it
        while variant not in (2, 4) and not int(dut.u_bank.inject_read.value):
            await bench.step()
        if variant == 0:
            bench.request(MAINT_WRITE, addr, fresh)
        elif variant == 1:
            # Queue the write so that the buffer grants it in the first free cycle after the lookups
            for _ in range(3):
                await bench.step(read=other)
            bench.request(MAINT_WRITE, addr, fresh)
        elif variant == 3:
            bench.request(MAINT_WRITE, other, fresh)
        elif variant >= 5:
            tag = bench.request(MAINT_STAGE, addr if variant == 5 else other, fresh)
        done, waited, skipped = await bench.finish_injection()
        await bench.drain()

        # Take the stage only after the injection, then commit it
        if variant >= 5:
            granted = bench.completed[tag] - BANK_READ_LATENCY
            assert granted > done, f"stage granted in cycle {granted}, injection done in {done}"
            await bench.step(commit=True)
            await bench.idle(2)
        bench.check_stored(addr)
        await bench.lookup(addr)
        await bench.maint_read(addr)
        outcome = "skipped" if skipped else "applied"
        bench.log.info("inject race: %s, %s after %d cycles", what, outcome, waited)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_inject_hold(dut):
    """A request held past done lands once, and writes during the hold meet the stored word"""
    bench = await start_bench(dut, seed=83, cycle_limit=60000)
    await bench.wait_init()
    hold = 20

    # Hold each request well past done and see the word inverted once
    for count in (1, 2):
        for addr in (0, bench.depth - 1, bench.random.randrange(bench.depth)):
            await bench.write(addr, bench.random_data())
            bench.inject(addr, bench.random.randrange(len(bench.lanes)), count, hold=hold)
            await bench.finish_injection()
            await bench.idle(hold + INJECT_HOLD_CYCLES + 2)
            bench.check_stored(addr)
            await bench.lookup(addr)
    bench.log.info("inject hold: six requests held %d cycles past done, each word inverted once",
                   hold)

    # Write the word in each cycle of the hold, which replaces the injected word
    hold = 6
    for offset in range(hold + INJECT_HOLD_CYCLES + 1):
        addr = bench.random.randrange(bench.depth)
        await bench.write(addr, bench.random_data())
        bench.inject(addr, bench.random.randrange(len(bench.lanes)), 1 + offset % 2, hold=hold)
        done, _, skipped = await bench.finish_injection()
        assert not skipped
        await bench.idle(offset)
        tag = bench.request(MAINT_WRITE, addr, bench.random_data())
        await bench.drain()
        await bench.idle(hold + INJECT_HOLD_CYCLES)
        assert addr not in bench.faults, f"write {offset} cycles after done left the injection"
        bench.check_stored(addr)
        await bench.lookup(addr)
        bench.log.info("inject hold: write %d cycles after done granted in cycle %d, word clean",
                       offset, bench.granted[tag] - done)

    # Stage the word during the hold, which waits until the bank sees the request fall
    for offset in (0, hold // 2, hold + 1):
        addr = bench.random.randrange(bench.depth)
        await bench.write(addr, bench.random_data())
        bench.inject(addr, 0, 1, hold=hold)
        done, _, _ = await bench.finish_injection()
        await bench.idle(offset)
        tag = bench.request(MAINT_STAGE, addr, bench.random_data())
        await bench.drain()
        granted = bench.granted[tag]
        assert granted > done + hold, (
            f"stage granted in cycle {granted}, request held through cycle {done + hold}"
        )
        await bench.step(commit=True)
        await bench.idle(2)
        bench.check_stored(addr)
        await bench.lookup(addr)
        bench.log.info("inject hold: stage offered %d cycles after done granted %d cycles after it",
                       offset, granted - done)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_inject_scrub(dut):
    """Scrubbing finds injected errors, and a pending scrub write-back never undoes an injection"""
    bench = await start_bench(dut, seed=89, cycle_limit=200000)
    await bench.wait_init()
    bench.scrub_interval = 1
    limit = 4 * bench.depth + 100

    # A single-bit injection is reported and corrected in place
    addr = bench.near_sweep(8)
    await bench.write(addr, bench.random_data())
    bench.inject(addr, bench.random.randrange(len(bench.lanes)), 1)
    await bench.finish_injection()
    cycle, double = await bench.wait_scrub(addr, limit)
    assert not double
    await bench.idle(4)
    bench.faults.pop(addr)
    bench.check_stored(addr)
    await bench.lookup(addr)
    bench.log.info("inject scrub: single at %d reported in cycle %d and corrected", addr, cycle)

    # A double-bit injection is reported on every pass and left alone
    addr = bench.near_sweep(8)
    await bench.write(addr, bench.random_data())
    bench.inject(addr, bench.random.randrange(len(bench.lanes)), 2)
    await bench.finish_injection()
    first, double = await bench.wait_scrub(addr, limit)
    assert double
    second, double = await bench.wait_scrub(addr, limit)
    assert double
    bench.check_stored(addr)
    bench.log.info("inject scrub: double at %d reported in cycles %d and %d, left alone", addr,
                   first, second)
    await bench.write(addr, 0)

    # Inject while the scrubber holds a corrected copy of the word
    for trial in range(4):
        addr = bench.near_sweep(8)
        await bench.write(addr, bench.random_data())
        lane = bench.random.randrange(len(bench.lanes))
        bit = bench.random.choice(list(bench.lanes[lane])[2:])
        bench.flip(addr, [bit])
        other = (addr + 1) % bench.depth

        # Find the scrub read of the word, then hold the write-back off behind lookups
        for _ in range(limit):
            await bench.step()
            scrubber = dut.u_bank.u_scrubber
            if int(scrubber.scrub_read.value) and int(scrubber.sweep_addr.value) == addr:
                break
        seen = len(bench.scrub_events)
        await bench.step()
        await bench.step(read=other)
        assert any(event[1] == addr for event in bench.scrub_events[seen:]), (
            f"no scrub event at {addr} two cycles after its read"
        )
        bench.inject(addr, lane, 1)
        for _ in range(4):
            await bench.step(read=other)
        await bench.finish_injection()
        await bench.idle(6)
        bench.check_stored(addr)
        await bench.lookup(addr)
        bench.log.info("inject scrub: write-back at %d dropped, kept bit %d and the injection",
                       addr, bit)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_inject_traffic(dut):
    """Injections under lookups on 83% of cycles and maintenance traffic never take a lookup slot"""
    bench = await start_bench(dut, seed=97, cycle_limit=60000)
    await bench.wait_init()
    cycles = 8000
    stage_pending = False
    for index in range(cycles):
        busy = {bench.injection["addr"]} if bench.injection is not None else set()

        # Offer maintenance traffic away from the word being injected
        if not bench.maint_queue and bench.random.random() < 0.3:
            op = bench.random.choice([MAINT_READ, MAINT_WRITE, MAINT_STAGE])
            if op == MAINT_STAGE and (stage_pending or bench.staged is not None):
                op = MAINT_WRITE
            addr = bench.random.randrange(bench.depth)
            if op == MAINT_READ or addr not in busy:
                bench.request(op, addr, bench.random_data() if op != MAINT_READ else 0)
                stage_pending = stage_pending or op == MAINT_STAGE

        # Start an injection at a word no queued write or staged word touches
        if bench.injection is None and bench.random.random() < 0.05:
            waiting = [*bench.maint_queue, *bench.held]
            taken = {addr for op, addr, _, _, _ in waiting if op != MAINT_READ}
            if bench.staged is not None:
                taken.add(bench.staged[0])
            addr = bench.random.randrange(bench.depth)
            if addr not in taken:
                bench.inject(addr, bench.random.randrange(len(bench.lanes)),
                             bench.random.choice((1, 2)))

        # Fill the slot, with the odd commit
        read = None
        commit = False
        if bench.random.random() < 0.83:
            if bench.can_commit() and bench.random.random() < 0.05:
                commit = True
                stage_pending = False
            else:
                read = bench.random.randrange(bench.depth)
        await bench.step(read=read, commit=commit)
        if index % 2000 == 1999:
            bench.log.info("inject traffic: %d cycles, %d lookups, %d injections", index + 1,
                           bench.lookups, len(bench.inject_results))

    # Commit a word staged ahead of the last injection, which waits for that commit
    while bench.injection is not None:
        await bench.step(commit=bench.can_commit())
    await bench.drain()

    # Every word still matches the model
    for addr in range(bench.depth):
        await bench.step(read=addr)
    await bench.drain()
    waits = [waited for _, waited, _ in bench.inject_results]
    assert not any(skipped for _, _, skipped in bench.inject_results), "injection skipped"
    assert len(waits) > 100, f"only {len(waits)} injections done"
    bench.log.info("inject traffic: %d injections, %.1f cycles on average, %d at most", len(waits),
                   sum(waits) / len(waits), max(waits))

    # Reset with an injection in flight, then inject from the first cycle after init
    addr = bench.random.randrange(bench.depth)
    bench.inject(addr, 0, 2)
    await bench.step(read=(addr + 1) % bench.depth)
    await bench.step()
    await bench.reset(cycles=1)
    await bench.wait_init()
    bench.check_stored(addr)
    bench.inject(addr, 0, 1)
    await bench.finish_injection()
    bench.check_stored(addr)
    await bench.lookup(addr)
    bench.log.info("inject traffic: reset dropped the injection in flight, the next one landed")


@pytest.mark.parametrize("config", [name for name in CONFIGS if name != "slices"])
def test_table_bank(config, monkeypatch):
    monkeypatch.setenv("APL_BANK_CONFIG", config)
    apl_sim.run(
        "apl_table_bank_harness",
        "test_table_bank",
        sources=["dv/tests/unit/bank/apl_table_bank_harness.sv"],
        parameters=CONFIGS[config],
        seed=101,
        name=f"bank_{config}",
    )
