"""ECMP manager testbench: banks, allocator and commit sequencer modelled cycle by cycle"""

import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import apl_model as model

CLOCK_NS = 10
DESCRIPTOR_BYTES = 128
BANK_READ_LATENCY = 2

# Pipeline cycles from token entry to each bank's read cycle
COMMIT_DELAY = {20: 32, 21: 34, 22: 36}
TABLE_GROUP, TABLE_BUCKET, TABLE_NEXT_HOP, TABLE_NONE = 20, 21, 22, 63
TABLE_NAMES = {TABLE_GROUP: "group", TABLE_BUCKET: "bucket", TABLE_NEXT_HOP: "next_hop"}

MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
GRANT_OK, GRANT_PENDING, GRANT_FULL = 0, 1, 2
BUCKET_ALLOCATOR = 15
NARROW_CLASS, WIDE_CLASS = 3, 5
BUCKETS_PER_WORD = 8

# Share of cycles in which a bank or the allocator can serve the engine
FREE_RATE = 0.17


def width_of(count):
    return (count - 1).bit_length() if count > 1 else 1


@dataclass(frozen=True)
class Geometry:
    """Table sizes and word layouts of one build"""

    name: str
    next_hop_depth: int
    groups: int
    max_buckets: int

    @property
    def pool_words(self):
        return (self.groups + 8) * 32

    @property
    def pool_width(self):
        return width_of(self.pool_words)

    def group_word(self, valid, wide, members, base):
        return valid | wide << 1 | members << 2 | base << 11

    def group_fields(self, word):
        return {
            "valid": word & 1,
            "wide": word >> 1 & 1,
            "members": word >> 2 & 0x1FF,
            "base": word >> 11 & ((1 << self.pool_width) - 1),
        }


def geometry(build):
    spec = model.BUILDS[build]
    return Geometry(build, spec.next_hop_depth, spec.ecmp_groups, spec.ecmp_max_buckets)


def next_hop_word(entry):
    return entry.valid | entry.action << 1 | entry.data << 3


def pack_buckets(buckets):
    word = 0
    for lane, index in enumerate(buckets):
        word |= index << (16 * lane)
    return word


def unpack_buckets(word):
    return [word >> (16 * lane) & 0xFFFF for lane in range(BUCKETS_PER_WORD)]


# Descriptors


def _put(buffer, offset, width, value):
    buffer[offset : offset + width] = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little")


def encode(command):
    """128-byte descriptor of an ECMP-side command; a create holds at most 48 members"""
    buffer = bytearray(DESCRIPTOR_BYTES)
    fields = command.fields
    op = command.opcode
    _put(buffer, 0, 1, op)
    _put(buffer, 1, 1, command.flags)
    if op == model.OP_NEXT_HOP_WRITE:
        _put(buffer, 16, 2, fields["index"])
        _put(buffer, 18, 1, fields["valid"])
        _put(buffer, 19, 1, fields["action"])
        _put(buffer, 20, 4, fields["data"])
    elif op == model.OP_GROUP_CREATE:
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 18, 1, fields["wide"])
        _put(buffer, 19, 1, len(fields["members"]))
        for position, member in enumerate(fields["members"][:48]):
            _put(buffer, 32 + 2 * position, 2, member)
    elif op in (model.OP_GROUP_DELETE, model.OP_MEMBER_ADD, model.OP_MEMBER_REMOVE):
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 20, 2, fields.get("member", 0))
    elif op == model.OP_MEMBER_SWAP:
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 20, 2, fields["old_member"])
        _put(buffer, 22, 2, fields["new_member"])
    elif op in (model.OP_AUDIT_READ, model.OP_AUDIT_WRITE, model.OP_AUDIT_REPAIR):
        _put(buffer, 16, 1, fields["table"])
        _put(buffer, 17, 1, fields["lane"])
        _put(buffer, 20, 4, fields["address"])
        _put(buffer, 32, 16, fields.get("data", 0))
    for offset, value in fields.get("noise", {}).items():
        buffer[offset] = value
    return int.from_bytes(buffer, "little")


