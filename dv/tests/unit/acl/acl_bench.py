"""ACL lookup testbench: drives keys, tokens and maintenance requests cycle by cycle"""

import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import acl_lookup_model as model
import apl_model

CLOCK_NS = 10
# From the key in cycle 2 to the result in the next-hop read cycle, 36 plus three more where the
# build has the long-prefix extension
RESULT_DELAY = 34 + (3 if apl_model.BUILDS[os.environ.get("APL_BUILD", "small")].ext_depth else 0)
MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
SOURCE_LOOKUP, SOURCE_MAINT, SOURCE_SCRUB = 0, 1, 2
ERROR_BITS = 24
# Cycles one test may run before the watchdog fails it
CYCLE_LIMIT = 40000

BUILDS = {
    "small": {"groups": 2, "buckets": 8, "rules": 64, "overflow": 8},
    "scale16": {"groups": 8, "buckets": 32, "rules": 512, "overflow": 8},
}


@dataclass
class Expected:
    key: int
    outcome: model.Outcome
    ecc: bool
    entered: int


@dataclass
class Request:
    port: int
    op: int
    address: int
    data: int
    tag: int
    slice: int = 0
    response: object = None
    granted: int = 0
    answered: int = 0


class AclBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.build = os.environ.get("APL_ACL_BUILD", "small")
        self.geometry = BUILDS[self.build]
        self.groups = self.geometry["groups"]
        self.tables = 2 * self.groups
        self.buckets = self.geometry["buckets"]
        self.rule_port = self.tables
        self.overflow_port = self.tables + 1
        self.rng = random.Random(seed)
        self.default_action = model.Action(model.REDIRECT, redirect=0x1234, counter=7, counter_valid=1)
        self.stimulus = deque()
        self.pipeline = deque()
        self.requests = deque()
        self.in_flight = None
        self.next_tag = 0
        self.cycle = 0
        self.reset_cycles = 0
        self.errors = []
        self.checked = 0
        self.hits = 0
        self.ecc_results = 0
        self.clear_model()

    def clear_model(self):
        """Table contents after reset and the init sweep"""
        self.patterns = [0] * self.groups
        self.visible = []
        self.actions = {}
        self.buckets_image = {
            (table, index): [None] * model.SLOTS
            for table in range(self.tables)
            for index in range(self.buckets)
        }
        self.overflow_image = [None] * self.geometry["overflow"]
        self.corrupt = set()

    # Start-up

    @classmethod
    async def start(cls, dut, seed):
        bench = cls(dut, seed)
        bench._drive_idle()
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await FallingEdge(dut.clk)
        dut.reset_held.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(bench._cycle_loop())
        await bench.wait_init()
        bench.log.info(f"{bench.build} build, {bench.groups} groups, seed {seed}")
        return bench

    async def wait_init(self):
        while not int(self.dut.init_done.value):
            await FallingEdge(self.dut.clk)
        self.log.info(f"init done at cycle {self.cycle}")

    def _drive_idle(self):
        dut = self.dut
        dut.key_valid.value = 0
        dut.key.value = 0
        dut.token_valid.value = 0
        dut.token_table.value = 63
        dut.token_advance.value = 0
        dut.default_action.value = self.default_action.pack()
        dut.maint_select.value = 0
        dut.maint_req_valid.value = 0
        dut.maint_req_op.value = 0
        dut.maint_req_addr.value = 0
        dut.maint_req_data.value = 0
        dut.maint_req_tag.value = 0
        dut.pattern_write_valid.value = 0
        dut.pattern_write_group.value = 0
        dut.pattern_write_value.value = 0
        dut.inject_valid.value = 0
        dut.inject_flip_count.value = 0
        dut.inject_lane.value = 0
        dut.inject_table.value = 63
        dut.inject_addr.value = 0
        dut.scrub_interval.value = 0

    # Stimulus

    def lookup(self, key):
        self.stimulus.append(("lookup", key))

    def token(self, table, on_token=None):
        self.stimulus.append(("token", table, on_token))

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.stimulus.append(("idle",))

    def maint(self, port, op, address, data=0, slice_index=0):
        request = Request(port, op, address, data, self.next_tag, slice_index)
        self.next_tag = (self.next_tag + 1) % 256
        self.requests.append(request)
        return request

    async def settle(self):
        """Wait until every stimulus, request and lookup has finished"""
        while self.stimulus or self.requests or self.in_flight or self.pipeline:
            await FallingEdge(self.dut.clk)

    async def reset(self, cycles):
        self.reset_cycles = cycles
        while self.reset_cycles:
            await FallingEdge(self.dut.clk)

    # Table writes through the maintenance ports

    async def write_pattern(self, group, pattern):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.pattern_write_valid.value = 1
        dut.pattern_write_group.value = group
        dut.pattern_write_value.value = pattern
        await FallingEdge(dut.clk)
        dut.pattern_write_valid.value = 0
        self.patterns[group] = pattern

    def home(self, group, table, value):
        return model.home_bucket(table, value, self.patterns[group], self.buckets)

    def requests_of(self, port, op, address, data=0):
        """One request, or one per slot on a bucket table, whose port takes a slot at a time"""
        if port >= self.rule_port:
            return [self.maint(port, op, address, data)]
        mask = (1 << model.SLOT_BITS) - 1
        return [
            self.maint(port, op, address, data >> (model.SLOT_BITS * index) & mask, index)
            for index in range(model.SLOTS)
        ]

    async def write_word(self, port, address, data):
        """Plain write, for words no lookup can reach yet"""
        for request in self.requests_of(port, MAINT_WRITE, address, data):
            while request.response is None:
                await FallingEdge(self.dut.clk)

    async def commit_word(self, port, table_id, address, data, on_token=None):
        """Stage a word and send the token that writes it"""
        for request in self.requests_of(port, MAINT_STAGE, address, data):
            while request.response is None:
                await FallingEdge(self.dut.clk)
        assert int(self.dut.maint_staged.value) >> port & 1, "word not staged"
        self.token(table_id, on_token)

        # Wait for the write, because the bank stages one word at a time
        while int(self.dut.maint_staged.value) >> port & 1:
            await FallingEdge(self.dut.clk)

    async def read_word(self, port, address):
        data = 0
        ecc = 0
        for request in self.requests_of(port, MAINT_READ, address):
            while request.response is None:
                await FallingEdge(self.dut.clk)
            data |= request.response[0] << (model.SLOT_BITS * request.slice)
            ecc = max(ecc, request.response[1])
        return data, ecc

    def bucket_port_table(self, group, table):
        return 2 * group + table

    async def place(self, rule, action, group, table, slot, commit=True):
        """Put a rule in its home bucket of one table of a group"""
        port = self.bucket_port_table(group, table)
        index = self.home(group, table, rule.value)
        image = list(self.buckets_image[(port, index)])
        image[slot] = rule
        location = slot | index << 2 | table << 11 | group << 12
        await self.write_word(self.rule_port, rule.rule_id, model.rule_word(action, location))
        self.actions[rule.rule_id] = action

        def show():
            self.buckets_image[(port, index)] = image
            self._refresh()

        if commit:
            await self.commit_word(port, model.TABLE_BUCKET0 + port, index, model.bucket_word(image), show)
        else:
            await self.write_word(port, index, model.bucket_word(image))
            show()
        return port, index

    async def place_overflow(self, rule, action, entry, commit=True):
        location = entry | 1 << 15
        await self.write_word(self.rule_port, rule.rule_id, model.rule_word(action, location))
        self.actions[rule.rule_id] = action

        def show():
            self.overflow_image[entry] = rule
            self._refresh()

        if commit:
            await self.commit_word(self.overflow_port, model.TABLE_OVERFLOW, entry, model.slot_word(rule), show)
        else:
            await self.write_word(self.overflow_port, entry, model.slot_word(rule))
            show()

    def _refresh(self):
        """Rebuild the rule list that lookups see from the table images"""
        rules = {}
        for slots in self.buckets_image.values():
            for rule in slots:
                if rule is not None:
                    rules[(rule.rule_id, rule.prio, rule.mask, rule.value)] = rule
        for rule in self.overflow_image:
            if rule is not None:
                rules[(rule.rule_id, rule.prio, rule.mask, rule.value)] = rule
        self.visible = list(rules.values())

    # Expected results

    def expect(self, key):
        outcome = model.resolve(self.visible, self.actions, key, self.default_action)
        ecc = False
        for group in range(self.groups):
            for table in range(2):
                port = self.bucket_port_table(group, table)
                if (port, self.home(group, table, key)) in self.corrupt:
                    ecc = True
        if outcome.hit and (self.rule_port, outcome.rule_id) in self.corrupt:
            ecc = True
        return ecc, outcome

    # Cycle loop

    def _drive_maint(self):
        dut = self.dut
        if self.in_flight is None and self.requests:
            request = self.requests[0]
            dut.maint_select.value = request.port
            dut.maint_req_valid.value = 1
            dut.maint_req_op.value = request.op
            dut.maint_req_addr.value = request.address
            dut.maint_req_slice.value = request.slice
            dut.maint_req_data.value = request.data
            dut.maint_req_tag.value = request.tag
        else:
            # Fill the idle request fields with noise, because only valid qualifies them
            dut.maint_req_valid.value = 0
            dut.maint_req_op.value = self.rng.randrange(3)
            dut.maint_req_addr.value = self.rng.getrandbits(16)
            dut.maint_req_slice.value = self.rng.getrandbits(2)
            dut.maint_req_data.value = self.rng.getrandbits(model.BUCKET_WORD_BITS)
            dut.maint_req_tag.value = self.rng.getrandbits(8)
            if self.in_flight is not None:
                dut.maint_select.value = self.in_flight.port

    def _sample_maint(self):
        dut = self.dut
        if self.in_flight is not None:
            if int(dut.maint_rsp_valid.value) >> self.in_flight.port & 1:
                tag = int(dut.maint_rsp_tag.value)
                op = int(dut.maint_rsp_op.value)
                assert tag == self.in_flight.tag, f"response tag {tag}, expected {self.in_flight.tag}"
                assert op == self.in_flight.op, f"response op {op}, expected {self.in_flight.op}"
                self.in_flight.response = (int(dut.maint_rsp_data.value), int(dut.maint_rsp_ecc.value))
                self.in_flight.answered = self.cycle
                self.in_flight = None
        elif self.requests and int(dut.maint_req_valid.value) and int(dut.maint_req_ready.value):
            self.in_flight = self.requests.popleft()
            self.in_flight.granted = self.cycle

    def _restart(self):
        self.stimulus.clear()
        self.pipeline.clear()
        self.requests.clear()
        self.in_flight = None
        self.clear_model()

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > CYCLE_LIMIT:
                raise AssertionError(f"watchdog: test ran past {CYCLE_LIMIT} cycles")

            # Hold reset, dropping everything in flight
            if self.reset_cycles:
                dut.rst_n.value = 0
                self._restart()
                self._drive_idle()
                self.reset_cycles -= 1
                continue
            dut.rst_n.value = 1

            # Drive this cycle's key or token
            dut.key_valid.value = 0
            dut.token_valid.value = 0
            entry = self.stimulus.popleft() if self.stimulus else ("idle",)
            if entry[0] == "lookup":
                key = entry[1]
                dut.key_valid.value = 1
                dut.key.value = key
                ecc, outcome = self.expect(key)
                self.pipeline.append(Expected(key, outcome, ecc, self.cycle))
            else:
                self.pipeline.append(None)
                if entry[0] == "token":
                    dut.token_valid.value = 1
                    dut.token_table.value = entry[1]
                    if entry[2]:
                        entry[2]()
            self._drive_maint()

            await ReadOnly()

            # Check the result of the lookup that entered 34 cycles ago
            if len(self.pipeline) > RESULT_DELAY:
                self._check(self.pipeline.popleft())
            self._sample_maint()
            self._sample_errors()
            if all(item is None for item in self.pipeline):
                self.pipeline.clear()

    def _sample_errors(self):
        bits = int(self.dut.error.value)
        for bank in range(self.tables + 1):
            event = bits >> (bank * ERROR_BITS) & ((1 << ERROR_BITS) - 1)
            if event >> 23 & 1:
                self.errors.append(
                    {
                        "bank": bank,
                        "double": event >> 22 & 1,
                        "source": event >> 20 & 3,
                        "addr": event & 0xFFFFF,
                        "cycle": self.cycle,
                    }
                )

    def _check(self, expected):
        dut = self.dut
        hit = int(dut.acl_hit.value)
        ecc = int(dut.acl_ecc_error.value)
        if expected is None:
            assert hit == 0 and ecc == 0, f"cycle {self.cycle}: result without a lookup"
            return
        self.checked += 1
        where = f"cycle {self.cycle}, key entered at {expected.entered}, key {expected.key:#x}"
        assert ecc == int(expected.ecc), f"{where}: ecc_error {ecc}, expected {int(expected.ecc)}"
        if expected.ecc:
            self.ecc_results += 1
            return
        outcome = expected.outcome
        rule_id = int(dut.acl_rule_id.value)
        action = model.Action.unpack(int(dut.acl_action.value))
        assert hit == outcome.hit, f"{where}: hit {hit}, expected {outcome.hit}"
        assert rule_id == outcome.rule_id, f"{where}: rule {rule_id}, expected {outcome.rule_id}"
        assert action == outcome.action, f"{where}: action {action}, expected {outcome.action}"
        self.hits += hit

    def report(self, name):
        self.log.info(f"{name}: {self.checked} lookups checked, {self.hits} hits, {self.ecc_results} ECC")
