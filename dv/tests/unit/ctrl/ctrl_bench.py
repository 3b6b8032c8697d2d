"""Control unit test bench"""

import logging
import os
import random
import re
import warnings
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiMaster

REPO = Path(__file__).resolve().parents[4]

# cocotbext-axi 0.1.28 still uses calls that cocotb 2.1 deprecates
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")
CLOCK_NS = 2.78

# Build figures from the specification
BUILD = os.environ.get("APL_BUILD", "small")
BUILDS = {
    "small": {
        "vrf_count": 2,
        "result_depth": 512,
        "host_buckets": 16,
        "next_hop_depth": 256,
        "ecmp_groups": 16,
        "ecmp_max_buckets": 64,
        "acl_groups": 2,
        "acl_buckets": 8,
        "acl_rules": 64,
        "acl_overflow": 8,
        "node_depth": [64] * 14,
        "ext_depth": 64,
        "anchor_buckets": 16,
        "init_depth": 1024,
    },
    "default": {
        "vrf_count": 256,
        "result_depth": 262144,
        "host_buckets": 2048,
        "next_hop_depth": 65536,
        "ecmp_groups": 4096,
        "ecmp_max_buckets": 256,
        "acl_groups": 8,
        "acl_buckets": 512,
        "acl_rules": 8192,
        "acl_overflow": 128,
        "node_depth": [16384] * 4 + [131072, 32768] + [16384] * 4 + [32768] + [16384] * 3,
        "ext_depth": 4096,
        "anchor_buckets": 2048,
        "init_depth": 262144,
    },
}
PARAMS = BUILDS[BUILD]

# The long-prefix extension adds three cycles to the lookup
LOOKUP_LATENCY = 44 if PARAMS["ext_depth"] else 41

COMMAND_QUEUE_DEPTH = 32
COMPLETION_QUEUE_DEPTH = 64
ERROR_LOG_DEPTH = 16
ERROR_EVENTS = 6
DESCRIPTOR_BYTES = 128
COMPLETION_BYTES = 32
CPL_WINDOW = 0x8000
EPOCHS = 4
TABLE_NONE = 63
ENGINE_DISPATCHER, ENGINE_ROUTE, ENGINE_ECMP, ENGINE_ACL = range(4)
ENGINE_NAMES = {ENGINE_ROUTE: "route", ENGINE_ECMP: "ecmp", ENGINE_ACL: "acl"}

STATUS_OK = 0
STATUS_BAD_COMMAND = 7


