"""Command flow and allocator registers for the route tests"""

from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, Event

import apl_model as model
import trie_image as trie
import trie_shape
from apl_model import IPV4, IPV6

# Node bank depths and result depth of each build
NODE_DEPTHS = {name: geometry.node_depth for name, geometry in trie.BUILDS.items()}
RESULT_DEPTHS = {name: geometry.result_depth for name, geometry in trie.BUILDS.items()}

ALLOCATORS = 16
SIZE_CLASSES = 6
RESULT_ALLOCATOR = 14
BUCKET_ALLOCATOR = 15
FREE_COUNT_BASE = 0x400
FREE_COUNT_MASK = 0xFFFFF
NODE_DEPTH_BASE = 0x040

EPOCH_LEVEL_SHIFT = 16
EPOCH_LEVEL_MASK = 0x7F
EPOCH_BUSY_SHIFT = 4
EPOCH_BUSY_MASK = 0xF
EPOCH_HOLD = 1 << 24
STATUS_IDLE = 1 << 1

STATUS_NAMES = (
    "OK",
    "EXISTS",
    "NOT_FOUND",
    "UNSUPPORTED_LENGTH",
    "TABLE_FULL",
    "GROUP_NOT_EMPTY",
    "ECC_ERROR",
    "BAD_COMMAND",
    "NOT_REPAIRED",
)
OP_NAMES = {
    model.OP_NOP: "nop",
    model.OP_FENCE: "fence",
    model.OP_ROUTE_INSERT: "insert",
    model.OP_ROUTE_REPLACE: "replace",
    model.OP_ROUTE_DELETE: "delete",
    model.OP_NEXT_HOP_WRITE: "next-hop write",
    model.OP_GROUP_CREATE: "group create",
    model.OP_GROUP_DELETE: "group delete",
    model.OP_MEMBER_ADD: "member add",
    model.OP_MEMBER_REMOVE: "member remove",
    model.OP_MEMBER_SWAP: "member swap",
}
ROUTE_OPS = (model.OP_ROUTE_INSERT, model.OP_ROUTE_REPLACE, model.OP_ROUTE_DELETE)

# How a non-strict route insert may end in TABLE_FULL
ROOM_REFUSED = "refused"
ROOM_CHECKED = "checked"


def status_name(status):
    if status is None:
        return "none"
    return STATUS_NAMES[status] if status < len(STATUS_NAMES) else str(status)


def prefix_text(family, prefix, length):
    if family == IPV4:
        value = prefix & 0xFFFFFFFF
        return ".".join(str(value >> shift & 0xFF) for shift in (24, 16, 8, 0)) + f"/{length}"
    value = prefix & model.mask(128)
    groups = [f"{value >> (112 - 16 * index) & 0xFFFF:x}" for index in range(8)]
    return ":".join(groups) + f"/{length}"


def describe(command):
    """One command as a reader would write it"""
    fields = command.fields
    name = OP_NAMES.get(command.opcode, f"opcode {command.opcode:#04x}")
    if command.opcode in ROUTE_OPS:
        family = fields["family"]
        text = f"{name} vrf {fields['vrf']} {'v6' if family & 1 else 'v4'} "
        text += prefix_text(family & 1, fields["prefix"], fields["length"])
        if family > 1:
            text += f" (family byte {family:#04x})"
        if command.opcode != model.OP_ROUTE_DELETE:
            kind = "group" if fields.get("kind", 0) & 1 else "nh"
            text += f" -> {kind} {fields.get('index', 0)}"
        return text
    if command.opcode == model.OP_NEXT_HOP_WRITE:
        return (
            f"{name} {fields['index']} valid {fields['valid']} action {fields['action']} "
            f"data {fields['data']:#010x}"
        )
    if command.opcode == model.OP_GROUP_CREATE:
        return f"{name} {fields['group']} wide {fields['wide']} members {list(fields['members'])}"
    if "group" in fields:
        extra = " ".join(f"{key} {value}" for key, value in fields.items() if key != "group")
        return f"{name} {fields['group']} {extra}".rstrip()
    return name


