"""Front end test bench"""

import os
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import apl_model as model

# Build and pipeline figures from the specification
BUILD = os.environ.get("APL_BUILD", "small")
VRF_COUNT = {"small": 2, "scale16": 16, "default": 256}[BUILD]
VRF_MASK = (1 << max(1, (VRF_COUNT - 1).bit_length())) - 1
OUTPUT_FIFO_DEPTH = 64
# The long-prefix extension delays the result read and everything after it by three cycles
EXTENSION_WAIT = 3 if model.BUILDS[BUILD].ext_depth else 0
LAST_READ_CYCLE = 36 + EXTENSION_WAIT
OUTPUT_CYCLE = 39 + EXTENSION_WAIT
LOOKUP_LATENCY = model.BUILDS[BUILD].lookup_latency
ACL_KEY_CYCLE = 2
EPOCHS = 4
RANGE_ENTRIES = 64
TABLE_SRC_RANGE = 40
TABLE_DST_RANGE = 41
RANGE_TABLES = (TABLE_SRC_RANGE, TABLE_DST_RANGE)
CLOCK_NS = 2.78

IPV4_MASK = (1 << 32) - 1
ADDR_MASK = (1 << 128) - 1

# Request layout with its reserved spans named, so that random requests set their bits
RESERVED_FIELDS = (("reserved_low", 27, 5), ("reserved_flags", 341, 3), ("reserved_high", 360, 24))
REQUEST_FIELDS = tuple(sorted(model.REQUEST_LAYOUT + RESERVED_FIELDS, key=lambda field: field[1]))
ACL_KEY_FIELDS = model.ACL_KEY_LAYOUT


def pack(fields, layout):
    word = 0
    for name, low, width in layout:
        word |= (fields.get(name, 0) & ((1 << width) - 1)) << low
    return word


def unpack(word, layout):
    return {name: (word >> low) & ((1 << width) - 1) for name, low, width in layout}


def random_request(rng, tag, ports=None):
    """A request with random fields, reserved bits set, and VRFs past the build's count"""
    fields = {name: rng.getrandbits(width) for name, _, width in REQUEST_FIELDS}
    fields["tag"] = tag
    fields["vrf"] = rng.choice(
        [rng.randrange(VRF_COUNT), VRF_COUNT, rng.randrange(VRF_COUNT, 1024), 1023]
    )
    if ports is not None:
        fields["src_port"] = rng.choice(ports)
        fields["dst_port"] = rng.choice(ports)
    return fields


def expected_lookup(request):
    """Entry slot fields the walk expects"""
    if request["family"]:
        key = request["dst_addr"]
    else:
        key = (request["dst_addr"] & IPV4_MASK) << 96
    return {
        "tag": request["tag"],
        "bad_vrf": int(request["vrf"] >= VRF_COUNT),
        "vrf": request["vrf"] & VRF_MASK,
        "family": request["family"],
        "key": key,
        "flow_hash": request["flow_hash"],
    }


def range_labels(table, port):
    """Labels of the highest-numbered valid entry whose boundary is at most the port"""
    for index in reversed(range(RANGE_ENTRIES)):
        valid, boundary, labels = table[index]
        if valid and boundary <= port:
            return labels
    return 0


def expected_acl_key(request, src_table, dst_table):
    address_mask = ADDR_MASK if request["family"] else IPV4_MASK
    return {
        "family": request["family"],
        "vrf": request["vrf"],
        "src_addr": request["src_addr"] & address_mask,
        "dst_addr": request["dst_addr"] & address_mask,
        "protocol": request["protocol"],
        "dscp": request["dscp"],
        "tcp_flags": request["tcp_flags"],
        "ingress_port": request["ingress_port"],
        "src_labels": range_labels(src_table, request["src_port"]),
        "dst_labels": range_labels(dst_table, request["dst_port"]),
    }


def empty_table():
    return [(0, 0, 0)] * RANGE_ENTRIES


