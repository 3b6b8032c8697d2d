"""Route engine bench: bank, allocator and sequencer models, and the checks of the table image"""

import os
import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import trie_image as trie

CLOCK_NS = 2.778
BUILD = os.environ.get("APL_BUILD", "small")

# Long prefixes: anchor ways and stash, and extension banks 2 to 16 after the walk's tables
EXT_DEPTHS = {"small": 64, "min": 32, "max": 64, "scale16": 256, "default": 4096}
ANCHOR_BUCKET_COUNTS = {"small": 16, "min": 16, "max": 16, "scale16": 128, "default": 2048}
EXT_DEPTH = int(os.environ.get("APL_EXT_DEPTH", EXT_DEPTHS[BUILD]))
EXTENSION = EXT_DEPTH != 0
ANCHOR_BUCKETS = ANCHOR_BUCKET_COUNTS[BUILD]
TABLE_ANCHOR_WAYS = (44, 45)
TABLE_ANCHOR_STASH = 46
ANCHOR_TABLES = TABLE_ANCHOR_WAYS + (TABLE_ANCHOR_STASH,)
TABLE_EXT2 = 47
EXT_FIRST, EXT_LAST = 2, 16
EXT_TABLES = tuple(range(TABLE_EXT2, TABLE_EXT2 + EXT_LAST - EXT_FIRST + 1)) if EXTENSION else ()
ANCHOR_SLOTS = 4
ANCHOR_STASH_ENTRIES = 8
ANCHOR_MOVE_LIMIT = 8

BANKS = (max(EXT_TABLES) if EXTENSION else trie.TABLE_RESULT) + 1
ROUTE_TABLES = tuple(range(trie.TABLE_RESULT + 1)) + EXT_TABLES
RESULT_ALLOCATOR = trie.STAGES
EXT_ALLOCATOR = RESULT_ALLOCATOR + 1
ALLOCATORS = EXT_ALLOCATOR + len(EXT_TABLES)
# The deferred-free queue names the extension allocators 17 to 31
EXT_ALLOCATOR_ID = 17
TABLE_NONE = 63
TABLE_ADDR_WIDTH = 20
BLOCK_ADDR_WIDTH = 20
TAG_WIDTH = 8
SIZE_CLASS_WIDTH = 3
BANK_READ_LATENCY = 2
MAINT_IN_FLIGHT = BANK_READ_LATENCY + 1
LAST_READ_CYCLE = 36
NODE_TOP_CLASS = 4
ANCHOR_MAINT_LANES = 24
RESULT_TOP_CLASS = 5

# Banks built with the maintenance input register: the result stage's result table
REGISTERED_BANKS = 1 << trie.TABLE_RESULT

MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
GRANT_OK, GRANT_PENDING, GRANT_FULL = 0, 1, 2

OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE = 0x10, 0x11, 0x12
OP_AUDIT_READ, OP_AUDIT_WRITE, OP_AUDIT_REPAIR = 0x40, 0x41, 0x42
OP_NAMES = {OP_ROUTE_INSERT: "insert", OP_ROUTE_REPLACE: "replace", OP_ROUTE_DELETE: "delete"}
AUDIT_NAMES = {OP_AUDIT_READ: "audit read", OP_AUDIT_WRITE: "audit write", OP_AUDIT_REPAIR: "audit repair"}

STATUS_OK = 0
STATUS_EXISTS = 1
STATUS_NOT_FOUND = 2
STATUS_UNSUPPORTED_LENGTH = 3
STATUS_TABLE_FULL = 4
STATUS_ECC_ERROR = 6
STATUS_BAD_COMMAND = 7
STATUS_NOT_REPAIRED = 8
STATUS_NAMES = {
    8: "NOT_REPAIRED",
    0: "OK",
    1: "EXISTS",
    2: "NOT_FOUND",
    3: "UNSUPPORTED_LENGTH",
    4: "TABLE_FULL",
    6: "ECC_ERROR",
    7: "BAD_COMMAND",
}

NEXT_HOP_DEPTH = {"small": 256, "scale16": 4096, "default": 65536}
ECMP_GROUPS = {"small": 16, "scale16": 256, "default": 4096}


def mask(width):
    return (1 << width) - 1


def field_of(vector, index, width):
    return (vector >> (index * width)) & mask(width)


def size_class(count):
    """Allocator class of an array of count entries"""
    return max(0, (count - 1).bit_length())


def popcount(value):
    return bin(value).count("1")


def read_cycle(table):
    """Pipeline cycle in which a commit token reaches the bank"""
    if table in EXT_TABLES:
        return 3 + 2 * (table - TABLE_EXT2)
    if table == TABLE_ANCHOR_STASH:
        return 2
    if table < trie.TABLE_NODE1 or table in TABLE_ANCHOR_WAYS:
        return 0
    if table == trie.TABLE_RESULT:
        return 33 if EXTENSION else 30
    return 2 * (table - trie.TABLE_NODE1 + 1)


