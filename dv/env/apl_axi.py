"""Command, completion and register agents"""

import logging
from dataclasses import dataclass

from cocotb.triggers import RisingEdge, with_timeout
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiMaster
from pyuvm import ConfigDB, uvm_component

import apl_model as model
from apl_stream import busy_pattern

REGISTERS = {
    "ID": 0x000,
    "VERSION": 0x004,
    "BUILD_VRF_COUNT": 0x010,
    "BUILD_RESULT_DEPTH": 0x014,
    "BUILD_HOST_BUCKETS": 0x018,
    "BUILD_NEXT_HOP_DEPTH": 0x01C,
    "BUILD_ECMP_GROUPS": 0x020,
    "BUILD_ECMP_MAX_BUCKETS": 0x024,
    "BUILD_ACL_GROUPS": 0x028,
    "BUILD_ACL_BUCKETS": 0x02C,
    "BUILD_ACL_RULES": 0x030,
    "BUILD_ACL_OVERFLOW": 0x034,
    "BUILD_LATENCY": 0x038,
    "BUILD_QUEUES": 0x03C,
    "STATUS": 0x080,
    "INIT_PROGRESS": 0x084,
    "CMD_SPACE": 0x090,
    "CMD_NEXT_SEQ": 0x094,
    "CPL_COUNT": 0x098,
    "CPL_NEXT_SEQ": 0x09C,
    "IRQ_STATUS": 0x0A0,
    "IRQ_ENABLE": 0x0A4,
    "ECC_SINGLE_COUNT": 0x0B0,
    "ECC_DOUBLE_COUNT": 0x0B4,
    "ERRLOG_STATUS": 0x0B8,
    "ERRLOG_HEAD": 0x0BC,
    "ERRLOG_POP": 0x0C0,
    "EPOCH": 0x0C4,
    "ALLOC_LOST": 0x0C8,
    "MISS_ACTION": 0x0D0,
    "MISS_DATA": 0x0D4,
    "ACL_DEFAULT_ACTION": 0x0D8,
    "ACL_DEFAULT_INDEX": 0x0DC,
    "SCRUB_INTERVAL": 0x0E0,
    "ACL_RULES_USED": 0x0E4,
    "ACL_OVERFLOW_USED": 0x0E8,
    "ECC_INJECT": 0x0F0,
    "ECC_INJECT_ADDR": 0x0F4,
    "BUILD_EXT_DEPTH": 0x0F8,
    "BUILD_ANCHOR_BUCKETS": 0x0FC,
}
BLOCK_ID = 0x41504C4D
REGISTER_RESETS = {"MISS_ACTION": 1, "MISS_DATA": 0, "ACL_DEFAULT_ACTION": 0, "ACL_DEFAULT_INDEX": 0}

COMMAND_WINDOW = 0x0000
COMPLETION_WINDOW = 0x8000
DESCRIPTOR_BYTES = 128
DESCRIPTOR_BEATS = 16
COMPLETION_BYTES = 32

# Response channels of the two slave ports: valid, ready and the payload that must hold
RESPONSE_CHANNELS = {
    "s_axi B": ("s_axi_bvalid", "s_axi_bready", ("s_axi_bid", "s_axi_bresp")),
    "s_axi R": ("s_axi_rvalid", "s_axi_rready", ("s_axi_rid", "s_axi_rdata", "s_axi_rresp", "s_axi_rlast")),
    "s_axil B": ("s_axil_bvalid", "s_axil_bready", ("s_axil_bresp",)),
    "s_axil R": ("s_axil_rvalid", "s_axil_rready", ("s_axil_rdata", "s_axil_rresp")),
}