class FrontBench:
    """Drives the front end cycle by cycle and checks it against a model.

    The model stands for the rest of the pipeline: every lookup retires its epoch
    LAST_READ_CYCLE cycles after entry, its result reaches an output FIFO of
    OUTPUT_FIFO_DEPTH entries LOOKUP_LATENCY cycles after the handshake, and each
    result that leaves the FIFO returns its credit in the cycle it leaves.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.log = dut._log

        # Traffic settings, changed by the tests
        self.offer_rate = 0.83
        self.ready_rate = 1.0
        self.token_rate = 0.0
        self.token_tables = (TABLE_SRC_RANGE, TABLE_DST_RANGE, 3, 17, 63)
        self.advance_rate = 0.5
        self.port_pool = None
        self.writes = deque()

        # Figures
        self.stats = {
            "accepted": 0,
            "tokens": 0,
            "advances": 0,
            "released": 0,
            "tready_low_cycles": 0,
            "credit_zero_cycles": 0,
            "max_fifo": 0,
            "max_count": 0,
            "acl_keys": 0,
            "swaps": 0,
            "other_tokens": 0,
            "keys_telling_tables_apart": 0,
            "keys_next_to_swap": 0,
            "max_token_wait": 0,
        }
        self.next_tag = 0
        self.reset_model()

    def reset_model(self):
        """Model state after a reset of the block"""
        self.in_reset = True
        self.reset_age = 0
        self.init_done = False
        self.init_cycles = 0
        self.init_cycle = None
        self.offered = None
        self.token = None
        self.credits = OUTPUT_FIFO_DEPTH
        self.epoch = 0
        self.counts = [0] * EPOCHS
        self.shadow = {table: empty_table() for table in RANGE_TABLES}
        self.active = {table: empty_table() for table in RANGE_TABLES}
        self.previous = {table: empty_table() for table in RANGE_TABLES}
        self.retire_at = {}
        self.pipeline = deque()
        self.fifo = deque()
        self.accepted = []
        self.released = []
        self.last_handshake = None
        self.last_taken = None
        self.entries = deque()
        self.tokens = deque()
        self.swap_cycles = deque(maxlen=4)
        self.token_wait = 0

    async def start(self):
        """Hold reset from time 0, then start the clock low"""
        dut = self.dut
        dut.rst_n.value = 0
        for name in (
            "init_done",
            "s_axis_req_tvalid",
            "s_axis_req_tdata",
            "release_credit",
            "token_request",
            "token_table",
            "token_advance",
            "retire",
            "retire_epoch",
            "range_write_valid",
            "range_write_table",
            "range_write_index",
            "range_write_entry",
        ):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)

    # Drive one cycle, then sample it before its closing edge
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def reset(self, cycles=4, init_cycles=20):
        """Hold reset, then keep init_done low for init_cycles"""
        self.log.info(f"cycle {self.cycle}: reset for {cycles} cycles, init for {init_cycles}")
        self.reset_model()
        for _ in range(cycles):
            await self.step()
        self.in_reset = False
        self.init_cycles = init_cycles

    async def wait_init(self):
        while not self.init_done:
            await self.step()

    def request_token(self, table, advance=0):
        assert self.token is None, "a token is already waiting"
        self.token = (table, advance)

    async def wait_token(self, limit=1000):
        for _ in range(limit):
            if self.token is None:
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: token not taken within {limit} cycles")

    async def drain(self, limit=2000):
        """Stop offering and wait until every result has left the output FIFO"""
        self.offer_rate = 0.0
        self.ready_rate = 1.0
        for _ in range(limit):
            if self.offered is None and len(self.released) == len(self.accepted):
                break
            await self.step()
        else:
            raise AssertionError(f"cycle {self.cycle}: pipeline did not drain")
        await self.run(ACL_KEY_CYCLE + 1)
        assert self.released == self.accepted, "results lost, duplicated or out of order"
        assert self.credits == OUTPUT_FIFO_DEPTH
        self.log.info(
            f"cycle {self.cycle}: drained, {len(self.accepted)} results in request order"
        )

    # Stimulus for the current cycle
    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.rst_n.value = int(not self.in_reset)

        # Raise init_done after the init sweep
        if not self.in_reset and not self.init_done:
            if self.init_cycles == 0:
                self.init_done = True
                self.init_cycle = self.cycle
            else:
                self.init_cycles -= 1
        dut.init_done.value = int(self.init_done)

        # Offer a request, holding it until accepted
        if self.offered is None and not self.in_reset and rng.random() < self.offer_rate:
            self.offered = random_request(rng, self.next_tag & 0xFFFF, self.port_pool)
            self.next_tag += 1
        dut.s_axis_req_tvalid.value = int(self.offered is not None)
        if self.offered is not None:
            dut.s_axis_req_tdata.value = pack(self.offered, REQUEST_FIELDS)

        # Move finished results into the output FIFO
        while self.pipeline and self.pipeline[0][1] <= self.cycle:
            self.fifo.append(self.pipeline.popleft()[0])
        if len(self.fifo) > OUTPUT_FIFO_DEPTH:
            raise AssertionError(f"cycle {self.cycle}: output FIFO overflow, a lookup is lost")
        self.stats["max_fifo"] = max(self.stats["max_fifo"], len(self.fifo))

        # Drain the output FIFO with random ready
        self.ready = rng.random() < self.ready_rate
        release = bool(self.fifo) and self.ready
        if release:
            self.released.append(self.fifo.popleft())
        self.release = release
        dut.release_credit.value = int(release)

        # Retire the lookup at its last table read
        retire_epoch = self.retire_at.pop(self.cycle, None)
        dut.retire.value = int(retire_epoch is not None)
        dut.retire_epoch.value = retire_epoch or 0
        self.retire_epoch = retire_epoch

        # Request a commit token, held until taken
        if self.token is None and not self.in_reset and rng.random() < self.token_rate:
            self.token = (
                rng.choice(self.token_tables),
                int(rng.random() < self.advance_rate),
            )
        dut.token_request.value = int(self.token is not None)
        if self.token is not None:
            dut.token_table.value = self.token[0]
            dut.token_advance.value = self.token[1]

        # Write a range shadow entry
        self.write = self.writes.popleft() if self.writes and not self.in_reset else None
        dut.range_write_valid.value = int(self.write is not None)
        if self.write is not None:
            table, index, entry = self.write
            valid, boundary, labels = entry
            dut.range_write_table.value = table
            dut.range_write_index.value = index
            dut.range_write_entry.value = (valid << 32) | (boundary << 16) | labels

    # Checks at the end of the current cycle
    def sample(self):
        dut = self.dut
        cycle = self.cycle
        running = not self.in_reset

        tready = bool(dut.s_axis_req_tready.value)
        taken = bool(dut.token_taken.value)
        handshake = self.offered is not None and tready
        if not tready:
            self.stats["tready_low_cycles"] += 1

        # Hold tready low in reset and until init is done
        opened = running and self.init_done and cycle > self.init_cycle
        if not opened:
            assert not tready, f"cycle {cycle}: tready high in reset or before init_done"

        # Offer tready exactly while a credit is held or a result leaves
        if opened:
            assert tready == (self.credits > 0 or self.release), (
                f"cycle {cycle}: tready {tready} with {self.credits} credits in the model, "
                f"release {self.release}"
            )
            credits = dut.u_front_end.u_intake.credits.value.to_unsigned()
            assert credits == self.credits, (
                f"cycle {cycle}: credits {credits}, model {self.credits}"
            )
            if self.credits == 0:
                self.stats["credit_zero_cycles"] += 1

            # Keep tready high in every cycle of output ready
            if self.ready:
                assert tready, f"cycle {cycle}: tready low although the output is ready"

        # Give every free slot to a waiting token
        if opened:
            assert taken == (self.token is not None and not handshake), (
                f"cycle {cycle}: taken {taken}, token waiting {self.token is not None}, "
                f"handshake {handshake}"
            )
        else:
            assert not taken, f"cycle {cycle}: token taken in reset or before init_done"

        # Registers clear at the first reset edge
        if self.in_reset:
            self.check_reset(cycle)
        else:
            self.check_entry(cycle)
            self.check_epoch(cycle)
            self.check_acl_key(cycle)

        # Apply this cycle's transfers to the model
        if handshake:
            self.accepted.append(self.offered["tag"])
            self.stats["accepted"] += 1
            self.credits -= 1
            self.counts[self.epoch] += 1
            self.last_handshake = (cycle, self.offered, self.epoch)
            self.offered = None
        else:
            self.last_handshake = None
        if self.release:
            self.credits += 1
            self.stats["released"] += 1
        if self.retire_epoch is not None:
            self.counts[self.retire_epoch] -= 1
        if self.token is not None:
            self.token_wait += 1
            self.stats["max_token_wait"] = max(self.stats["max_token_wait"], self.token_wait)
        if taken:
            self.token_wait = 0
            self.last_taken = (cycle, self.token)
            self.stats["tokens"] += 1
            if self.token[1]:
                self.epoch = (self.epoch + 1) % EPOCHS
                self.stats["advances"] += 1
            self.token = None
        else:
            self.last_taken = None
        if self.write is not None:
            table, index, entry = self.write
            if table in RANGE_TABLES:
                self.shadow[table][index] = entry
        if self.in_reset:
            self.reset_age += 1

    def check_reset(self, cycle):
        dut = self.dut
        if self.reset_age == 0:
            return
        for name in (
            "entry_valid",
            "entry_token_valid",
            "acl_key_valid",
            "acl_token_valid",
            "range_swapped",
        ):
            assert not int(getattr(dut, name).value), f"cycle {cycle}: {name} high in reset"
        assert dut.epoch_current.value.to_unsigned() == 0, f"cycle {cycle}: epoch not reset"
        assert dut.epoch_busy.value.to_unsigned() == 0, f"cycle {cycle}: busy not reset"
        credits = dut.u_front_end.u_intake.credits.value.to_unsigned()
        assert credits == OUTPUT_FIFO_DEPTH, f"cycle {cycle}: credits {credits} in reset"

    def check_entry(self, cycle):
        dut = self.dut
        valid = bool(dut.entry_valid.value)
        token_valid = bool(dut.entry_token_valid.value)
        assert not (valid and token_valid), f"cycle {cycle}: token and lookup share a slot"

        # Expect the lookup accepted in the previous cycle
        if self.last_handshake is None:
            assert not valid, f"cycle {cycle}: entry slot holds a lookup nobody sent"
        else:
            _, request, epoch = self.last_handshake
            assert valid, f"cycle {cycle}: accepted request {request['tag']} missing at entry"
            expected = expected_lookup(request)
            seen = {
                "tag": dut.entry_tag.value.to_unsigned(),
                "bad_vrf": int(dut.entry_bad_vrf.value),
                "vrf": dut.entry_vrf.value.to_unsigned(),
                "family": int(dut.entry_family.value),
                "key": dut.entry_key.value.to_unsigned(),
                "flow_hash": dut.entry_flow_hash.value.to_unsigned(),
            }
            if expected["bad_vrf"]:
                del expected["vrf"], seen["vrf"]
            assert seen == expected, f"cycle {cycle}: entry {seen} expected {expected}"
            entry_epoch = dut.entry_epoch.value.to_unsigned()
            assert entry_epoch == epoch, (
                f"cycle {cycle}: epoch stamp {entry_epoch}, expected {epoch}"
            )

            # Schedule its retirement and result
            self.retire_at[cycle + LAST_READ_CYCLE] = epoch
            self.pipeline.append((request["tag"], cycle + OUTPUT_CYCLE + 1))
            expected_key = expected_acl_key(
                request, self.active[TABLE_SRC_RANGE], self.active[TABLE_DST_RANGE]
            )
            other_key = expected_acl_key(
                request, self.previous[TABLE_SRC_RANGE], self.previous[TABLE_DST_RANGE]
            )
            self.entries.append((cycle, request, expected_key, other_key))

        # Expect the token taken in the previous cycle, and range_swapped with a range table token
        swapped = bool(dut.range_swapped.value)
        range_token = self.last_taken is not None and self.last_taken[1][0] in RANGE_TABLES
        assert swapped == range_token, (
            f"cycle {cycle}: range_swapped {int(swapped)}, "
            f"range table token in the intake register {int(range_token)}"
        )
        if self.last_taken is None:
            assert not token_valid, f"cycle {cycle}: entry slot holds a token nobody sent"
        else:
            _, (table, advance) = self.last_taken
            seen = (dut.entry_token_table.value.to_unsigned(), int(dut.entry_token_advance.value))
            assert token_valid and seen == (table, advance), (
                f"cycle {cycle}: entry token {token_valid} {seen}, expected {(table, advance)}"
            )

            self.tokens.append((cycle, table, advance))

            # Swap the range table as the token passes
            if table in RANGE_TABLES:
                self.previous[table] = self.active[table]
                self.active[table] = list(self.shadow[table])
                self.stats["swaps"] += 1
                self.swap_cycles.append(cycle)
            else:
                self.stats["other_tokens"] += 1

    def check_epoch(self, cycle):
        dut = self.dut
        current = dut.epoch_current.value.to_unsigned()
        assert current == self.epoch, f"cycle {cycle}: epoch {current}, expected {self.epoch}"
        busy = dut.epoch_busy.value.to_unsigned()
        expected_busy = sum(1 << epoch for epoch in range(EPOCHS) if self.counts[epoch])
        assert busy == expected_busy, (
            f"cycle {cycle}: busy {busy:04b}, expected {expected_busy:04b}"
        )
        counter = dut.u_front_end.u_epoch_counter.count
        for epoch in range(EPOCHS):
            count = counter[epoch].value.to_unsigned()
            assert count == self.counts[epoch], (
                f"cycle {cycle}: epoch {epoch} count {count}, expected {self.counts[epoch]}"
            )
        self.stats["max_count"] = max(self.stats["max_count"], *self.counts)

    def check_acl_key(self, cycle):
        dut = self.dut

        # Expect tokens to travel with the ACL key
        token_valid = bool(dut.acl_token_valid.value)
        if self.tokens and self.tokens[0][0] + ACL_KEY_CYCLE == cycle:
            _, table, advance = self.tokens.popleft()
            seen = (dut.acl_token_table.value.to_unsigned(), int(dut.acl_token_advance.value))
            assert token_valid and seen == (table, advance), (
                f"cycle {cycle}: ACL token {token_valid} {seen}, expected {(table, advance)}"
            )
        else:
            assert not token_valid, f"cycle {cycle}: ACL token nobody sent"

        valid = bool(dut.acl_key_valid.value)
        due = self.entries and self.entries[0][0] + ACL_KEY_CYCLE == cycle
        if not due:
            assert not valid, f"cycle {cycle}: ACL key without a lookup"
            return
        entry_cycle, request, expected, other = self.entries.popleft()
        assert valid, f"cycle {cycle}: ACL key of lookup {request['tag']} missing"
        seen = unpack(dut.acl_key.value.to_unsigned(), ACL_KEY_FIELDS)
        if seen != expected and seen == other:
            raise AssertionError(
                f"cycle {cycle}: lookup {request['tag']} entered at {entry_cycle} "
                "saw the range table from before the last swap"
            )
        assert seen == expected, (
            f"cycle {cycle}: ACL key of lookup {request['tag']} entered at {entry_cycle}\n"
            f"  seen     {seen}\n  expected {expected}"
        )
        self.stats["acl_keys"] += 1
        if expected != other:
            self.stats["keys_telling_tables_apart"] += 1
            if any(abs(entry_cycle - swap) <= 2 for swap in self.swap_cycles):
                self.stats["keys_next_to_swap"] += 1

    def report(self, title, *names):
        names = names or ("accepted", "released", "tokens", "tready_low_cycles")
        figures = ", ".join(f"{name} {self.stats[name]}" for name in names)
        self.log.info(f"{title} after {self.cycle} cycles: {figures}")