# Command builders
def route(opcode, vrf, family, prefix, length, index=0, kind=model.KIND_NEXT_HOP):
    fields = {"vrf": vrf, "family": family, "length": length, "prefix": prefix}
    if opcode != model.OP_ROUTE_DELETE:
        fields.update(index=index, kind=kind)
    return model.Command(opcode, fields)


def insert(vrf, family, prefix, length, index, kind=model.KIND_NEXT_HOP):
    return route(model.OP_ROUTE_INSERT, vrf, family, prefix, length, index, kind)


def replace(vrf, family, prefix, length, index, kind=model.KIND_NEXT_HOP):
    return route(model.OP_ROUTE_REPLACE, vrf, family, prefix, length, index, kind)


def delete(vrf, family, prefix, length):
    return route(model.OP_ROUTE_DELETE, vrf, family, prefix, length)


def next_hop(index, valid=1, action=model.ACTION_FORWARD, data=None):
    data = 0x4E480000 | index if data is None else data
    return model.Command(
        model.OP_NEXT_HOP_WRITE, {"index": index, "valid": valid, "action": action, "data": data}
    )


def group_create(group, members, wide=0):
    return model.Command(
        model.OP_GROUP_CREATE, {"group": group, "wide": wide, "members": tuple(members)}
    )


def group_delete(group):
    return model.Command(model.OP_GROUP_DELETE, {"group": group})


def member_add(group, member):
    return model.Command(model.OP_MEMBER_ADD, {"group": group, "member": member})


def member_remove(group, member):
    return model.Command(model.OP_MEMBER_REMOVE, {"group": group, "member": member})


def member_swap(group, old, new):
    return model.Command(model.OP_MEMBER_SWAP, {"group": group, "old_member": old, "new_member": new})


def fence():
    return model.Command(model.OP_FENCE)


class RouteModel(model.Model):
    """Reference model that skips the walk's word list while no word is broken"""

    def walk_reads(self, request, tables):
        if not tables.broken:
            return []
        return super().walk_reads(request, tables)

    def decide(self, command, device_status, strict):
        """Expected status, with the version published as the device's status says.

        A status the model cannot decide (TABLE_FULL of an insert) is taken from the device unless
        strict. A command the device failed is published as no change, because a failed command
        changes nothing, so its lookups are checked against what the device reported."""
        status, tables = self._apply(command, self.tables())
        device_decides = (command.opcode, device_status) in model.DEVICE_DECIDES
        if status == model.STATUS_OK and device_decides and not strict:
            status = device_status
        changed = status == model.STATUS_OK and device_status == model.STATUS_OK and tables is not None
        self.publish(tables if changed else self.tables())
        return status

    def present(self):
        """Every route of the current version as (vrf, family, prefix, length), /128 routes last"""
        tables = self.tables()
        for (vrf, family), lengths in tables.routes.items():
            width = model.ADDRESS_BITS[family]
            for length, prefixes in lengths.items():
                for bits in prefixes:
                    yield vrf, family, bits << (width - length) if length else 0, length
        for vrf, address in tables.hosts:
            yield vrf, IPV6, address, model.HOST_LENGTH


class LatestModel(RouteModel):
    """Keeps only the newest version, for long command runs with no lookup in flight"""

    def publish(self, tables):
        if len(self.versions) > 1:
            self.versions[-1] = None
        self.versions.append(tables)

    def tables(self, version=None):
        return self.versions[-1]


@dataclass
class Ticket:
    """One command on its way through the queue"""

    command: model.Command
    strict: bool
    seq: int = None
    number: int = None
    pushed: int = None
    counted: int = None
    watched: int = None
    status: int = None
    expected: int = None
    room: str = None
    done: Event = field(default_factory=Event)
    released: Event = field(default_factory=Event)

    @property
    def latency(self):
        return self.counted - self.pushed