@dataclass
class Completion:
    seq: int
    opcode: int
    status: int
    ecc: int
    data: int
    reserved: int
    cycle: int

    @classmethod
    def decode(cls, word, cycle):
        return cls(
            seq=word & 0xFFFF,
            opcode=word >> 16 & 0xFF,
            status=word >> 24 & 0xF,
            ecc=word >> 28 & 0x3,
            data=word >> 128,
            reserved=word >> 30 & ((1 << 98) - 1),
            cycle=cycle,
        )


# Banks


class Bank:
    """One table bank seen from its maintenance port. A registered bank takes a request into its
    input register while the register is empty or granted in that cycle, and grants it in a
    later free cycle. Either bank answers BANK_READ_LATENCY cycles after the grant."""

    def __init__(self, bench, table, depth, width, registered):
        self.bench = bench
        self.table = table
        self.name = TABLE_NAMES[table]
        self.depth = depth
        self.width = width
        self.registered = registered
        self.reset()

    def reset(self):
        self.held = None
        self.words = {}
        self.broken = {}
        self.staged = None
        self.staged_flag = 0
        self.responses = deque()
        self.commit_cycle = None
        self.commit_pulse = False
        self.history = []

    def read(self, address):
        return self.words.get(address, 0)

    def signal(self, name):
        return getattr(self.bench.dut, f"{self.name}_{name}")

    def tick(self, cycle):
        bench = self.bench
        free = bench.rng.random() < bench.free_rate
        staged_before = self.staged is not None

        # Write the staged word when the token reaches the bank's read cycle
        self.commit_pulse = self.commit_cycle == cycle
        if self.commit_pulse:
            assert self.staged is not None, f"{self.name}: token arrived with nothing staged"
            address, data = self.staged
            bench.on_commit(self, address, data)
            self.words[address] = data
            self.broken.pop(address, None)
            self.history.append((cycle, "commit", address, data))
            self.staged = None
            self.commit_cycle = None
            free = False

        # Serve one request in a free cycle, from the port or from the input register
        free = free and bench.in_reset == 0
        valid = int(self.signal("req_valid").value)
        if self.registered:
            if self.held is not None and free:
                self.serve(cycle, *self.held)
                self.held = None
            ready = bench.in_reset == 0 and self.held is None
            if valid and ready:
                self.held = self.sample()
        else:
            ready = free
            if valid and ready:
                self.serve(cycle, *self.sample())
        self.signal("req_ready").value = int(ready)

        # Answer in request order
        if self.responses and self.responses[0][0] == cycle:
            _, op, tag, data, ecc = self.responses.popleft()
            self.signal("rsp_valid").value = 1
            self.signal("rsp_op").value = op
            self.signal("rsp_tag").value = tag
            self.signal("rsp_data").value = data
            self.signal("rsp_ecc").value = ecc
        else:
            self.signal("rsp_valid").value = 0
            self.signal("rsp_data").value = bench.rng.getrandbits(self.width)
            self.signal("rsp_tag").value = bench.rng.getrandbits(8)
        self.signal("commit_done").value = int(self.commit_pulse)
        self.signal("staged").value = int(staged_before)

    def sample(self):
        """Request on the port: op, address, data and tag"""
        return tuple(int(self.signal(name).value) for name in ("req_op", "req_addr", "req_data",
                                                               "req_tag"))

    def serve(self, cycle, op, address, data, tag):
        """Grant a request in this cycle and queue its response"""
        bench = self.bench
        assert address < self.depth, f"{self.name}: address {address} past depth {self.depth}"
        ecc = ECC_CLEAN
        if op == MAINT_READ:
            data = self.read(address)
            ecc = self.broken.get(address, ECC_CLEAN)
        elif op == MAINT_WRITE:
            bench.on_write(self, address, data)
            self.words[address] = data
            self.broken.pop(address, None)
            self.history.append((cycle, "write", address, data))
            data = 0
        elif op == MAINT_STAGE:
            assert self.staged is None, f"{self.name}: stage over a staged word"
            self.staged = (address, data)
            self.history.append((cycle, "stage", address, data))
            data = 0
        else:
            raise AssertionError(f"{self.name}: unknown maintenance op {op}")
        self.responses.append((cycle + BANK_READ_LATENCY, op, tag, data, ecc))

    def idle(self):
        self.signal("req_ready").value = 0
        self.signal("rsp_valid").value = 0
        self.signal("rsp_op").value = 0
        self.signal("rsp_tag").value = 0
        self.signal("rsp_data").value = 0
        self.signal("rsp_ecc").value = 0
        self.signal("commit_done").value = 0
        self.signal("staged").value = 0