# Request transfers that the responses answer: valid, ready and the last-beat flag if any
REQUEST_TRANSFERS = {
    "axi aw": ("s_axi_awvalid", "s_axi_awready", None),
    "axi w": ("s_axi_wvalid", "s_axi_wready", "s_axi_wlast"),
    "axi ar": ("s_axi_arvalid", "s_axi_arready", None),
    "axil aw": ("s_axil_awvalid", "s_axil_awready", None),
    "axil w": ("s_axil_wvalid", "s_axil_wready", None),
    "axil ar": ("s_axil_arvalid", "s_axil_arready", None),
}
ANSWERS = {
    "s_axi B": ("axi aw", "axi w"),
    "s_axi R": ("axi ar",),
    "s_axil B": ("axil aw", "axil w"),
    "s_axil R": ("axil ar",),
}


def _put(buffer, offset, width, value):
    buffer[offset : offset + width] = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little")


def acl_action_fields(buffer, action):
    _put(buffer, 20, 1, action.action)
    _put(buffer, 21, 1, action.policer_valid | action.counter_valid << 1)
    _put(buffer, 22, 2, action.redirect)
    _put(buffer, 24, 2, action.policer)
    _put(buffer, 26, 2, action.counter)


def encode_descriptor(command):
    """128-byte descriptor of a model command"""
    buffer = bytearray(DESCRIPTOR_BYTES)
    fields = command.fields
    op = command.opcode
    _put(buffer, 0, 1, op)
    _put(buffer, 1, 1, command.flags)
    if op in (model.OP_ROUTE_INSERT, model.OP_ROUTE_REPLACE, model.OP_ROUTE_DELETE):
        _put(buffer, 16, 2, fields["vrf"])
        _put(buffer, 18, 1, fields["family"])
        _put(buffer, 19, 1, fields["length"])
        _put(buffer, 20, 2, fields.get("index", 0))
        _put(buffer, 22, 1, fields.get("kind", 0))
        _put(buffer, 32, 16, fields["prefix"])
    elif op == model.OP_NEXT_HOP_WRITE:
        _put(buffer, 16, 2, fields["index"])
        _put(buffer, 18, 1, fields["valid"])
        _put(buffer, 19, 1, fields["action"])
        _put(buffer, 20, 4, fields["data"])
    elif op == model.OP_GROUP_CREATE:
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 18, 1, fields["wide"])
        _put(buffer, 19, 1, len(fields["members"]))
        for position, member in enumerate(fields["members"]):
            _put(buffer, 32 + 2 * position, 2, member)
    elif op in (model.OP_GROUP_DELETE, model.OP_MEMBER_ADD, model.OP_MEMBER_REMOVE):
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 20, 2, fields.get("member", 0))
    elif op == model.OP_MEMBER_SWAP:
        _put(buffer, 16, 2, fields["group"])
        _put(buffer, 20, 2, fields["old_member"])
        _put(buffer, 22, 2, fields["new_member"])
    elif op == model.OP_RULE_INSERT:
        _put(buffer, 16, 2, fields["rule_id"])
        _put(buffer, 18, 2, fields["priority"])
        acl_action_fields(buffer, fields["action"])
        _put(buffer, 32, 40, fields["value"])
        _put(buffer, 72, 40, fields["mask"])
    elif op == model.OP_RULE_DELETE:
        _put(buffer, 16, 2, fields["rule_id"])
    elif op == model.OP_GROUP_PATTERN:
        _put(buffer, 16, 1, fields["group"])
        _put(buffer, 32, 40, fields["pattern"])
    elif op == model.OP_RANGE_WRITE:
        _put(buffer, 16, 1, fields["field"])
        _put(buffer, 17, 1, fields["entry"])
        _put(buffer, 18, 1, fields["valid"])
        _put(buffer, 20, 2, fields["boundary"])
        _put(buffer, 22, 2, fields["labels"])
    elif op == model.OP_RANGE_SWAP:
        _put(buffer, 16, 1, fields["field"])
    elif op in (model.OP_AUDIT_READ, model.OP_AUDIT_WRITE, model.OP_AUDIT_REPAIR):
        _put(buffer, 16, 1, fields["table"])
        _put(buffer, 17, 1, fields["lane"])
        _put(buffer, 20, 4, fields["address"])
        _put(buffer, 32, 16, fields.get("data", 0))
    return bytes(buffer)