def bank_of_allocator(allocator):
    if allocator >= EXT_ALLOCATOR:
        return TABLE_EXT2 + allocator - EXT_ALLOCATOR
    return trie.TABLE_RESULT if allocator == RESULT_ALLOCATOR else trie.TABLE_NODE1 + allocator


def allocator_of_bank(table):
    if table == trie.TABLE_RESULT:
        return RESULT_ALLOCATOR
    if trie.TABLE_NODE1 <= table < trie.TABLE_NODE1 + trie.STAGES:
        return table - trie.TABLE_NODE1
    if table in EXT_TABLES:
        return EXT_ALLOCATOR + table - TABLE_EXT2
    return None


def local_allocator(identifier):
    """Bench allocator index of an allocator id in a free word"""
    return identifier - EXT_ALLOCATOR_ID + EXT_ALLOCATOR if identifier >= EXT_ALLOCATOR_ID else identifier


def host_prefix(family, prefix, length):
    """Clear the bits beyond the length"""
    width = trie.ADDRESS_BITS[family]
    return (prefix >> (width - length)) << (width - length) if length else 0


def descriptor(opcode, vrf, family, length, prefix, index=0, kind=0, seq=0):
    word = opcode
    word |= seq << 16
    word |= vrf << (8 * 16)
    word |= family << (8 * 18)
    word |= length << (8 * 19)
    word |= index << (8 * 20)
    word |= kind << (8 * 22)
    word |= prefix << (8 * 32)
    return word


def audit_descriptor(opcode, table, address, data=0, lane=0):
    word = opcode
    word |= table << (8 * 16)
    word |= lane << (8 * 17)
    word |= address << (8 * 20)
    word |= data << (8 * 32)
    return word


class BankError(AssertionError):
    """A maintenance access broke a rule of the engine"""


class Buddy:
    """Buddy allocator with a reserve of one top-class block and ownership of every block"""

    def __init__(self, depth, top):
        self.top = top
        self.depth = depth
        self.free = [set() for _ in range(top + 1)]
        for base in range(0, depth, 1 << top):
            self.free[top].add(base)
        self.owned = {}

    def counts(self):
        return tuple(len(blocks) for blocks in self.free)

    def reset_counts(self):
        return tuple([0] * self.top + [self.depth >> self.top])

    def allocate(self, wanted, reserve):
        for level in range(wanted, self.top + 1):
            if not self.free[level]:
                continue
            if level == self.top and len(self.free[level]) == 1 and not reserve:
                return None
            base = min(self.free[level])
            self.free[level].remove(base)
            while level > wanted:
                level -= 1
                self.free[level].add(base + (1 << level))
            self.owned[base] = wanted
            return base
        return None

    def release(self, base, level):
        if self.owned.get(base) != level:
            raise BankError(f"free of block {base:#x} class {level}, owned {self.owned.get(base)}")
        del self.owned[base]
        while level < self.top and (base ^ (1 << level)) in self.free[level]:
            self.free[level].remove(base ^ (1 << level))
            base &= ~(1 << level)
            level += 1
        self.free[level].add(base)

    def top_free(self):
        return len(self.free[self.top])

    def trim(self, base, level):
        """Give back the upper half of an owned block, which keeps its lower half"""
        lower = base - (1 << level)
        if base & ((1 << level) - 1) or self.owned.get(lower) != level + 1:
            raise BankError(f"trim of {base:#x} class {level}, owned {self.owned.get(lower)}")
        self.owned[lower] = level
        self.owned[base] = level
        self.release(base, level)


def anchor_home(way, vrf, upper, buckets=ANCHOR_BUCKETS):
    """Anchor bucket of a /64 in one way: the host table's CRCs over {vrf, address bits 127:64}"""
    data = ((vrf & mask(10)) << 64 | upper).to_bytes(10, "big")
    return (crc32c(data) if way else crc32(data)) & (buckets - 1)


def _crc(data, polynomial):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ polynomial) if crc & 0x80000000 else crc << 1
            crc &= 0xFFFFFFFF
    return crc


def crc32(data):
    return _crc(data, 0x04C11DB7)


def crc32c(data):
    return _crc(data, 0x1EDC6F41)