# Bucket pool allocator


class PoolAllocator:
    """Buddy allocator of classes 3 to 5 over the pool, with a reserve of one class-5 block"""

    def __init__(self, bench, blocks):
        self.bench = bench
        self.blocks = blocks
        self.reset()

    def reset(self):
        self.free = {NARROW_CLASS: set(), 4: set(), WIDE_CLASS: set(range(0, 32 * self.blocks, 32))}
        self.pending = []
        self.outstanding = None

    def counts(self):
        return {size: len(blocks) for size, blocks in self.free.items()}

    def reset_counts(self):
        return {NARROW_CLASS: 0, 4: 0, WIDE_CLASS: self.blocks}

    def take(self, size, reserve):
        """Lowest block of the smallest class that fits, or None if it would take the reserve"""
        for have in range(size, WIDE_CLASS + 1):
            if self.free[have]:
                address = min(self.free[have])
                if have == WIDE_CLASS and len(self.free[WIDE_CLASS]) == 1 and not reserve:
                    return None, False
                self.free[have].remove(address)
                while have > size:
                    have -= 1
                    self.free[have].add(address + (1 << have))
                left_none = not self.free[WIDE_CLASS]
                return address, left_none
        return None, False

    def give(self, address, size):
        assert address % (1 << size) == 0, f"free of unaligned block {address:#x} class {size}"
        for have, blocks in self.free.items():
            for other in blocks:
                overlap = address < other + (1 << have) and other < address + (1 << size)
                assert not overlap, f"free of {address:#x} overlaps free block {other:#x}"
        while size < WIDE_CLASS:
            buddy = address ^ (1 << size)
            if buddy not in self.free[size]:
                break
            self.free[size].remove(buddy)
            address = min(address, buddy)
            size += 1
        self.free[size].add(address)

    def tick(self, cycle):
        bench = self.bench
        dut = bench.dut

        # Release deferred frees once their epoch has drained
        due = [entry for entry in self.pending if entry[0] <= cycle]
        for entry in due:
            self.pending.remove(entry)
            self.give(entry[1], entry[2])
            bench.owners.release(entry[1], "deferred")

        # Accept a request in a free cycle and grant it a few cycles later
        free = bench.rng.random() < bench.free_rate and bench.in_reset == 0
        ready = free and self.outstanding is None
        if ready and int(dut.alloc_valid.value):
            size = int(dut.alloc_size.value)
            reserve = int(dut.alloc_reserve.value)
            self.outstanding = (cycle + bench.rng.randint(1, 6), size, reserve)
        dut.alloc_ready.value = int(ready)

        if self.outstanding is not None and self.outstanding[0] == cycle:
            _, size, reserve = self.outstanding
            self.outstanding = None
            address, used_reserve = self.take(size, reserve)
            if address is None:
                status = GRANT_PENDING if self.pending else GRANT_FULL
                address = bench.rng.getrandbits(bench.geometry.pool_width)
            else:
                status = GRANT_OK
                bench.owners.grant(address, size)
            bench.on_grant(status, address, size, used_reserve)
            dut.grant_valid.value = 1
            dut.grant_status.value = status
            dut.grant_addr.value = address
            dut.grant_reserve.value = int(used_reserve)
        else:
            dut.grant_valid.value = 0
            dut.grant_addr.value = bench.rng.getrandbits(bench.geometry.pool_width)

        # Take a direct free back at once
        release_ready = bench.rng.random() < 0.5 and bench.in_reset == 0
        if release_ready and int(dut.release_valid.value):
            address = int(dut.release_addr.value)
            size = int(dut.release_size.value)
            bench.on_release(address, size)
            self.give(address, size)
        dut.release_ready.value = int(release_ready)

        # Show frees as pending from filing until they are back in the allocator
        filed = bench.frees or any(token[4] for token in bench.tokens)
        dut.frees_pending.value = int(bool(self.pending or filed))

    def idle(self):
        dut = self.bench.dut
        dut.alloc_ready.value = 0
        dut.grant_valid.value = 0
        dut.grant_status.value = 0
        dut.grant_addr.value = 0
        dut.grant_reserve.value = 0
        dut.release_ready.value = 0
        dut.frees_pending.value = 0