def parse_header(path=REPO / "sw" / "apl_regs.h"):
    """Numeric and single-bit #defines of the register header"""
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(APL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
        match = re.match(r"#define\s+(APL_\w+)\s+\(1u << (\d+)\)\s*$", line)
        if match:
            values[match.group(1)] = 1 << int(match.group(2))
    return values


HEADER = parse_header()


def opcode_values():
    return {name[len("APL_OP_"):]: value for name, value in HEADER.items() if name.startswith("APL_OP_")}


OPCODES = opcode_values()


# Descriptor and completion layouts
def descriptor(opcode, fields=(), seq=0):
    """128-byte descriptor with little-endian fields given as (offset, size, value)"""
    data = bytearray(DESCRIPTOR_BYTES)
    data[0] = opcode
    data[2:4] = seq.to_bytes(2, "little")
    for offset, size, value in fields:
        data[offset : offset + size] = value.to_bytes(size, "little")
    return bytes(data)


def completion_word(seq, opcode, status, ecc=0, data=0):
    return seq | (opcode << 16) | (status << 24) | (ecc << 28) | (data << 128)


def unpack_completion(raw):
    word = int.from_bytes(raw, "little")
    return {
        "seq": word & 0xFFFF,
        "opcode": (word >> 16) & 0xFF,
        "status": (word >> 24) & 0xF,
        "ecc": (word >> 28) & 0x3,
        "reserved": (word >> 30) & ((1 << 98) - 1),
        "data": word >> 128,
    }


# Table facts for audits, from the specification
def table_facts(table):
    """(present, owner, depth, lanes, flop) of a table id in this build"""
    p = PARAMS
    vrfs = p["vrf_count"]
    if table == 0:
        return True, ENGINE_ROUTE, vrfs * 512, 1, False
    if table == 1:
        return True, ENGINE_ROUTE, vrfs * 2, 1, False
    if table == 2:
        return True, ENGINE_ROUTE, vrfs * 32, 1, False
    if 3 <= table <= 16:
        return True, ENGINE_ROUTE, p["node_depth"][table - 3], 1, False
    if table == 17:
        return True, ENGINE_ROUTE, p["result_depth"], 1, False
    if table in (18, 19):
        return True, ENGINE_ROUTE, p["host_buckets"], 5, False
    if table == 20:
        return True, ENGINE_ECMP, p["ecmp_groups"], 1, False
    if table == 21:
        return True, ENGINE_ECMP, (p["ecmp_groups"] + 8) * 32, 1, False
    if table == 22:
        return True, ENGINE_ECMP, p["next_hop_depth"], 1, False
    if table == 23:
        return True, ENGINE_ACL, p["acl_rules"], 1, False
    if 24 <= table < 24 + 2 * p["acl_groups"]:
        return True, ENGINE_ACL, p["acl_buckets"], 21, False
    if table in (40, 41):
        return True, ENGINE_ACL, 64, 1, True
    if table == 42:
        return True, ENGINE_ACL, p["acl_overflow"], 6, True
    if table == 43:
        return True, ENGINE_ROUTE, 8, 2, True
    if p["ext_depth"] and table in (44, 45):
        return True, ENGINE_ROUTE, p["anchor_buckets"], 6, False
    if p["ext_depth"] and table == 46:
        return True, ENGINE_ROUTE, 8, 2, True
    if p["ext_depth"] and 47 <= table <= 61:
        return True, ENGINE_ROUTE, p["ext_depth"], 1, False
    return False, ENGINE_DISPATCHER, 0, 0, False


def expected_dispatch(data):
    """(engine, bad) for a descriptor, from the opcode and field rules of the specification"""
    p = PARAMS
    op = data[0]

    def u8(offset):
        return data[offset]

    def u16(offset):
        return int.from_bytes(data[offset : offset + 2], "little")

    def u32(offset):
        return int.from_bytes(data[offset : offset + 4], "little")

    ops = OPCODES
    if op in (ops["NOP"], ops["FENCE"]):
        return ENGINE_DISPATCHER, False
    if op in (ops["ROUTE_INSERT"], ops["ROUTE_REPLACE"], ops["ROUTE_DELETE"]):
        family = u8(18) & 1
        bad = u16(16) >= p["vrf_count"] or u8(19) > (128 if family else 32)
        if op != ops["ROUTE_DELETE"]:
            limit = p["ecmp_groups"] if u8(22) & 1 else p["next_hop_depth"]
            bad = bad or u16(20) >= limit
        return ENGINE_ROUTE, bad
    if op == ops["NEXT_HOP_WRITE"]:
        return ENGINE_ECMP, u16(16) >= p["next_hop_depth"] or u8(19) > 2
    if op == ops["GROUP_CREATE"]:
        count = u8(19)
        bad = u16(16) >= p["ecmp_groups"] or (u8(18) & 1 and p["ecmp_max_buckets"] == 64)
        bad = bad or count == 0 or count > 48
        bad = bad or any(u16(32 + 2 * i) >= p["next_hop_depth"] for i in range(min(count, 48)))
        return ENGINE_ECMP, bad
    if op == ops["GROUP_DELETE"]:
        return ENGINE_ECMP, u16(16) >= p["ecmp_groups"]
    if op in (ops["MEMBER_ADD"], ops["MEMBER_REMOVE"]):
        return ENGINE_ECMP, u16(16) >= p["ecmp_groups"] or u16(20) >= p["next_hop_depth"]
    if op == ops["MEMBER_SWAP"]:
        bad = u16(16) >= p["ecmp_groups"] or u16(20) >= p["next_hop_depth"]
        return ENGINE_ECMP, bad or u16(22) >= p["next_hop_depth"]
    if op == ops["RULE_INSERT"]:
        bad = u16(16) >= p["acl_rules"] or u8(20) > 3
        bad = bad or (u8(20) == 2 and u16(22) >= p["next_hop_depth"])
        return ENGINE_ACL, bad or u16(24) >= 4096 or u16(26) >= 16384
    if op == ops["RULE_DELETE"]:
        return ENGINE_ACL, u16(16) >= p["acl_rules"]
    if op == ops["GROUP_PATTERN"]:
        return ENGINE_ACL, u8(16) >= p["acl_groups"]
    if op == ops["RANGE_WRITE"]:
        return ENGINE_ACL, u8(16) > 1 or u8(17) > 63
    if op == ops["RANGE_SWAP"]:
        return ENGINE_ACL, u8(16) > 1
    if op in (ops["AUDIT_READ"], ops["AUDIT_WRITE"], ops["AUDIT_REPAIR"]):
        present, owner, depth, lanes, flop = table_facts(u8(16))
        bad = not present or u32(20) >= depth or u8(17) >= lanes
        if op != ops["AUDIT_READ"]:
            bad = bad or flop
        return owner, bad
    return ENGINE_DISPATCHER, True


class Watchdog:
    """Fails the test once a cycle budget is spent"""

    def __init__(self, limit):
        self.limit = limit

    def check(self, cycle):
        assert cycle <= self.limit, f"watchdog: test still running after {self.limit} cycles"


class EngineStub:
    """Stands in for one update engine on its command and commit ports"""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.name = ENGINE_NAMES[index + 1]
        self.ready_rate = 1.0
        self.capacity = 2
        self.delay = lambda seq: 0
        self.commits = None
        self.jobs = deque()
        self.received = []
        self.accepted = []
        self.granted = []

    def reset(self):
        self.jobs.clear()

    def plan(self, seq, data):
        """Commits of one command, each (table, unlinks, last, frees, status)"""
        if self.commits is not None:
            return self.commits(seq, data)
        return [(TABLE_NONE, 0, 1, [], STATUS_OK)]

    def drive(self):
        dut = self.bench.dut
        cycle = self.bench.cycle
        i = self.index
        ready = len(self.jobs) < self.capacity and self.bench.rng.random() < self.ready_rate
        self.bench.set_bit(dut.command_ready, i, ready)
        free_valid = request = 0
        table = unlinks = last = 0
        free = record = 0
        if self.jobs and cycle >= self.jobs[0]["ready_at"]:
            job = self.jobs[0]
            commit = job["commits"][0]
            if commit["frees"]:
                free_valid = 1
                free = commit["frees"][0]
            else:
                request = 1
                table, unlinks, last = commit["table"], commit["unlinks"], commit["last"]
                record = completion_word(job["seq"], job["opcode"], commit["status"])
        self.bench.set_bit(dut.engine_free_valid, i, free_valid)
        self.bench.set_field(dut.engine_free, i, 28, free)
        self.bench.set_bit(dut.req_valid, i, request)
        self.bench.set_field(dut.req_table, i, 6, table)
        self.bench.set_bit(dut.req_unlinks, i, unlinks)
        self.bench.set_bit(dut.req_last, i, last)
        self.bench.set_field(dut.req_completion, i, 256, record)

    def sample(self):
        dut = self.bench.dut
        i = self.index
        cycle = self.bench.cycle
        if self.bench.get_bit(dut.command_valid, i) and self.bench.get_bit(dut.command_ready, i):
            data = int(dut.command_descriptor.value).to_bytes(128, "little")
            seq = self.bench.get_field(dut.command_seq, i, 16)
            self.received.append((seq, data))
            self.accepted.append(cycle)
            commits = [
                {"table": t, "unlinks": u, "last": l, "frees": list(f), "status": s}
                for t, u, l, f, s in self.plan(seq, data)
            ]
            self.jobs.append(
                {"seq": seq, "opcode": data[0], "ready_at": cycle + self.delay(seq), "commits": commits}
            )
        if self.bench.get_bit(dut.engine_free_valid, i) and self.bench.get_bit(dut.engine_free_ready, i):
            self.jobs[0]["commits"][0]["frees"].pop(0)
        if self.bench.get_bit(dut.req_valid, i) and self.bench.get_bit(dut.req_ready, i):
            job = self.jobs[0]
            commit = job["commits"].pop(0)
            self.granted.append((cycle, job["seq"], commit["table"]))
            if not job["commits"]:
                self.jobs.popleft()


class CtrlBench:
    """Drives the control unit cycle by cycle with stand-ins around it"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.watchdog = Watchdog(200000)
        self.engines = [EngineStub(self, index) for index in range(3)]
        self.token_rate = 1.0
        self.free_ready_rate = 1.0
        self.epoch = 0
        self.tokens = []
        self.frees = []
        self.irq_cycles = 0
        self.posts = []
        self.reset_value = 0
        self.released = None
        self.cycle0 = None
        self.events = defaultdict(list)
        self.wait_cycles = 0

        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False
        )
        for master in (self.axi.write_if, self.axi.read_if, self.axil.write_if, self.axil.read_if):
            master.log.setLevel(logging.WARNING)

    # Bit and field access on packed ports
    @staticmethod
    def get_bit(signal, index):
        return (int(signal.value) >> index) & 1

    @staticmethod
    def get_field(signal, index, width):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    def set_bit(self, signal, index, value):
        self.set_field(signal, index, 1, int(bool(value)))

    def set_field(self, signal, index, width, value):
        key = signal._name
        current = self.shadow.get(key, 0)
        mask = ((1 << width) - 1) << (index * width)
        current = (current & ~mask) | ((value << (index * width)) & mask)
        self.shadow[key] = current

    def flush(self):
        for key, value in self.shadow.items():
            getattr(self.dut, key).value = value

    async def start(self):
        """Drive every input to its idle value and start the clock"""
        dut = self.dut
        self.shadow = {}
        dut.rst_n.value = 0
        idle = {
            "init_done": 0,
            "token_taken": 0,
            "epoch_current": 0,
            "epoch_busy": 0,
            "free_ready": 1,
            "epoch_can_advance": 1,
            "frees_pending": 0,
            "deferred_level": 0,
            "error_event": 0,
            "error_table": 0,
            "free_count": 0,
            "alloc_lost": 0,
            "ecc_inject_done": 0,
            "ecc_inject_skipped": 0,
            "command_ready": 0,
            "engine_free_valid": 0,
            "engine_free": 0,
            "req_valid": 0,
            "req_table": 0,
            "req_unlinks": 0,
            "req_last": 0,
            "req_completion": 0,
        }
        for name, value in idle.items():
            getattr(dut, name).value = value
        self.inputs = dict(idle)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self.clock_loop())

    async def clock_loop(self):
        while True:
            await self.step()

    def set_input(self, name, value):
        self.inputs[name] = value

    async def reset(self, cycles=5):
        """Assert reset at the next falling edge and release it cycles later

        Returns just after the release, before the rising edge that starts cycle 0, so the
        caller can offer a transfer in cycle 0.
        """
        self.log.info(f"cycle {self.cycle}: reset for {cycles} cycles")
        self.reset_value = 0
        self.released = Event()
        for engine in self.engines:
            engine.reset()
        self.epoch = 0
        self.inputs["init_done"] = 0
        await self.run(cycles)
        self.reset_value = 1
        await self.released.wait()
        await Timer(0.1, unit="ns")
        self.log.info(f"cycle {self.cycle}: reset released, cycle 0 is bench cycle {self.cycle0}")

    async def init(self, cycles=20):
        """Keep init_done low for some cycles, then raise it"""
        await self.run(cycles)
        self.inputs["init_done"] = 1
        await self.run(1)
        self.log.info(f"cycle {self.cycle}: init done")

    # One cycle: drive after the falling edge, sample before the rising edge
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.watchdog.check(self.cycle)
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=5000, what="condition"):
        """Evaluate the condition on the settled values of each cycle, return its value"""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            value = condition()
            if value:
                await RisingEdge(self.dut.clk)
                return value
        raise AssertionError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    def drive(self):
        dut = self.dut
        if int(dut.rst_n.value) != self.reset_value:
            dut.rst_n.value = self.reset_value
            if self.reset_value:
                self.cycle0 = self.cycle + 1
                self.released.set()
        self.shadow = {}
        for name, value in self.inputs.items():
            self.shadow[name] = value
        for engine in self.engines:
            engine.drive()
        request = int(dut.token_request.value)
        take = request and self.rng.random() < self.token_rate
        self.shadow["token_taken"] = int(take)
        if self.free_ready_rate >= 1.0:
            self.shadow["free_ready"] = 1
        else:
            self.shadow["free_ready"] = int(self.rng.random() < self.free_ready_rate)
        self.shadow["epoch_current"] = self.epoch
        self.flush()

    def sample(self):
        dut = self.dut
        if not int(dut.rst_n.value):
            return
        for engine in self.engines:
            engine.sample()
        if int(dut.token_request.value) and int(dut.token_taken.value):
            assert int(dut.token_valid.value), "token requested without its valid bit"
            table = int(dut.token_table.value)
            advance = int(dut.token_advance.value)
            self.tokens.append((self.cycle, table, advance))
            if advance:
                self.epoch = (self.epoch + 1) % EPOCHS
        if int(dut.free_valid.value) and int(dut.free_ready.value):
            self.frees.append((self.cycle, int(dut.free.value), int(dut.free_epoch.value)))
        if int(dut.irq.value):
            self.irq_cycles += 1
        control = dut.u_control
        if int(control.post_valid.value) and int(control.post_ready.value):
            self.posts.append((self.cycle, int(control.post_record.value) & 0xFFFF))
        for name, valid, ready in (
            ("aw", dut.s_axi_awvalid, dut.s_axi_awready),
            ("w", dut.s_axi_wvalid, dut.s_axi_wready),
            ("ar", dut.s_axi_arvalid, dut.s_axi_arready),
            ("axil_aw", dut.s_axil_awvalid, dut.s_axil_awready),
            ("axil_w", dut.s_axil_wvalid, dut.s_axil_wready),
            ("axil_ar", dut.s_axil_arvalid, dut.s_axil_arready),
        ):
            if int(valid.value) and int(ready.value):
                self.events[name].append(self.cycle)
        if int(dut.s_axi_wvalid.value) and not int(dut.s_axi_wready.value):
            self.wait_cycles += 1

    # Command window
    async def push(self, data, split=None, awid=0):
        """Write one descriptor, in bursts that end at the given byte offsets"""
        bounds = split or [DESCRIPTOR_BYTES]
        start = 0
        for end in bounds:
            response = await self.axi.write(start, data[start:end], awid=awid)
            assert int(response.resp) == 0, f"descriptor write at {start:#x} answered {response.resp}"
            start = end

    def completion_count(self):
        return int(self.dut.u_control.completion_count.value)

    async def read_completions(self, count):
        """Read and pop count records, each in one 4-beat burst"""
        records = []
        for _ in range(count):
            response = await self.axi.read(CPL_WINDOW, COMPLETION_BYTES)
            assert int(response.resp) == 0, f"completion read answered {response.resp}"
            records.append(unpack_completion(response.data))
        return records

    async def reg_read(self, offset):
        response = await self.axil.read(offset, 4)
        assert int(response.resp) == 0, f"register {offset:#x} read answered {response.resp}"
        return int.from_bytes(response.data, "little")

    async def reg_write(self, offset, value, strobes=0xF):
        data = value.to_bytes(4, "little")
        if strobes == 0xF:
            response = await self.axil.write(offset, data)
        else:
            # Write only the strobed bytes, as one transfer with a partial strobe
            low = (strobes & -strobes).bit_length() - 1
            high = strobes.bit_length()
            response = await self.axil.write(offset + low, data[low:high])
        assert int(response.resp) == 0, f"register {offset:#x} write answered {response.resp}"

    async def poll(self, offset, expected, limit=2000):
        for _ in range(limit // 10):
            if await self.reg_read(offset) == expected:
                return
        raise AssertionError(f"register {offset:#x} never read {expected:#x}")