class AnchorLayout:
    """Anchor entry fields, most significant first: valid, form, vrf, upper 64 bits, payload"""

    LENGTH_BITS = 7
    LOW_BITS = 63
    ROUTE_BITS = 17

    def __init__(self, node_bits):
        self.inline_bits = self.LENGTH_BITS + self.LOW_BITS + self.ROUTE_BITS
        self.payload_bits = max(self.inline_bits, node_bits)
        self.entry_bits = 1 + 1 + 10 + 64 + self.payload_bits
        self.bucket_bits = ANCHOR_SLOTS * self.entry_bits

    def entry(self, vrf, upper, payload, trie_form):
        word = payload
        word |= upper << self.payload_bits
        word |= vrf << (self.payload_bits + 64)
        word |= int(trie_form) << (self.payload_bits + 74)
        return word | 1 << (self.payload_bits + 75)

    def inline(self, vrf, upper, length, low_address, route):
        """Inline entry of one long prefix; low_address holds address bits 63:0"""
        payload = length << (self.LOW_BITS + self.ROUTE_BITS)
        payload |= (low_address >> 1) << self.ROUTE_BITS
        return self.entry(vrf, upper, payload | route, False)

    def fields(self, word):
        payload = word & mask(self.payload_bits)
        upper = (word >> self.payload_bits) & mask(64)
        vrf = (word >> (self.payload_bits + 64)) & mask(10)
        trie_form = (word >> (self.payload_bits + 74)) & 1
        valid = (word >> (self.payload_bits + 75)) & 1
        return valid, trie_form, vrf, upper, payload

    def split_inline(self, payload):
        """(length, address bits 63:0, route)"""
        route = payload & mask(self.ROUTE_BITS)
        low = (payload >> self.ROUTE_BITS) & mask(self.LOW_BITS)
        return payload >> (self.LOW_BITS + self.ROUTE_BITS), low << 1, route

    def slot(self, bucket_word, slot):
        return bucket_word >> (slot * self.entry_bits) & mask(self.entry_bits)


@dataclass
class Command:
    opcode: int
    vrf: int
    family: int
    length: int
    prefix: int
    route: int = 0
    seq: int = 0
    expected: object = None
    start: int = 0
    accepted: int = 0
    requested: int = 0
    completed: int = 0
    done: int = 0
    status: int = None
    completion: int = None
    commit_table: int = None
    unlinks: int = 0
    stages: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    grants: dict = field(default_factory=dict)
    returned: list = field(default_factory=list)
    frees: list = field(default_factory=list)
    full: bool = False
    pending: int = 0
    reserve_used: bool = False
    restore: bool = False
    last_done: bool = False
    entered: int = 0
    trims: list = field(default_factory=list)
    anchor_writes: list = field(default_factory=list)
    raw: int = None

    def describe(self):
        if self.raw is not None:
            name = AUDIT_NAMES.get(self.opcode, hex(self.opcode))
            return f"{name} table {self.vrf} address {self.prefix:#x}"
        name = OP_NAMES.get(self.opcode, f"opcode {self.opcode:#x}")
        width = trie.ADDRESS_BITS.get(self.family, 128)
        digits = (width + 3) // 4
        return f"{name} vrf {self.vrf} family {self.family} {self.prefix:0{digits}x}/{self.length}"