class Owners:
    """Who holds each pool block: free, the command in progress, a group, or deferred free"""

    def __init__(self, bench):
        self.bench = bench
        self.reset()

    def reset(self):
        self.blocks = {}
        self.held_since = {}

    def grant(self, address, size):
        for other, (other_size, owner) in self.blocks.items():
            overlap = address < other + (1 << other_size) and other < address + (1 << size)
            assert not overlap, f"block {address:#x} granted over {other:#x} held by {owner}"
        self.blocks[address] = (size, "building")

    def set(self, address, owner):
        size, _ = self.blocks[address]
        self.blocks[address] = (size, owner)
        if owner == "held":
            self.held_since[address] = self.bench.cycle

    def owner(self, address):
        return self.blocks.get(address, (None, "free"))[1]

    def release(self, address, expected):
        size, owner = self.blocks.pop(address)
        assert owner == expected, f"block {address:#x} released from {owner}, not {expected}"

    def holder(self, word):
        for address, (size, owner) in self.blocks.items():
            if address <= word < address + (1 << size):
                return address, owner
        return None, "free"


# Bench


@dataclass
class Pending:
    command: model.Command
    seq: int
    descriptor: int
    accepted: int = None
    completion: Completion = None
    commits: list = field(default_factory=list)
    frees: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    requested: int = None
    done: int = None


class Watchdog:
    def __init__(self, limit):
        self.limit = limit

    def check(self, cycle):
        if cycle > self.limit:
            raise AssertionError(f"watchdog: test ran past {self.limit} cycles")


