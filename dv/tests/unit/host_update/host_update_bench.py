"""Bank, stash and sequencer models around the host update unit"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import apl_model as model
import host_table

CLOCK_NS = 2.778
READ_LATENCY = 2
MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
TABLE_NONE = 63
WAYS = host_table.WAYS
STASH_PORT = WAYS
ENTRY_BITS = host_table.ENTRY_BITS
MAINT_LANES = 24
TAG_MOVE = 2

OP_INSERT, OP_REPLACE, OP_DELETE, OP_AUDIT_READ, OP_AUDIT_WRITE, OP_AUDIT_REPAIR = range(6)
OP_NAMES = ("insert", "replace", "delete", "audit read", "audit write", "audit repair")
STATUS_OK, STATUS_EXISTS, STATUS_NOT_FOUND = 0, 1, 2
STATUS_TABLE_FULL, STATUS_ECC_ERROR, STATUS_BAD_COMMAND, STATUS_NOT_REPAIRED = 4, 6, 7, 8
STATUS_NAMES = {0: "OK", 1: "EXISTS", 2: "NOT_FOUND", 4: "TABLE_FULL", 6: "ECC_ERROR", 7: "BAD_COMMAND",
                8: "NOT_REPAIRED"}


def route_word(route):
    kind, index = route
    return (kind & 1) << 16 | index


def entries_of(word):
    """(vrf, address) of every valid entry of a bucket word"""
    found = []
    for slot in range(host_table.SLOTS):
        entry = word >> (slot * ENTRY_BITS) & model.mask(ENTRY_BITS)
        if entry >> host_table.ENTRY_VALID[0] & 1:
            found.append((entry >> host_table.ENTRY_VRF[0] & model.mask(10), entry >> 17 & model.mask(128)))
    return found


class Completion:
    def __init__(self, table, status, ecc, data):
        self.table, self.status, self.ecc, self.data = table, status, ecc, data

    def __repr__(self):
        return f"{STATUS_NAMES.get(self.status, self.status)} table {self.table} ecc {self.ecc} data {self.data:#x}"


class HostUpdateBench:
    """Both way banks and the stash with read latency, backpressure, staging and commit tokens"""

    # Route commands of a HOLD instance end through the client, not through done
    HOLD = False

    def __init__(self, dut, seed, buckets, entry_bits=ENTRY_BITS, tables=(*host_table.TABLE_WAYS,
                                                                             host_table.TABLE_STASH)):
        self.entry_bits = entry_bits
        self.bucket_bits = host_table.SLOTS * entry_bits
        self.tables = tables
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.buckets = buckets
        self.cycle = 0
        self.ready_rate = 0.7
        self.commit_delay = 0
        self.stats = Counter()
        self.reset_models()

    def reset_models(self):
        self.ways = [[0] * self.buckets for _ in range(WAYS)]
        self.stash = [0] * host_table.STASH_ENTRIES
        self.lost = {}
        self.staged = [None] * (WAYS + 1)
        self.responses = [deque() for _ in range(WAYS + 1)]
        self.token = None
        self.completion = None
        self.done = False
        self.watched = {}
        self.changed = False
        self.lose_move_read = None
        self.move_reads = 0
        self.pending_done = None
        self.client = False
        self.ending = False
        self.stage_answered = False
        self.after_reset = True

    # Ports

    def drive_idle(self):
        dut = self.dut
        for name in (
            "start", "command_op", "command_vrf", "command_addr", "command_route", "command_table",
            "command_lane", "command_index", "command_data", "command_zero_lanes", "finish_ready",
            "way_req_ready", "way_rsp_valid", "way_rsp_op", "way_rsp_tag", "way_rsp_data", "way_rsp_ecc",
            "way_rsp_lane_ecc", "way_staged", "way_commit_done", "stash_req_ready", "stash_rsp_valid",
            "stash_rsp_op", "stash_rsp_tag", "stash_rsp_data", "stash_staged", "stash_commit_done",
        ):
            getattr(dut, name).value = 0

    async def start(self):
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=3, hold_inputs=False):
        """Reset the unit and the models; hold_inputs keeps this cycle's inputs for the first edge"""
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        self.dut.rst_n.value = 0
        if not hold_inputs:
            self.drive_idle()
        self.reset_models()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive_idle()
        self.dut.rst_n.value = 1

    # Stored words

    def word(self, port, address):
        return self.stash[address] if port == STASH_PORT else self.ways[port][address]

    def write(self, port, address, data):
        self.changed = True
        if port == STASH_PORT:
            self.stash[address] = data
        else:
            self.ways[port][address] = data
            self.lost.pop((port, address), None)

    def lane_status(self, port, address):
        lanes = [ECC_CLEAN] * MAINT_LANES
        if port != STASH_PORT:
            for lane in self.lost.get((port, address), ()):
                lanes[lane] = ECC_UNCORRECTABLE
        return lanes

    def keys_of(self, word):
        return entries_of(word)

    def visible(self, key, homes):
        for way in range(WAYS):
            if key in self.keys_of(self.ways[way][homes[way]]):
                return True
        return any(key in self.keys_of(entry) for entry in self.stash)

    # One cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Write the staged word when its token arrives
        dut.way_commit_done.value = 0
        dut.stash_commit_done.value = 0
        committed = False
        if self.pending_done is not None:
            self.signal_commit(self.pending_done)
            self.pending_done = None
            committed = True
        if self.token is not None:
            self.token[1] -= 1
            if self.token[1] == 0:
                committed |= self.commit(self.token[0])
                self.token = None

        # Answer in order after the read latency
        rsp_valid = rsp_op = rsp_tag = rsp_data = rsp_ecc = rsp_lanes = 0
        for way in range(WAYS):
            queue = self.responses[way]
            if queue and queue[0][0] <= self.cycle:
                _, op, tag, data, ecc, lanes = queue.popleft()
                rsp_valid |= 1 << way
                rsp_op |= op << (2 * way)
                rsp_tag |= tag << (8 * way)
                rsp_data |= data << (self.bucket_bits * way)
                rsp_ecc |= ecc << (2 * way)
                for lane, status in enumerate(lanes):
                    rsp_lanes |= status << (2 * (MAINT_LANES * way + lane))
        dut.way_rsp_valid.value = rsp_valid
        dut.way_rsp_op.value = rsp_op
        dut.way_rsp_tag.value = rsp_tag
        dut.way_rsp_data.value = rsp_data
        dut.way_rsp_ecc.value = rsp_ecc
        dut.way_rsp_lane_ecc.value = rsp_lanes
        queue = self.responses[STASH_PORT]
        self.stage_answered = MAINT_STAGE in (rsp_op & 3, rsp_op >> 2 & 3)
        if queue and queue[0][0] <= self.cycle:
            _, op, tag, data, _, _ = queue.popleft()
            dut.stash_rsp_valid.value = 1
            dut.stash_rsp_op.value = op
            dut.stash_rsp_tag.value = tag
            dut.stash_rsp_data.value = data
            self.stage_answered |= op == MAINT_STAGE
        else:
            dut.stash_rsp_valid.value = 0

        # Choose this cycle's readies and show the staging registers
        way_ready = sum((self.rng.random() < self.ready_rate) << way for way in range(WAYS))
        stash_ready = int(self.rng.random() < self.ready_rate and self.token is None)
        dut.way_req_ready.value = way_ready
        dut.stash_req_ready.value = stash_ready
        dut.finish_ready.value = int(self.rng.random() < self.ready_rate)
        dut.way_staged.value = sum((self.staged[way] is not None) << way for way in range(WAYS))
        dut.stash_staged.value = int(self.staged[STASH_PORT] is not None)
        await Timer(1, unit="ps")

        # Start from reset with every handshake output low
        if self.after_reset:
            for name in ("done", "finish_valid") + (("held", "staged_valid") if self.HOLD else ()):
                assert not int(getattr(dut, name).value), f"cycle {self.cycle}: {name} high after reset"
            self.after_reset = False

        # Expect done alone, in the cycle after the command ends
        done = bool(int(dut.done.value))
        assert done == self.ending, f"cycle {self.cycle}: done is {int(done)}, expected {int(self.ending)}"
        if done:
            busy = int(dut.way_req_valid.value) or int(dut.stash_req_valid.value) or int(dut.finish_valid.value)
            assert not busy, f"cycle {self.cycle}: request raised with done"
        if int(dut.start.value):
            self.client = self.HOLD and int(dut.command_op.value) in (OP_INSERT, OP_REPLACE, OP_DELETE)

        # Grant what meets a ready port at the coming edge
        way_valid = int(dut.way_req_valid.value)
        for way in range(WAYS):
            if way_valid >> way & 1 and way_ready >> way & 1:
                self.grant(way)
        if int(dut.stash_req_valid.value) and stash_ready:
            self.grant(STASH_PORT)

        # Take the commit request or completion
        finished = False
        if int(dut.finish_valid.value) and int(dut.finish_ready.value):
            self.completion = Completion(
                int(dut.finish_table.value), int(dut.finish_status.value), int(dut.finish_ecc.value),
                int(dut.finish_data.value),
            )
            if self.completion.table != TABLE_NONE:
                self.token = [self.completion.table, self.rng.randint(1, 6)]
            else:
                finished = True
        self.done = done
        self.ending = finished or (committed and not self.client)

        # Keep every watched route visible after every write
        if self.changed:
            for key, homes in self.watched.items():
                assert self.visible(key, homes), f"cycle {self.cycle}: vrf {key[0]} {key[1]:#x} is visible nowhere"
            self.changed = False

    def grant(self, port):
        dut = self.dut
        if port == STASH_PORT:
            op, address = int(dut.stash_req_op.value), int(dut.stash_req_addr.value)
            data, tag = int(dut.stash_req_data.value), int(dut.stash_req_tag.value)
        else:
            op = int(dut.way_req_op.value) >> (2 * port) & 3
            address = int(dut.way_req_addr.value) >> (self.index_bits() * port) & (self.buckets - 1)
            data = int(dut.way_req_data.value) >> (self.bucket_bits * port) & model.mask(self.bucket_bits)
            tag = int(dut.way_req_tag.value) >> (8 * port) & 0xFF
        self.stats[("read", "write", "stage")[op]] += 1

        # Break a bucket between the search and the moves when the test asks for it
        if op == MAINT_READ and tag == TAG_MOVE and port != STASH_PORT:
            self.move_reads += 1
            if self.move_reads == self.lose_move_read:
                self.lost[(port, address)] = {0}
                self.log.info("cycle %d: way %d bucket %d lost before move read %d", self.cycle, port, address,
                              self.move_reads)
        lanes = self.lane_status(port, address)
        ecc = ECC_UNCORRECTABLE if ECC_UNCORRECTABLE in lanes else ECC_CLEAN
        answer = self.word(port, address) if op == MAINT_READ else 0
        if op == MAINT_WRITE:
            assert port != STASH_PORT, "plain write to the stash"
            self.write(port, address, data)
        elif op == MAINT_STAGE:
            assert self.staged[port] is None, f"port {port}: second word staged"
            self.staged[port] = (address, data)
        self.responses[port].append((self.cycle + READ_LATENCY, op, tag, answer, ecc, lanes))

    def commit(self, table):
        port = self.tables.index(table)
        assert self.staged[port] is not None, f"token for table {table} with no staged word"
        address, data = self.staged[port]
        self.write(port, address, data)
        self.staged[port] = None
        self.stats["commits"] += 1
        if self.commit_delay:
            self.pending_done = port
            return False
        self.signal_commit(port)
        return True

    def signal_commit(self, port):
        if port == STASH_PORT:
            self.dut.stash_commit_done.value = 1
        else:
            self.dut.way_commit_done.value = 1 << port

    def index_bits(self):
        return max(1, (self.buckets - 1).bit_length())

    # Commands

    async def run(self, op, vrf=0, address=0, route=(0, 0), table=0, lane=0, index=0, data=0, zero_lanes=0,
                  limit=4000, linger=True):
        """Run one command; without linger, return in the done cycle, so the next start meets it"""
        dut = self.dut
        dut.command_op.value = op
        dut.command_vrf.value = vrf
        dut.command_addr.value = address
        dut.command_route.value = route_word(route)
        dut.command_table.value = table
        dut.command_lane.value = lane
        dut.command_index.value = index
        dut.command_data.value = data
        dut.command_zero_lanes.value = zero_lanes
        dut.start.value = 1
        self.completion = None
        self.move_reads = 0
        first = self.cycle
        await self.step()
        dut.start.value = 0
        while not self.done:
            assert self.cycle - first < limit, f"{OP_NAMES[op]} not done after {limit} cycles"
            await self.step()
        if linger:
            await self.step()
        assert self.completion is not None, f"{OP_NAMES[op]} done with no completion"
        assert self.token is None and not any(self.staged), f"{OP_NAMES[op]} done before its commit"
        self.stats["commands"] += 1
        return self.completion, self.cycle - first