@dataclass
class Case:
    stimulus: str
    expected: str
    seen: str

    def __str__(self):
        return f"stimulus: {self.stimulus}\n    expected: {self.expected}\n    seen:     {self.seen}"


class CommandRunner:
    """Pushes descriptors in order, keeps at most window commands open, and checks each completion.

    A completion is dated by the first CPL_NEXT_SEQ read that shows it, or by the CPL_COUNT read
    that found it if that came first. The CPL_NEXT_SEQ read returns at most a few cycles after the
    count, so a lookup accepted in between may see either version.

    A non-strict route insert may end in TABLE_FULL only where the testbench can show that an
    allocator could be full. The pusher holds the commands behind such an insert until the free
    counts have been read after its completion, so that no later command can free a block first."""

    # Cycles between CPL_COUNT reads that find nothing, for a runner that needs no fine dating
    poll_gap = 0

    def __init__(self, test, window=8):
        self.test = test
        self.logger = test.logger
        self.model = test.model
        self.scoreboard = test.scoreboard
        self.registers = test.env.registers
        self.commands = test.env.commands
        self.window = window
        self.waiting = deque()
        self.open = deque()
        self.next_seq = 0
        self.cases = []
        self.statuses = Counter()
        self.wake_pusher = Event()
        self.wake_poller = Event()
        self.wake_watcher = Event()
        self.idle = Event()
        self.idle.set()
        self.reading = Event()
        self.reading.set()
        self.earlier = []
        self.shape = trie_shape.TrieShape()
        self.unchecked = []
        self.room = Counter()

    def start(self):
        self.tasks = [
            cocotb.start_soon(self._push()),
            cocotb.start_soon(self._poll()),
            cocotb.start_soon(self._watch()),
        ]

    # Submission
    def submit(self, command, strict=False):
        """Queue a command; strict refuses the TABLE_FULL that the model leaves to the device"""
        ticket = Ticket(command, strict)
        self.waiting.append(ticket)
        self.idle.clear()
        self.wake_pusher.set()
        return ticket

    async def run(self, command, strict=False):
        ticket = self.submit(command, strict)
        await ticket.done.wait()
        return ticket

    async def run_all(self, commands, strict=False):
        tickets = [self.submit(command, strict) for command in commands]
        await self.settle()
        return tickets

    async def settle(self):
        """Wait until every submitted command has completed"""
        while self.waiting or self.open:
            self.idle.clear()
            await self.idle.wait()

    def fail(self, stimulus, expected, seen):
        case = Case(stimulus, expected, seen)
        self.cases.append(case)
        self.logger.error(f"command mismatch\n{case}")

    # Push side
    async def _push(self):
        while True:
            while not self.waiting or len(self.open) >= self.window:
                self.wake_pusher.clear()
                await self.wake_pusher.wait()
            ticket = self.waiting.popleft()
            self.judge_room(ticket)
            ticket.seq = self.next_seq
            self.next_seq = (self.next_seq + 1) & 0xFFFF
            ticket.pushed = self.test.cycle
            ticket.number = self.scoreboard.command_pushed(ticket.pushed)
            self.open.append(ticket)
            self.wake_poller.set()
            self.wake_watcher.set()
            response = await self.commands.push(ticket.command)
            if response != 0:
                self.fail(describe(ticket.command), "write response OKAY", f"response {response}")
            if ticket.room == ROOM_CHECKED:
                await ticket.released.wait()

    # Completion side
    # A test clears reading to stop the completion reads, so that the completion queue fills.
    async def _poll(self):
        while True:
            await self.reading.wait()
            if not self.open:
                self.wake_poller.clear()
                await self.wake_poller.wait()
                continue
            count = await self.registers.read("CPL_COUNT")
            counted = self.test.cycle
            for _ in range(count):
                completion, response = await self.commands.pop()
                self._complete(completion, response, counted)
                while self.unchecked:
                    await self.check_room(self.unchecked.pop(0))
            if not count and self.poll_gap:
                await ClockCycles(self.test.dut.clk, self.poll_gap)

    # Completion dates
    # The poller finds a completion only after the record reads of the ones before it, which for
    # a full window is tens of cycles after the count. That would let a commit that lands after
    # its completion pass, so this task reads CPL_NEXT_SEQ back to back while a command is open.
    # A read that does not yet show a command also bounds the commands behind it, because none of
    # them can commit before it completes.
    async def _watch(self):
        while True:
            waiting = [ticket for ticket in self.open if isinstance(ticket, Ticket) and ticket.watched is None]
            if not waiting:
                self.wake_watcher.clear()
                await self.wake_watcher.wait()
                continue
            start = self.test.cycle
            next_seq = await self.registers.read("CPL_NEXT_SEQ") & 0xFFFF
            end = self.test.cycle
            for ticket in waiting:
                if 0 < (next_seq - ticket.seq) & 0xFFFF < 0x8000:
                    ticket.watched = end
                    continue
                later = [other.number for other in self.open if isinstance(other, Ticket)]
                later = [number for number in later if number > ticket.number]
                self.scoreboard.commands_unseen(later, start)
                break

    def dated(self, ticket, counted):
        """Cycle by which the completion of ticket was counted"""
        if ticket.watched is None:
            return counted
        self.earlier.append(counted - min(ticket.watched, counted))
        return min(ticket.watched, counted)

    def _complete(self, completion, response, counted):
        if not self.open:
            self.fail("completion read", "no record while no command is open", f"{completion}")
            return
        ticket = self.open.popleft()
        counted = self.dated(ticket, counted)
        ticket.counted = counted
        ticket.status = completion.status
        text = describe(ticket.command)
        record = (completion.seq, completion.opcode, completion.ecc, completion.data, completion.reserved)
        if response != 0 or record != (ticket.seq, ticket.command.opcode, 0, 0, 0):
            self.fail(
                f"{text} (seq {ticket.seq})",
                f"record seq {ticket.seq} opcode {ticket.command.opcode:#04x}, other fields zero, OKAY",
                f"{completion} with response {response}",
            )

        # Publish the version and compare the status
        strict = ticket.strict or ticket.room == ROOM_REFUSED
        ticket.expected = self.model.decide(ticket.command, completion.status, strict)
        if completion.status != ticket.expected:
            self.fail(
                f"{text} (seq {ticket.seq}, pushed in cycle {ticket.pushed})",
                f"status {status_name(ticket.expected)}",
                f"status {status_name(completion.status)} in cycle {counted}",
            )
        self.statuses[(ticket.command.opcode, completion.status)] += 1
        self.scoreboard.command_completed(ticket.number, counted)
        if ticket.room == ROOM_CHECKED and completion.status == model.STATUS_TABLE_FULL:
            self.unchecked.append(ticket)
        else:
            ticket.released.set()
        ticket.done.set()
        self.wake_pusher.set()
        if not self.open and not self.waiting:
            self.idle.set()

    # Room for route inserts
    def judge_room(self, ticket):
        """Decide before the push whether a non-strict route insert may end in TABLE_FULL.

        The bound takes the current version with every open insert added, a superset of the
        routes present when the insert runs, so its arrays are at least as many and as large.
        /128 routes are left to the model, which places them or refuses every TABLE_FULL, because
        a full host table needs at least 16 of them (both homes and the stash). The model also
        decides where a long prefix finds no anchor place, and the bound covers its extension arrays."""
        command = ticket.command
        if ticket.strict or command.opcode != model.OP_ROUTE_INSERT:
            return
        route = self.trie_route(command)
        if route is None:
            ticket.room = ROOM_REFUSED
            return

        # Add the open inserts to the current version for the bound
        self.shape.sync(self.model.tables().routes)
        pending = []
        for other in self.open:
            if isinstance(other, Ticket) and other.command.opcode == model.OP_ROUTE_INSERT:
                other_route = self.trie_route(other.command)
                if other_route is not None and other_route not in self.shape.routes:
                    pending.append(other_route)
                    self.shape.add(other_route)
        depths = self.allocator_depths()
        could = [
            (allocator, wanted)
            for allocator, wanted in self.shape.largest_needs(route)
            if self.shape.could_refuse(allocator, wanted, depths[allocator])
        ]
        for other_route in pending:
            self.shape.remove(other_route)

        # Hold the queue behind an insert that could be refused, unless completions are not read
        ticket.room = ROOM_CHECKED if could and self.reading.is_set() else ROOM_REFUSED
        self.room[ticket.room] += 1

    def trie_route(self, command):
        """Route key of a command on the trie or the extension, or None"""
        fields = command.fields
        build = self.model.build
        family, length = fields["family"] & 1, fields["length"]
        top = model.WALK_TOP[family]
        if family == IPV6 and build.ext_depth:
            top = model.LONG_LENGTHS[-1]
        if fields["vrf"] >= build.vrf_count or length > top:
            return None
        return trie_shape.route_key(fields["vrf"], family, fields["prefix"], length)

    def allocator_depths(self):
        return allocator_depths(self.model.build)

    async def check_room(self, ticket):
        """Read the free counts after a TABLE_FULL and require an allocator that the insert
        needs to have no block of the needed class or larger outside its reserve"""
        self.shape.sync(self.model.tables().routes)
        route = self.trie_route(ticket.command)
        needs = self.shape.needs(route)
        seen = []
        full = []
        for allocator, wanted in needs:
            top = trie_shape.top_class(allocator)
            counts = []
            for size_class in range(wanted, top + 1):
                address = FREE_COUNT_BASE + 32 * allocator + 4 * size_class
                counts.append(await self.registers.master.read_dword(address) & FREE_COUNT_MASK)
            seen.append(f"{allocator_name(allocator)} class {wanted} and up: counts {counts}")
            if not any(counts[:-1]) and counts[-1] <= 1:
                full.append(seen[-1])
        text = describe(ticket.command)
        if full:
            self.room["shown"] += 1
            self.logger.info(f"room: TABLE_FULL of {text} shown by {len(full)} of {len(needs)} allocators, {full[0]}")
        else:
            self.fail(
                f"{text} (seq {ticket.seq}) answered TABLE_FULL, then the free counts read",
                "an allocator the insert needs with no block of its class outside the reserve",
                "; ".join(seen),
            )
        ticket.released.set()
        self.wake_pusher.set()

    def room_summary(self):
        return (
            f"TABLE_FULL ruled out for {self.room[ROOM_REFUSED]} non-strict route inserts, possible for "
            f"{self.room[ROOM_CHECKED]}, which held the queue, and shown by the free counts for {self.room['shown']}"
        )

    # Figures
    def latency_figures(self, tickets):
        latencies = [ticket.latency for ticket in tickets if ticket.counted is not None]
        if not latencies:
            return 0, 0, 0
        return len(latencies), sum(latencies) / len(latencies), max(latencies)

    def dating_summary(self):
        earlier = self.earlier
        if not earlier:
            return "no completion dated by CPL_NEXT_SEQ"
        return (
            f"{len(earlier)} completions dated by CPL_NEXT_SEQ, on average {sum(earlier) / len(earlier):.1f} "
            f"and at most {max(earlier)} cycles before the CPL_COUNT read that found them"
        )

    def status_summary(self):
        return ", ".join(
            f"{OP_NAMES.get(op, hex(op))} {status_name(status)} {count}"
            for (op, status), count in sorted(self.statuses.items())
        )