class EcmpBench:
    """The manager with its banks, pool allocator and commit sequencer in Python"""

    def __init__(self, dut, seed, cycle_limit, pool_blocks=None, registered=False):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.geometry = geometry(os.environ.get("APL_BUILD", "small"))
        self.free_rate = FREE_RATE
        self.watchdog = Watchdog(cycle_limit)
        self.cycle = 0
        self.in_reset = 0
        self.reset_request = None
        self.reset_command = None
        self.reset_cycles = 0
        self.reset_release = None
        geo = self.geometry
        self.registered = registered
        self.banks = {
            TABLE_GROUP: Bank(self, TABLE_GROUP, geo.groups, geo.pool_width + 11, registered),
            TABLE_BUCKET: Bank(self, TABLE_BUCKET, geo.pool_words, 128, registered),
            TABLE_NEXT_HOP: Bank(self, TABLE_NEXT_HOP, geo.next_hop_depth, 35, registered),
        }
        self.pool_blocks = pool_blocks or geo.groups + 8
        self.owners = Owners(self)
        self.allocator = PoolAllocator(self, self.pool_blocks)
        self.model = model.Model(geo.name)
        self.cycles = {}
        self._reset_traffic()

    def _reset_traffic(self):
        self.queue = deque()
        self.current = None
        self.finished = []
        self.next_seq = 0
        self.driving = None
        self.taken = False
        self.tokens = deque()
        self.frees = []

    # Start-up and reset

    @classmethod
    async def start(cls, dut, seed, cycle_limit, pool_blocks=None, registered=False):
        bench = cls(dut, seed, cycle_limit, pool_blocks, registered)
        bench._idle()
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.loop = cocotb.start_soon(bench._cycle_loop())
        bench.log.info(
            f"{bench.geometry.name} build, seed {seed}, {bench.pool_blocks} pool blocks, "
            f"free cycles {bench.free_rate:.0%}, "
            f"{'registered' if registered else 'direct'} bank requests"
        )
        return bench

    def _idle(self):
        dut = self.dut
        dut.command_valid.value = 0
        dut.command_descriptor.value = 0
        dut.command_seq.value = 0
        dut.commit_free_ready.value = 0
        dut.commit_req_ready.value = 0
        for bank in self.banks.values():
            bank.idle()
        self.allocator.idle()

    async def reset(self, cycles=3, command=None):
        """Hold reset for some cycles, clear every model as the init sweep would, and optionally
        offer a command in the first cycle after reset"""
        self.reset_request = (cycles, command)
        self.log.info(f"reset at cycle {self.cycle} for {cycles} cycles")
        while self.reset_request is not None or self.in_reset:
            await FallingEdge(self.dut.clk)

    def _reset_step(self):
        """Drive reset from the cycle loop, so that every model sees it at the same edge"""
        dut = self.dut
        if self.reset_request is not None:
            self.in_reset, self.reset_command = self.reset_request
            self.reset_request = None
            self.reset_cycles = 0
            dut.rst_n.value = 0
            self._idle()
            return True
        if not self.in_reset:
            return False
        self.reset_cycles += 1
        self._idle()
        self._check_reset_outputs()
        if self.reset_cycles < self.in_reset:
            return True
        for bank in self.banks.values():
            bank.reset()
        self.allocator.reset()
        self.owners.reset()
        self.model.reset()
        self._reset_traffic()
        self.in_reset = 0
        if self.reset_command is not None:
            self.submit(self.reset_command)
            self._drive_command()
        dut.rst_n.value = 1
        self.reset_release = self.cycle
        return True

    # Commands

    def submit(self, command):
        pending = Pending(command, self.next_seq, encode(command))
        self.next_seq = (self.next_seq + 1) & 0xFFFF
        self.queue.append(pending)
        return pending

    async def execute(self, command):
        """Run one command to its end and return it with its completion"""
        pending = self.submit(command)
        while pending.done is None:
            await FallingEdge(self.dut.clk)
        return pending

    async def settle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def run(self, commands):
        """Queue commands back to back and wait for all of them"""
        pendings = [self.submit(command) for command in commands]
        while any(pending.done is None for pending in pendings):
            await FallingEdge(self.dut.clk)
        return pendings

    async def drain(self):
        """Wait until every deferred free is back in the allocator"""
        while self.allocator.pending or self.queue or self.current:
            await FallingEdge(self.dut.clk)

    # Cycle loop

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.watchdog.check(self.cycle)
            if self._reset_step():
                continue
            self._sequencer()
            for bank in self.banks.values():
                bank.tick(self.cycle)
            self.allocator.tick(self.cycle)
            self._track_done()
            self._drive_command()

    def _check_reset_outputs(self):
        dut = self.dut
        for name in (
            "command_ready",
            "commit_req_valid",
            "commit_free_valid",
            "alloc_valid",
            "release_valid",
            "group_req_valid",
            "bucket_req_valid",
            "next_hop_req_valid",
        ):
            value = getattr(dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} is {value} in reset"

    def _drive_command(self):
        """Offer the next command; it is taken at the next edge if the manager is ready now"""
        dut = self.dut
        if self.taken:
            self.taken = False
            dut.command_valid.value = 0
            dut.command_descriptor.value = self.rng.getrandbits(8 * DESCRIPTOR_BYTES)
        if self.driving is None and self.queue and self.current is None:
            self.driving = self.queue.popleft()
            dut.command_valid.value = 1
            dut.command_descriptor.value = self.driving.descriptor
            dut.command_seq.value = self.driving.seq
        if self.driving is not None and int(dut.command_ready.value):
            self.driving.accepted = self.cycle + 1
            self.current = self.driving
            self.driving = None
            self.taken = True

    def _track_done(self):
        """Close the command once it has posted its completion and its commits are written"""
        current = self.current
        if current is None or current.completion is None or current.accepted > self.cycle:
            return
        waiting = any(bank.commit_cycle is not None for bank in self.banks.values())
        if not waiting and not self.tokens and int(self.dut.command_ready.value):
            current.done = self.cycle
            self.finished.append(current)
            self.current = None

    def _sequencer(self):
        """Commit sequencer: frees first, then the request, then a token that travels to the bank"""
        dut = self.dut
        rng = self.rng
        free_valid = int(dut.commit_free_valid.value)
        req_valid = int(dut.commit_req_valid.value)

        free_ready = free_valid and rng.random() < 0.5
        if free_ready:
            free = int(dut.commit_free.value)
            size = free & 0x7
            address = free >> 3 & 0xFFFFF
            allocator = free >> 23
            assert allocator == BUCKET_ALLOCATOR, f"free for allocator {allocator}"
            self.frees.append((address, size))
            self.current.frees.append((address, size))
        dut.commit_free_ready.value = int(free_ready)

        req_ready = req_valid and not free_valid and not self.tokens and rng.random() < 0.5
        if req_ready:
            table = int(dut.commit_req_table.value)
            unlinks = int(dut.commit_req_unlinks.value)
            last = int(dut.commit_last.value)
            record = Completion.decode(int(dut.commit_req_completion.value), self.cycle)
            assert self.current is not None, "commit with no command in the manager"
            assert bool(self.frees) == bool(unlinks), f"unlinks {unlinks} with frees {self.frees}"
            self.current.commits.append((self.cycle, table, unlinks, last))
            self.current.requested = self.cycle
            if table == TABLE_NONE:
                assert last, "a commit without a token must be the last"
                self._post(record)
            else:
                enter = self.cycle + 1 + rng.randint(0, 8)
                self.tokens.append((enter, table, last, record, list(self.frees)))
            self.frees = []
        dut.commit_req_ready.value = int(req_ready)

        # Inject the token; the completion is posted as it enters
        if self.tokens and self.tokens[0][0] == self.cycle:
            enter, table, last, record, frees = self.tokens.popleft()
            bank = self.banks[table]
            bank.commit_cycle = enter + COMMIT_DELAY[table]
            self.on_token(table, frees, bank.commit_cycle)
            if last:
                self._post(record)

    def _post(self, record):
        record.cycle = self.cycle
        self.current.completion = record

    # Model hooks

    def on_token(self, table, frees, commit_cycle):
        """File the frees; they return some time after the lookups that could read them left"""
        for address, size in frees:
            self.owners.set(address, "deferred")
            release = commit_cycle + BANK_READ_LATENCY + self.rng.randint(1, 60)
            self.allocator.pending.append((release, address, size))

    def on_commit(self, bank, address, data):
        """Hand the blocks over as the descriptor changes"""
        if bank.table != TABLE_GROUP:
            return
        old = self.geometry.group_fields(bank.read(address))
        new = self.geometry.group_fields(data)
        if new["valid"]:
            assert self.owners.owner(new["base"]) in ("building", "held"), (
                f"group {address} linked to block {new['base']:#x} held by "
                f"{self.owners.owner(new['base'])}"
            )
            self.owners.set(new["base"], f"group {address}")
        if old["valid"] and self.owners.owner(old["base"]) == f"group {address}":
            if not (new["valid"] and new["base"] == old["base"]):
                self.owners.set(old["base"], "held")

    def on_grant(self, status, address, size, used_reserve):
        if self.current is not None:
            self.current.grants.append((status, address, size, used_reserve))

    def on_release(self, address, size):
        assert self.current is not None, "direct free with no command"
        self.current.releases.append((address, size))
        self.owners.release(address, "held")

    def on_write(self, bank, address, data):
        """A plain write may only fill a block that no lookup can reach"""
        assert bank.table == TABLE_BUCKET, f"plain write to live table {bank.name} at {address}"
        block, owner = self.owners.holder(address)
        assert owner in ("building", "held"), (
            f"pool word {address:#x} written in block {block} held by {owner}"
        )
        if owner == "held":
            # A lookup that read the old descriptor reads the pool two cycles later
            since = self.owners.held_since[block]
            assert self.cycle >= since + BANK_READ_LATENCY, (
                f"old block {block:#x} rewritten {self.cycle - since} cycles after its unlink"
            )

    # Table views

    def group_word(self, index):
        return self.geometry.group_fields(self.banks[TABLE_GROUP].read(index))

    def group_buckets(self, index):
        fields = self.group_word(index)
        size = 256 if fields["wide"] else 64
        words = [
            self.banks[TABLE_BUCKET].read(fields["base"] + word)
            for word in range(size // BUCKETS_PER_WORD)
        ]
        return [index for word in words for index in unpack_buckets(word)]

    def preload_group(self, index, buckets):
        """Place a group straight into the banks, allocator and model"""
        wide = len(buckets) == 256
        size = WIDE_CLASS if wide else NARROW_CLASS
        address, _ = self.allocator.take(size, reserve=False)
        assert address is not None, "no room to preload a group"
        self.owners.grant(address, size)
        self.owners.set(address, f"group {index}")
        for word in range(len(buckets) // BUCKETS_PER_WORD):
            chunk = buckets[word * BUCKETS_PER_WORD : (word + 1) * BUCKETS_PER_WORD]
            self.banks[TABLE_BUCKET].words[address + word] = pack_buckets(chunk)
        word = self.geometry.group_word(1, int(wide), len(set(buckets)), address)
        self.banks[TABLE_GROUP].words[index] = word
        tables = self.model.tables().with_group(index, model.EcmpGroup(tuple(buckets)))
        self.model.publish(tables)

    def corrupt(self, table, address, ecc=ECC_UNCORRECTABLE):
        self.banks[table].broken[address] = ecc

    # Checks

    def check(self, pending, expected_status, data=None, ecc=ECC_CLEAN):
        """Compare the completion with the expected one and note the cycles it took"""
        record = pending.completion
        command = pending.command
        assert record.seq == pending.seq, f"completion seq {record.seq}, sent {pending.seq}"
        assert record.opcode == command.opcode, f"completion opcode {record.opcode:#x}"
        assert record.status == expected_status, (
            f"{name_of(command.opcode)} {command.fields}: status {record.status}, "
            f"expected {expected_status}"
        )
        assert record.reserved == 0, "reserved completion bits set"
        assert record.ecc == ecc, f"ecc {record.ecc}, expected {ecc}"
        assert record.data == (data or 0), f"data {record.data:#x}, expected {data or 0:#x}"
        key = (name_of(command.opcode), record.status)
        self.cycles.setdefault(key, []).append(
            (
                pending.requested - pending.accepted,
                record.cycle - pending.accepted,
                pending.done - pending.accepted,
            )
        )

    def expected_group_status(self, pending):
        """Status of a next-hop or group command: the model's, with ECC and allocation failures"""
        command = pending.command
        fields = command.fields
        op = command.opcode
        tables = self.model.tables()
        group = fields.get("group", 0)
        group_bank = self.banks[TABLE_GROUP]
        bucket_bank = self.banks[TABLE_BUCKET]
        device = pending.completion.status

        # Find the uncorrectable words the command reads, after its field checks
        if op != model.OP_NEXT_HOP_WRITE:
            status = probe(self.model, command)
            last_member = (
                op == model.OP_MEMBER_REMOVE
                and group < self.geometry.groups
                and fields["member"] < self.geometry.next_hop_depth
            )
            if status != model.STATUS_BAD_COMMAND or last_member:
                if group_bank.broken.get(group) == ECC_UNCORRECTABLE:
                    return model.STATUS_ECC_ERROR
                live = tables.groups.get(group)
                if live is not None and op in MEMBER_OPS:
                    base = self.geometry.group_fields(group_bank.read(group))["base"]
                    words = len(live.buckets) // BUCKETS_PER_WORD
                    if any(
                        bucket_bank.broken.get(base + word) == ECC_UNCORRECTABLE
                        for word in range(words)
                    ):
                        return model.STATUS_ECC_ERROR

        # Take the model's status, and TABLE_FULL where the allocator refused
        full = any(grant[0] == GRANT_FULL for grant in pending.grants)
        status = self.model.execute(command, device)
        if full:
            assert device == model.STATUS_TABLE_FULL, f"allocator refused, status {device}"
            return model.STATUS_TABLE_FULL
        return status

    def check_tables(self, indices=None):
        """Every group and next hop against the model, and every pool block's owner"""
        tables = self.model.tables()
        geo = self.geometry
        for index in range(geo.groups):
            fields = self.group_word(index)
            group = tables.groups.get(index)
            if group is None:
                assert not fields["valid"], f"group {index} valid, the model has none"
                continue
            assert fields["valid"], f"group {index} not valid"
            assert fields["wide"] == int(group.wide), f"group {index} wide {fields['wide']}"
            members = len(group.members())
            assert fields["members"] == members, (
                f"group {index} has {fields['members']} members, the model {members}"
            )
            buckets = self.group_buckets(index)
            if buckets != list(group.buckets):
                moved = [b for b in range(len(buckets)) if buckets[b] != group.buckets[b]]
                raise AssertionError(
                    f"group {index} bucket map differs at buckets {moved[:16]}: "
                    f"device {[buckets[b] for b in moved[:16]]}, "
                    f"model {[group.buckets[b] for b in moved[:16]]}"
                )
            owner = self.owners.owner(fields["base"])
            assert owner == f"group {index}", f"group {index} block held by {owner}"
        for address, (size, owner) in self.owners.blocks.items():
            assert owner.startswith("group") or owner == "deferred", (
                f"block {address:#x} left {owner} after the command"
            )
        bank = self.banks[TABLE_NEXT_HOP]
        for index in indices if indices is not None else range(geo.next_hop_depth):
            word = next_hop_word(tables.next_hop(index))
            assert bank.read(index) == word, (
                f"next hop {index}: {bank.read(index):#x}, model {word:#x}"
            )

    def check_free_counts(self):
        counts = self.allocator.counts()
        assert counts == self.allocator.reset_counts(), (
            f"free counts {counts}, after reset {self.allocator.reset_counts()}"
        )
        assert not self.owners.blocks, f"blocks still held: {self.owners.blocks}"
        self.log.info(f"free counts back at reset values {counts}")

    def report(self):
        """Print the cycles from acceptance to the last commit request, to the completion and to
        the end of the command, as minimum, mean and maximum"""
        self.log.info(
            f"{'command':<14} {'status':<12} {'count':>5}   {'to request':^17}   "
            f"{'to completion':^17}   {'to idle':^17}"
        )
        for (name, status), samples in sorted(self.cycles.items()):
            columns = []
            for column in range(3):
                values = [sample[column] for sample in samples]
                columns.append(
                    f"{min(values):>5} {sum(values) // len(values):>5} {max(values):>5}"
                )
            self.log.info(
                f"{name:<14} {STATUS_NAMES[status]:<12} {len(samples):>5}   "
                + "   ".join(columns)
            )


MEMBER_OPS = (model.OP_MEMBER_ADD, model.OP_MEMBER_REMOVE, model.OP_MEMBER_SWAP)
STATUS_NAMES = {
    model.STATUS_OK: "OK",
    model.STATUS_EXISTS: "EXISTS",
    model.STATUS_NOT_FOUND: "NOT_FOUND",
    model.STATUS_TABLE_FULL: "TABLE_FULL",
    model.STATUS_ECC_ERROR: "ECC_ERROR",
    model.STATUS_BAD_COMMAND: "BAD_COMMAND",
    model.STATUS_NOT_REPAIRED: "NOT_REPAIRED",
}
OP_NAMES = {
    model.OP_NEXT_HOP_WRITE: "next hop",
    model.OP_GROUP_CREATE: "create",
    model.OP_GROUP_DELETE: "delete",
    model.OP_MEMBER_ADD: "member add",
    model.OP_MEMBER_REMOVE: "member remove",
    model.OP_MEMBER_SWAP: "member swap",
    model.OP_AUDIT_READ: "audit read",
    model.OP_AUDIT_WRITE: "audit write",
    model.OP_AUDIT_REPAIR: "audit repair",
}


def name_of(opcode):
    return OP_NAMES.get(opcode, f"opcode {opcode:#x}")


def probe(reference, command):
    """Status the model gives a command, without keeping its result"""
    saved = list(reference.versions)
    status = reference.execute(command)
    reference.versions = saved
    return status