@dataclass
class Completion:
    seq: int
    opcode: int
    status: int
    ecc: int
    data: int
    reserved: int

    @classmethod
    def decode(cls, record):
        value = int.from_bytes(record, "little")
        return cls(
            seq=value & 0xFFFF,
            opcode=(value >> 16) & 0xFF,
            status=(value >> 24) & 0xF,
            ecc=(value >> 28) & 0x3,
            data=value >> 128,
            reserved=(value >> 30) & ((1 << 98) - 1),
        )


class PortAbsent(Exception):
    """A port gave no response within the probe time"""


class RegisterAgent(uvm_component):
    """AXI4-Lite master on s_axil, with register names"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        bus = AxiLiteBus.from_prefix(self.dut, "s_axil")
        self.master = AxiLiteMaster(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)
        self.present = None

    def set_backpressure(self, rng, fraction, mean_run=3):
        """Offer addresses and data, and take responses, on about fraction of the cycles"""
        pause_channels(rng, fraction, mean_run, self.master.write_if, self.master.read_if)

    async def read(self, name):
        return await self.master.read_dword(REGISTERS[name])

    async def write(self, name, value):
        await self.master.write_dword(REGISTERS[name], value)

    async def probe(self, cycles=200):
        """Read ID within a bounded time; the port counts as absent otherwise"""
        try:
            value = await with_timeout(self.read("ID"), self._cycles_ns(cycles), "ns")
        except Exception as error:  # noqa: BLE001
            self.present = False
            raise PortAbsent(f"s_axil gave no read response in {cycles} cycles") from error
        self.present = value == BLOCK_ID
        if not self.present:
            raise PortAbsent(f"s_axil ID reads {value:#010x}, not {BLOCK_ID:#010x}")
        return value

    def _cycles_ns(self, cycles):
        return cycles * ConfigDB().get(self, "", "clock_ps") / 1000


class CommandAgent(uvm_component):
    """AXI4 master on s_axi that pushes descriptors and pops completion records"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        bus = AxiBus.from_prefix(self.dut, "s_axi")
        self.master = AxiMaster(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        for interface in (self.master.write_if, self.master.read_if):
            interface.log.setLevel(logging.WARNING)
        self.split = None

    def set_backpressure(self, rng, fraction, mean_run=3):
        """Offer addresses and data, and take responses, on about fraction of the cycles"""
        pause_channels(rng, fraction, mean_run, self.master.write_if, self.master.read_if)

    async def push(self, command):
        """Write one descriptor as a single 16-beat burst and return the write response"""
        if self.split is not None:
            return await self.push_pieces(command, self.split)
        response = await self.master.write(COMMAND_WINDOW, encode_descriptor(command), size=3)
        return response.resp

    async def push_pieces(self, command, rng):
        """Write one descriptor in bursts of random length and order, skipping zero beats, rewriting
        some beats in part so that the strobes must keep their other bytes, with the beat at 0x78
        last. Returns the worst write response."""
        descriptor = encode_descriptor(command)
        beats = [beat for beat in range(DESCRIPTOR_BEATS - 1) if any(descriptor[8 * beat : 8 * beat + 8])]
        pieces = []
        while beats:
            run = 1
            while run < len(beats) and beats[run] == beats[0] + run and rng.random() < 0.6:
                run += 1
            pieces.append((8 * beats[0], 8 * run))
            beats = beats[run:]
        written = [start // 8 + index for start, length in pieces for index in range(length // 8)]
        rng.shuffle(pieces)
        pieces += [(8 * beat, rng.randint(1, 7)) for beat in written if rng.random() < 0.3]
        pieces.append((8 * (DESCRIPTOR_BEATS - 1), 8))
        worst = 0
        for start, length in pieces:
            response = await self.master.write(COMMAND_WINDOW + start, descriptor[start : start + length], size=3)
            worst = max(worst, response.resp)
        return worst

    async def pop(self):
        """Read the oldest completion record, with the read response"""
        response = await self.master.read(COMPLETION_WINDOW, COMPLETION_BYTES, size=3)
        return Completion.decode(bytes(response.data)), response.resp


def pause_channels(rng, fraction, mean_run, write_if, read_if):
    channels = (write_if.aw_channel, write_if.w_channel, write_if.b_channel, read_if.ar_channel, read_if.r_channel)
    for channel in channels:
        channel.set_pause_generator(busy_pattern(rng, fraction, mean_run))


class ResponseChecker(uvm_component):
    """Checks the responses of s_axi and s_axil: valid and payload held until taken, and each one
    after the transfers it answers, with the AXI4-Lite write response in its specified cycle"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.scoreboard = None
        self.channels = {
            name: (
                getattr(self.dut, valid),
                getattr(self.dut, ready),
                [getattr(self.dut, signal) for signal in payload],
            )
            for name, (valid, ready, payload) in RESPONSE_CHANNELS.items()
        }
        self.transfers = {
            name: tuple(None if signal is None else getattr(self.dut, signal) for signal in signals)
            for name, signals in REQUEST_TRANSFERS.items()
        }
        self.stalls = {name: 0 for name in self.channels}
        self.taken = {name: 0 for name in self.channels}
        self.violations = 0
        self.lite_on_time = 0

    async def run_phase(self):
        edge = RisingEdge(self.dut.clk)
        cycle = 0
        while True:
            held = {}
            first = {}
            requests = {name: [] for name in self.transfers}
            lite_write_taken = None
            await edge
            cycle += 1
            while int(self.dut.rst_n.value):

                # Record the request transfers of this cycle
                for name, (valid, ready, last) in self.transfers.items():
                    if int(valid.value) and int(ready.value) and (last is None or int(last.value)):
                        requests[name].append(cycle)

                # Check each response channel against the cycle before and its request
                for name, (valid, ready, payload) in self.channels.items():
                    shown = int(valid.value)
                    before = held.pop(name, None)
                    values = tuple(int(signal.value) for signal in payload) if shown else None
                    if before is not None and values != before:
                        seen = "valid low" if values is None else f"payload {values}"
                        self.report(f"{name}: stalled with payload {before}, then {seen} before ready")
                    if not shown:
                        continue
                    first.setdefault(name, cycle)
                    if not int(ready.value):
                        self.stalls[name] += 1
                        held[name] = values
                        continue
                    self.taken[name] += 1
                    if name == "s_axi R" and not values[-1]:
                        continue
                    lite_write_taken = self.answered(name, first.pop(name), requests, lite_write_taken, cycle)
                await edge
                cycle += 1

    def answered(self, name, first_valid, requests, lite_write_taken, cycle):
        """Match a response with its request transfers; returns the cycle of the last s_axil B"""
        sources = ANSWERS[name]
        if any(not requests[source] for source in sources):
            self.report(f"{name}: response in cycle {first_valid} with no {' and '.join(sources)} transfer before it")
            return lite_write_taken
        after = max(requests[source].pop(0) for source in sources)
        if first_valid <= after:
            self.report(
                f"{name}: response valid in cycle {first_valid}, not after its request transfers in cycle {after}"
            )
        if name != "s_axil B":
            return lite_write_taken

        # A register write is applied in the cycle after its later transfer and answered in the next
        free = lite_write_taken is None or lite_write_taken <= after
        if first_valid < after + 2 or (free and first_valid != after + 2):
            self.report(
                f"{name}: bvalid first high in cycle {first_valid}, expected {after + 2} (the later of AW and W + 2)"
            )
        elif free:
            self.lite_on_time += 1
        return cycle

    def report(self, text):
        self.violations += 1
        if self.scoreboard is not None:
            self.scoreboard.error(text)
        else:
            self.logger.error(text)

    def summary(self):
        taken = ", ".join(
            f"{name} {self.taken[name]} taken and {self.stalls[name]} stalled cycles" for name in self.channels
        )
        return f"{taken}, {self.lite_on_time} s_axil write responses checked for their cycle"