class CaseReport:
    """Test base part that logs the runner's failing command cases and fails the test on any"""

    def final_phase(self):
        runner = getattr(self, "runner", None)
        cases = runner.cases if runner is not None else []
        for case in cases[:20]:
            self.logger.error(f"failing case\n{case}")
        try:
            super().final_phase()
        finally:
            if cases:
                raise AssertionError(f"{len(cases)} failing command cases, the first: {cases[0].stimulus}")


# Allocator registers
def allocators(build):
    """Allocators with free counts: node banks, results and buckets, then the extension banks.
    Allocator 16 hands out rule IDs and has none."""
    extension = list(trie_shape.EXTENSION_ALLOCATORS) if build.ext_depth else []
    return list(range(ALLOCATORS)) + extension


def allocator_depths(build):
    """Words of every allocator that route inserts draw on, by allocator"""
    depths = dict(enumerate(NODE_DEPTHS[build.name]))
    depths[RESULT_ALLOCATOR] = RESULT_DEPTHS[build.name]
    if build.ext_depth:
        depths.update((allocator, build.ext_depth) for allocator in trie_shape.EXTENSION_ALLOCATORS)
    return depths


def reset_free_counts(build):
    """Free counts after reset: only the largest class of every allocator is free"""
    counts = {
        (allocator, size_class): 0 for allocator in allocators(build) for size_class in range(SIZE_CLASSES)
    }
    for allocator, depth in allocator_depths(build).items():
        top = trie_shape.top_class(allocator)
        counts[(allocator, top)] = depth >> top
    counts[(BUCKET_ALLOCATOR, 5)] = build.ecmp_groups + 8
    return counts