class RouteBench:
    """Banks, allocators and commit sequencer around the engine, one call of step per cycle"""

    def __init__(self, dut, build, seed):
        self.dut = dut
        self.log = dut._log
        self.build = build
        self.geometry = trie.BUILDS[build]
        self.rng = random.Random(seed)
        self.cycle = 0
        self.limit = 0
        self.free_rate = 0.17
        self.busy_rate = 0.004
        self.busy_length = (20, 200)
        self.alloc_ready_rate = 0.8
        self.turn_delay = (0, 8)
        self.long_turn_rate = 0.05
        self.drain = (40, 400)
        self.stats = Counter()
        self.latencies = []
        self.occupancy = []
        self.reset_models()

    # Models

    def reset_models(self):
        geometry = self.geometry
        self.memory = [dict() for _ in range(BANKS)]
        self.uncorrectable = set()
        self.corrected = set()
        self.staged = [None] * BANKS
        self.held = [None] * BANKS
        self.in_flight = [0] * BANKS
        self.responses = deque()
        self.busy_until = [0] * BANKS
        self.forced_busy = {}
        self.commits = deque()
        self.buddies = [Buddy(geometry.node_depth[stage], NODE_TOP_CLASS) for stage in range(trie.STAGES)]
        self.buddies.append(Buddy(geometry.result_depth, RESULT_TOP_CLASS))
        self.buddies += [Buddy(EXT_DEPTH, NODE_TOP_CLASS) for _ in EXT_TABLES]
        self.grants = [deque() for _ in range(ALLOCATORS)]
        self.anchor = AnchorLayout(self.width(trie.TABLE_NODE1))
        self.anchor_words = [[0] * ANCHOR_BUCKETS, [0] * ANCHOR_BUCKETS, [0] * ANCHOR_STASH_ENTRIES]
        self.anchor_lost = {}
        self.anchor_staged = [None] * len(ANCHOR_TABLES)
        self.anchor_responses = [deque() for _ in ANCHOR_TABLES]
        self.anchor_watch = False
        self.deferred = []
        self.filed = []
        self.turn_at = None
        self.command = None
        self.offered = None
        self.routes = {}
        self.seq = 0
        self.last_drive = {}

    def width(self, table):
        if table in EXT_TABLES:
            return self.geometry.width(trie.TABLE_NODE1)
        return self.geometry.width(table)

    def depth(self, table):
        return EXT_DEPTH if table in EXT_TABLES else self.geometry.depth(table)

    def read_word(self, table, address):
        return self.memory[table].get(address, 0)

    def pending(self, allocator):
        return sum(1 for entry in self.deferred if entry[1] == allocator)

    # Driving

    def drive(self, name, value):
        """Write a harness input only when it changes"""
        if self.last_drive.get(name) != value:
            getattr(self.dut, name).value = value
            self.last_drive[name] = value

    def drive_idle(self):
        self.last_drive = {}
        for name in (
            "command_valid",
            "command_descriptor",
            "command_seq",
            "commit_free_ready",
            "commit_req_ready",
            "maint_req_ready",
            "maint_rsp_valid",
            "maint_rsp_op",
            "maint_rsp_tag",
            "maint_rsp_data",
            "maint_rsp_ecc",
            "maint_staged",
            "maint_commit_done",
            "alloc_ready",
            "grant_valid",
            "grant_status",
            "grant_addr",
            "grant_reserve",
            "free_ready",
            "frees_pending",
            "anchor_req_ready",
            "anchor_rsp_valid",
            "anchor_rsp_op",
            "anchor_rsp_tag",
            "anchor_rsp_data",
            "anchor_rsp_ecc",
            "anchor_rsp_lane_ecc",
            "anchor_staged",
            "anchor_commit_done",
        ):
            self.drive(name, 0)

    async def start(self):
        self.dut.rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=4):
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.reset_models()
        self.dut.rst_n.value = 1

    # One cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.limit and self.cycle > self.limit:
            raise AssertionError(f"watchdog: cycle {self.cycle} passed the limit {self.limit}")
        dut = self.dut
        rng = self.rng

        # Sample what the engine drives (registered, so stable for the coming edge)
        command_ready = int(dut.command_ready.value)
        req_valid = int(dut.maint_req_valid.value)
        alloc_valid = int(dut.alloc_valid.value)
        free_valid = int(dut.free_valid.value)
        commit_free_valid = int(dut.commit_free_valid.value)
        commit_req_valid = int(dut.commit_req_valid.value)
        commit_req_last = int(dut.commit_req_last.value)

        anchor_valid = int(dut.anchor_req_valid.value)

        # Commit tokens reaching their bank
        commit_done = 0
        anchor_done = 0
        while self.commits and self.commits[0][0] <= self.cycle:
            _, table, command = self.commits.popleft()
            if table in ANCHOR_TABLES:
                anchor_done |= 1 << ANCHOR_TABLES.index(table)
                self.apply_anchor_commit(ANCHOR_TABLES.index(table), command)
            else:
                commit_done |= 1 << table
                self.apply_commit(table, command)

        # Lookup slots: a bank is free on about free_rate of cycles, apart from busy stretches
        ready = 0
        for table in ROUTE_TABLES:
            if self.busy_until[table] <= self.cycle and rng.random() < self.busy_rate:
                self.busy_until[table] = self.cycle + rng.randint(*self.busy_length)
            if self.forced_busy.get(table, 0) > self.cycle or self.busy_until[table] > self.cycle:
                continue
            if rng.random() < self.free_rate:
                ready |= 1 << table
        ready &= ~commit_done
        self.stats["bank cycles"] += len(ROUTE_TABLES)
        self.stats["free bank cycles"] += popcount(ready)

        # Grant the requests held in input registers, which then take a request whenever empty
        free = ready
        ready &= ~REGISTERED_BANKS
        for table in range(BANKS):
            if REGISTERED_BANKS >> table & 1:
                if self.held[table] is not None and free >> table & 1:
                    self.maint_access(table, *self.held[table])
                    self.held[table] = None
                if self.held[table] is None:
                    ready |= 1 << table

        # Grant or hold the requests on the port
        accept = req_valid & ready
        if accept:
            ops = int(dut.maint_req_op.value)
            addrs = int(dut.maint_req_addr.value)
            datas = int(dut.maint_req_data.value)
            tags = int(dut.maint_req_tag.value)
            node_width = self.width(trie.node_table(1))
            for table in ROUTE_TABLES:
                if accept >> table & 1:
                    self.in_flight[table] += 1
                    request = (
                        field_of(ops, table, 2),
                        field_of(addrs, table, TABLE_ADDR_WIDTH),
                        field_of(datas, table, node_width),
                        field_of(tags, table, TAG_WIDTH),
                    )
                    if REGISTERED_BANKS >> table & 1:
                        self.held[table] = request
                    else:
                        self.maint_access(table, *request)

        # Responses due in this cycle
        rsp_valid = rsp_op = rsp_tag = rsp_data = rsp_ecc = 0
        node_width = self.width(trie.node_table(1))
        while self.responses and self.responses[0][0] <= self.cycle:
            _, table, op, tag, data, ecc = self.responses.popleft()
            self.in_flight[table] -= 1
            rsp_valid |= 1 << table
            rsp_op |= op << (2 * table)
            rsp_tag |= tag << (TAG_WIDTH * table)
            rsp_data |= data << (node_width * table)
            rsp_ecc |= ecc << (2 * table)

        # Bound the requests each port has accepted and not yet seen answered
        for table in ROUTE_TABLES:
            if self.in_flight[table] > MAINT_IN_FLIGHT:
                raise BankError(f"table {table}: more than {MAINT_IN_FLIGHT} requests accepted and not answered")

        staged = 0
        for table in range(BANKS):
            if self.staged[table] is not None:
                staged |= 1 << table

        # Anchor ways and stash, free on the same share of cycles as the banks
        anchor_ready = 0
        for port in range(len(ANCHOR_TABLES)):
            if rng.random() < self.free_rate and not anchor_done >> port & 1:
                anchor_ready |= 1 << port
        # Show the staging registers as they stand before this cycle's grants, like a bank does
        anchor_staged = sum((entry is not None) << port for port, entry in enumerate(self.anchor_staged))
        if anchor_valid & anchor_ready:
            self.anchor_grants(anchor_valid & anchor_ready)
        anchor_rsp = [0] * 6
        for port, queue in enumerate(self.anchor_responses):
            if queue and queue[0][0] <= self.cycle:
                _, op, tag, data, ecc, lanes = queue.popleft()
                bits = self.anchor.bucket_bits
                anchor_rsp[0] |= 1 << port
                anchor_rsp[1] |= op << (2 * port)
                anchor_rsp[2] |= tag << (TAG_WIDTH * port)
                anchor_rsp[3] |= data << (bits * port)
                anchor_rsp[4] |= ecc << (2 * port)
                for lane, status in enumerate(lanes):
                    anchor_rsp[5] |= status << (2 * (ANCHOR_MAINT_LANES * port + lane))

        # Allocators
        alloc_ready = 0
        for allocator in range(ALLOCATORS):
            if rng.random() < self.alloc_ready_rate:
                alloc_ready |= 1 << allocator
        if alloc_valid & alloc_ready:
            sizes = int(dut.alloc_size.value)
            reserves = int(dut.alloc_reserve.value)
            for allocator in range(ALLOCATORS):
                if (alloc_valid & alloc_ready) >> allocator & 1:
                    level = field_of(sizes, allocator, SIZE_CLASS_WIDTH)
                    self.allocate(allocator, level, reserves >> allocator & 1)

        grant_valid = grant_status = grant_addr = grant_reserve = 0
        for allocator in range(ALLOCATORS):
            queue = self.grants[allocator]
            if queue and queue[0][0] <= self.cycle:
                _, status, address, reserve = queue.popleft()
                grant_valid |= 1 << allocator
                grant_status |= status << (2 * allocator)
                grant_addr |= address << (BLOCK_ADDR_WIDTH * allocator)
                grant_reserve |= reserve << allocator

        free_ready = 0
        for allocator in range(ALLOCATORS):
            if rng.random() < 0.7:
                free_ready |= 1 << allocator
        if free_valid & free_ready:
            addrs = int(dut.free_addr.value)
            sizes = int(dut.free_size.value)
            for allocator in range(ALLOCATORS):
                if (free_valid & free_ready) >> allocator & 1:
                    self.return_block(
                        allocator,
                        field_of(addrs, allocator, BLOCK_ADDR_WIDTH),
                        field_of(sizes, allocator, SIZE_CLASS_WIDTH),
                    )

        # Deferred frees drain back to their allocators
        if self.deferred:
            kept = []
            for entry in self.deferred:
                if entry[0] <= self.cycle:
                    _, allocator, address, level = entry
                    self.buddies[allocator].release(address, level)
                    self.stats["deferred frees released"] += 1
                else:
                    kept.append(entry)
            self.deferred = kept

        # Commit sequencer: frees first, then the request at its turn
        commit_free_ready = int(rng.random() < 0.6)
        if commit_free_valid and commit_free_ready:
            self.file_free(int(dut.commit_free.value))
        commit_req_ready = 0
        if commit_req_valid:
            if self.turn_at is None:
                delay = rng.randint(*self.turn_delay)
                if rng.random() < self.long_turn_rate:
                    delay += rng.randint(20, 150)
                self.turn_at = self.cycle + delay
            if self.cycle >= self.turn_at:
                commit_req_ready = 1
                self.turn_at = None
                self.check_acknowledged(req_valid)
                self.commit_request(
                    int(dut.commit_req_table.value),
                    int(dut.commit_req_unlinks.value),
                    commit_req_last,
                    int(dut.commit_req_completion.value),
                )

        # Commands
        command_valid = 0
        if self.offered is not None:
            command_valid = 1
            if command_ready:
                self.accept(self.offered)
                self.offered = None

        # Drive the next edge
        self.drive("anchor_req_ready", anchor_ready)
        self.drive("anchor_rsp_valid", anchor_rsp[0])
        if anchor_rsp[0]:
            self.drive("anchor_rsp_op", anchor_rsp[1])
            self.drive("anchor_rsp_tag", anchor_rsp[2])
            self.drive("anchor_rsp_data", anchor_rsp[3])
            self.drive("anchor_rsp_ecc", anchor_rsp[4])
            self.drive("anchor_rsp_lane_ecc", anchor_rsp[5])
        self.drive("anchor_staged", anchor_staged)
        self.drive("anchor_commit_done", anchor_done)
        self.drive("maint_req_ready", ready)
        self.drive("maint_rsp_valid", rsp_valid)
        if rsp_valid:
            self.drive("maint_rsp_op", rsp_op)
            self.drive("maint_rsp_tag", rsp_tag)
            self.drive("maint_rsp_data", rsp_data)
            self.drive("maint_rsp_ecc", rsp_ecc)
        self.drive("maint_staged", staged)
        self.drive("maint_commit_done", commit_done)
        self.drive("alloc_ready", alloc_ready)
        self.drive("grant_valid", grant_valid)
        if grant_valid:
            self.drive("grant_status", grant_status)
            self.drive("grant_addr", grant_addr)
            self.drive("grant_reserve", grant_reserve)
        self.drive("free_ready", free_ready)
        self.drive("frees_pending", sum(1 << allocator for allocator in {entry[1] for entry in self.deferred}))
        self.drive("commit_free_ready", commit_free_ready)
        self.drive("commit_req_ready", commit_req_ready)
        self.drive("command_valid", command_valid)

    # Bank model

    def maint_access(self, table, op, address, data, tag):
        command = self.command
        width = self.width(table)
        if address >= self.depth(table):
            raise BankError(f"table {table}: address {address:#x} beyond depth")
        if data >> width and op != MAINT_READ:
            raise BankError(f"table {table}: data {data:#x} wider than {width} bits")
        due = self.cycle + BANK_READ_LATENCY
        if op == MAINT_READ:
            ecc = ECC_CLEAN
            if (table, address) in self.corrected:
                ecc = ECC_CORRECTED
            if (table, address) in self.uncorrectable:
                ecc = ECC_UNCORRECTABLE
            self.responses.append((due, table, op, tag, self.read_word(table, address), ecc))
            self.stats["reads"] += 1
            return
        if command is None:
            raise BankError(f"table {table}: write with no command")
        if op == MAINT_WRITE:
            if command.restore:
                self.check_rewrite(command, table, address)
            else:
                self.check_write(command, table, address)
            self.memory[table][address] = data
            self.uncorrectable.discard((table, address))
            self.corrected.discard((table, address))
            command.writes.append((table, address, self.cycle))
            self.stats["writes"] += 1
        elif op == MAINT_STAGE:
            if self.staged[table] is not None:
                raise BankError(f"table {table}: stage while a word is staged")
            self.staged[table] = (address, data)
            command.stages.append((table, address, data, self.cycle))
            self.stats["stages"] += 1
        else:
            raise BankError(f"table {table}: maintenance op {op}")
        self.responses.append((due, table, op, tag, 0, ECC_CLEAN))

    def check_write(self, command, table, address):
        """A plain write lands only in a block granted to this command"""
        allocator = allocator_of_bank(table)
        if allocator is None:
            raise BankError(f"{command.describe()}: plain write to table {table}")
        if allocator not in command.grants:
            raise BankError(f"{command.describe()}: write to table {table} with no block granted")
        base, level = command.grants[allocator]
        if not base <= address < base + (1 << level):
            raise BankError(
                f"{command.describe()}: write to table {table} at {address:#x} outside block "
                f"{base:#x} class {level}"
            )

    def check_rewrite(self, command, table, address):
        """A restore writes into an allocated block only after the lookups that saw it have left"""
        allocator = allocator_of_bank(table)
        if allocator is None:
            raise BankError(f"{command.describe()}: plain write to table {table}")
        if not command.done or self.cycle <= command.entered + LAST_READ_CYCLE:
            raise BankError(
                f"{command.describe()}: rewrite at cycle {self.cycle}, first token entered at "
                f"{command.entered}"
            )
        owned = self.buddies[allocator].owned
        if not any(base <= address < base + (1 << level) for base, level in owned.items()):
            raise BankError(f"{command.describe()}: rewrite of table {table} at {address:#x} outside any block")

    def check_acknowledged(self, req_valid):
        """At a commit request no write or stage may wait for its bank or its acknowledgement"""
        waiting = [entry for entry in self.responses if entry[2] != MAINT_READ]
        if req_valid:
            ops = int(self.dut.maint_req_op.value)
            waiting += [
                table
                for table in ROUTE_TABLES
                if req_valid >> table & 1 and field_of(ops, table, 2) != MAINT_READ
            ]
        if waiting and int(self.dut.commit_req_table.value) != TABLE_NONE:
            raise BankError(f"commit requested with writes not acknowledged: {waiting}")

    # Anchor model

    def anchor_word(self, port, address):
        return self.anchor_words[port][address]

    def anchor_lanes(self, port, address):
        lanes = [ECC_CLEAN] * ANCHOR_MAINT_LANES
        for lane in self.anchor_lost.get((port, address), ()):
            lanes[lane] = ECC_UNCORRECTABLE
        return lanes

    def anchor_grants(self, grant):
        dut = self.dut
        ops = int(dut.anchor_req_op.value)
        addrs = int(dut.anchor_req_addr.value)
        datas = int(dut.anchor_req_data.value)
        tags = int(dut.anchor_req_tag.value)
        bits = self.anchor.bucket_bits
        for port in range(len(ANCHOR_TABLES)):
            if not grant >> port & 1:
                continue
            op = field_of(ops, port, 2)
            address = field_of(addrs, port, TABLE_ADDR_WIDTH)
            data = field_of(datas, port, bits)
            tag = field_of(tags, port, TAG_WIDTH)
            depth = ANCHOR_STASH_ENTRIES if port == 2 else ANCHOR_BUCKETS
            if address >= depth:
                raise BankError(f"anchor port {port}: address {address:#x} beyond depth")
            lanes = self.anchor_lanes(port, address)
            ecc = ECC_UNCORRECTABLE if ECC_UNCORRECTABLE in lanes else ECC_CLEAN
            answer = self.anchor_word(port, address) if op == MAINT_READ else 0
            if op == MAINT_WRITE:
                if port == 2:
                    raise BankError("plain write to the anchor stash")
                if self.command is None:
                    raise BankError(f"anchor way {port}: write with no command")
                self.write_anchor(port, address, data)
                self.command.anchor_writes.append((port, address, self.cycle))
                self.stats["anchor writes"] += 1
            elif op == MAINT_STAGE:
                if self.anchor_staged[port] is not None:
                    raise BankError(f"anchor port {port}: second word staged")
                self.anchor_staged[port] = (address, data)
                if self.command is not None:
                    self.command.stages.append((ANCHOR_TABLES[port], address, data, self.cycle))
                self.stats["anchor stages"] += 1
            elif op == MAINT_READ:
                self.stats["anchor reads"] += 1
            self.anchor_responses[port].append((self.cycle + BANK_READ_LATENCY, op, tag, answer, ecc, lanes))

    def write_anchor(self, port, address, data):
        self.anchor_words[port][address] = data
        self.anchor_lost.pop((port, address), None)
        if self.anchor_watch:
            self.anchor_watch(self)

    def apply_anchor_commit(self, port, command):
        if self.anchor_staged[port] is None:
            raise BankError(f"anchor table {ANCHOR_TABLES[port]}: commit token with nothing staged")
        address, data = self.anchor_staged[port]
        self.anchor_staged[port] = None
        self.write_anchor(port, address, data)
        self.finish_commit(command)

    def anchor_find(self, vrf, upper):
        """(port, address, slot) and entry word of the anchor of a /64, or None"""
        layout = self.anchor
        for way in range(2):
            bucket = anchor_home(way, vrf, upper)
            for slot in range(ANCHOR_SLOTS):
                word = layout.slot(self.anchor_words[way][bucket], slot)
                valid, _, entry_vrf, entry_upper, _ = layout.fields(word)
                if valid and entry_vrf == vrf and entry_upper == upper:
                    return (way, bucket, slot), word
        for index, word in enumerate(self.anchor_words[2]):
            valid, _, entry_vrf, entry_upper, _ = layout.fields(word)
            if valid and entry_vrf == vrf and entry_upper == upper:
                return (2, index, 0), word
        return None

    def apply_commit(self, table, command):
        if self.staged[table] is None:
            raise BankError(f"table {table}: commit token with nothing staged")
        address, data = self.staged[table]
        self.memory[table][address] = data
        self.uncorrectable.discard((table, address))
        self.corrected.discard((table, address))
        self.staged[table] = None
        self.finish_commit(command)

    def finish_commit(self, command):
        if command.restore and not command.done:
            command.done = self.cycle
            self.stats["first commits of a restore"] += 1
            return
        command.done = self.cycle
        command.last_done = True
        self.stats["commits"] += 1

    # Allocator model

    def allocate(self, allocator, level, reserve):
        command = self.command
        if command is None:
            raise BankError(f"allocator {allocator}: request with no command")
        if allocator in command.grants:
            raise BankError(f"{command.describe()}: second block from allocator {allocator}")
        if reserve and command.opcode != OP_ROUTE_DELETE:
            raise BankError(f"{command.describe()}: reserve asked for by an insert")
        buddy = self.buddies[allocator]
        base = buddy.allocate(level, bool(reserve))
        latency = self.rng.randint(1, 4)
        queue = self.grants[allocator]
        due = max(self.cycle + latency, queue[-1][0] + 1 if queue else 0)
        if base is not None:
            used_reserve = int(buddy.top_free() == 0)
            command.grants[allocator] = (base, level)
            command.reserve_used |= bool(used_reserve)
            queue.append((due, GRANT_OK, base, used_reserve))
            self.stats["grants"] += 1
        elif self.pending(allocator):
            command.pending += 1
            queue.append((due, GRANT_PENDING, 0, 0))
            self.stats["grants pending"] += 1
        else:
            command.full = True
            queue.append((due, GRANT_FULL, 0, 0))
            self.stats["grants full"] += 1

    def return_block(self, allocator, address, level):
        command = self.command
        if command is not None and command.restore:
            if not command.done or self.cycle <= command.entered + LAST_READ_CYCLE:
                raise BankError(f"{command.describe()}: old block trimmed before the lookups left")
            self.buddies[allocator].trim(address, level)
            command.trims.append((allocator, address, level))
            self.stats["old block pieces given back"] += 1
            return
        if command is None or command.grants.get(allocator) != (address, level):
            raise BankError(f"allocator {allocator}: return of {address:#x} class {level} not granted")
        self.buddies[allocator].release(address, level)
        command.returned.append(allocator)
        del command.grants[allocator]

    # Sequencer model

    def file_free(self, word):
        level = word & mask(SIZE_CLASS_WIDTH)
        address = (word >> SIZE_CLASS_WIDTH) & mask(BLOCK_ADDR_WIDTH)
        allocator = local_allocator(word >> (SIZE_CLASS_WIDTH + BLOCK_ADDR_WIDTH))
        if self.command is None or allocator >= ALLOCATORS:
            raise BankError(f"free of allocator {allocator} outside a command")
        self.command.frees.append((allocator, address, level))

    def commit_request(self, table, unlinks, last, completion):
        command = self.command
        if command is None:
            raise BankError("commit request with no command")
        if command.requested and not command.restore:
            raise BankError(f"{command.describe()}: second commit request")
        if command.restore and (last == 0 or not command.done):
            raise BankError(f"{command.describe()}: third commit, or second before the first is written")
        if not last:
            if not (command.reserve_used and command.opcode == OP_ROUTE_DELETE and unlinks):
                raise BankError(f"{command.describe()}: first of two commits outside a restore")
            if command.frees:
                raise BankError(f"{command.describe()}: first commit of a restore filed frees")
            command.restore = True
        command.requested = self.cycle
        command.commit_table = table
        command.unlinks = unlinks
        command.completion = completion
        command.status = (completion >> 24) & 0xF
        if table == TABLE_NONE:
            if command.frees or unlinks:
                raise BankError(f"{command.describe()}: frees filed with a commit that writes nothing")
            command.completed = self.cycle
            command.done = self.cycle
            return

        # The token enters in the next gap between lookups, then travels to the bank
        if table in ANCHOR_TABLES:
            staged = self.anchor_staged[ANCHOR_TABLES.index(table)]
        else:
            staged = self.staged[table]
        if staged is None:
            raise BankError(f"{command.describe()}: commit request for table {table} with nothing staged")
        if bool(unlinks) != bool(command.frees) and last:
            raise BankError(f"{command.describe()}: req_unlinks {unlinks} with {len(command.frees)} frees")
        gap = 1
        while self.rng.random() > self.free_rate:
            gap += 1
        command.completed = self.cycle + gap
        if not last:
            command.entered = self.cycle + gap
        self.commits.append((self.cycle + gap + read_cycle(table), table, command))
        drain = self.cycle + gap + self.rng.randint(*self.drain)
        for allocator, address, level in command.frees:
            self.deferred.append((drain, allocator, address, level))

    # Commands

    def accept(self, command):
        command.accepted = self.cycle
        self.command = command

    def offer(self, command):
        """Present a command to the engine from the next cycle on"""
        self.seq = (self.seq + 1) & 0xFFFF
        command.seq = self.seq
        command.start = self.cycle
        if command.raw is not None:
            word = command.raw
        else:
            word = descriptor(
                command.opcode,
                command.vrf,
                command.family,
                command.length,
                command.prefix,
                command.route & 0xFFFF,
                command.route >> 16,
                seq=0xA5A5,
            )
        self.drive("command_descriptor", word)
        self.drive("command_seq", command.seq)
        self.offered = command

    async def run(self, command, limit=40000):
        """Offer one command and run until its commit is written or its turn is over"""
        self.offer(command)
        deadline = self.cycle + limit
        while not (self.command is command and command.done and (command.last_done or not command.restore)):
            if self.cycle > deadline:
                raise AssertionError(
                    f"watchdog: {command.describe()} not done after {limit} cycles, bench counts {dict(self.stats)}"
                )
            await self.step()
        self.command = None
        self.latencies.append(command.completed - command.accepted)
        self.occupancy.append(command.done - command.accepted)
        return command

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain_frees(self):
        """Run until every deferred free is back in its allocator"""
        while self.deferred:
            await self.step()