def group_free_counts(build, groups):
    """Free counts after reset and the creation of groups, each taking one pool block of class 3
    (64 buckets) or 5 (256 buckets) from the smallest free class that fits"""
    counts = reset_free_counts(build)
    for group in groups:
        size_class = 5 if group.wide else 3
        found = next(found for found in range(size_class, SIZE_CLASSES) if counts[(BUCKET_ALLOCATOR, found)])
        counts[(BUCKET_ALLOCATOR, found)] -= 1
        for split in range(size_class, found):
            counts[(BUCKET_ALLOCATOR, split)] += 1
    return counts


async def read_free_counts(registers, build):
    counts = {}
    for allocator in allocators(build):
        for size_class in range(SIZE_CLASSES):
            address = FREE_COUNT_BASE + 32 * allocator + 4 * size_class
            counts[(allocator, size_class)] = await registers.master.read_dword(address) & FREE_COUNT_MASK
    return counts


def free_words(counts, allocator):
    """Free table words of one allocator, every class counted at its block size"""
    return sum(counts[(allocator, size_class)] << size_class for size_class in range(SIZE_CLASSES))


def allocator_name(allocator):
    if allocator < 14:
        return f"node bank {allocator + 1}"
    if allocator in trie_shape.EXTENSION_ALLOCATORS:
        return f"extension bank {allocator - trie_shape.EXTENSION_BASE + 2}"
    return "result table" if allocator == RESULT_ALLOCATOR else "bucket pool"


def usage_lines(build, counts):
    """Words in use per allocator, from the free counts, node banks and result table first"""
    depths = allocator_depths(build)
    depths[BUCKET_ALLOCATOR] = (build.ecmp_groups + 8) * 32
    lines = []
    for allocator, depth in sorted(depths.items()):
        used = depth - free_words(counts, allocator)
        classes = " ".join(str(counts[(allocator, size_class)]) for size_class in range(SIZE_CLASSES))
        lines.append(
            f"{allocator_name(allocator)}: {used} of {depth} words in use ({100 * used / depth:.1f}%), "
            f"free blocks by class {classes}"
        )
    return lines


def count_differences(expected, seen):
    return [
        f"allocator {allocator} class {size_class}: {seen[(allocator, size_class)]}, "
        f"expected {expected[(allocator, size_class)]}"
        for allocator, size_class in sorted(expected)
        if seen[(allocator, size_class)] != expected[(allocator, size_class)]
    ]


def node_depth_address(stage):
    return NODE_DEPTH_BASE + 4 * (stage - 1)

