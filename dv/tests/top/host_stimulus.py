"""Host routes, audits and error injection for the host and corner tests"""

import dataclasses
from dataclasses import dataclass, field

from cocotb.triggers import Event

import apl_model as model
import cuckoo_chain
import host_table
import route_commands as commands
import route_stimulus as stimulus
import trie_image as trie
import trie_shape
from apl_model import IPV6, STATUS_ECC_ERROR, STATUS_OK, STATUS_TABLE_FULL
from lookup_stimulus import request
from route_commands import status_name

HOST_LENGTH = model.HOST_LENGTH
HOST_ANCHOR = 0x20010DB8_0C0D0000 << 64

# Register fields
INJECT_GO = 1 << 0
INJECT_SKIPPED = 1 << 1
INJECT_BITS_SHIFT = 2
INJECT_LANE_SHIFT = 8
INJECT_TARGET_SHIFT = 16
INJECT_ALLOCATOR = 1 << 24
ERRLOG_ADDRESS_MASK = 0xFFFFF
ERRLOG_TABLE_SHIFT = 20
ERRLOG_TABLE_MASK = 0x3F
ERRLOG_SOURCE_SHIFT = 26
ERRLOG_SOURCE_MASK = 0x3
ERRLOG_VALID = 1 << 31
ERRLOG_COUNT_MASK = 0x1F
IRQ_COMPLETION = 1 << 0
IRQ_INIT_DONE = 1 << 1
IRQ_ECC_SINGLE = 1 << 2
IRQ_ECC_DOUBLE = 1 << 3
IRQ_LOG_DROP = 1 << 4
IRQ_ALLOC_LOST = 1 << 5
ERRLOG_DROPPED_SHIFT = 16
SOURCE_SCRUB, SOURCE_ALLOCATOR = 2, 3
SOURCE_NAMES = ("lookup", "maintenance", "scrub", "allocator")
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
ZERO_LANES = 1 << 0

AUDIT_NAMES = {
    model.OP_AUDIT_READ: "audit read",
    model.OP_AUDIT_WRITE: "audit write",
    model.OP_AUDIT_REPAIR: "audit repair",
}
commands.OP_NAMES.update(AUDIT_NAMES)


def host_route(vrf, address):
    return vrf, IPV6, address & model.mask(128), HOST_LENGTH


def host_text(route):
    vrf, family, prefix, length = route
    return f"vrf {vrf} {commands.prefix_text(family, prefix, length)}"


def keys_with_homes(bucket_of, buckets, home0, home1, count, draw):
    """Random keys from draw whose way-0 and way-1 buckets, as bucket_of(way, key) gives them, are the ones asked for"""
    found = []
    for _ in range(4000 * count * (1 + (home0 is not None) * buckets + (home1 is not None) * buckets)):
        key = draw()
        if home0 is not None and bucket_of(0, key) != home0:
            continue
        if home1 is not None and bucket_of(1, key) != home1:
            continue
        if key not in found:
            found.append(key)
        if len(found) == count:
            return found
    raise AssertionError(f"stimulus: found {len(found)} of {count} keys for buckets {home0}, {home1}")


def addresses_with_homes(rng, vrf, buckets, home0=None, home1=None, count=1, base=HOST_ANCHOR):
    """Random host addresses whose way-0 and way-1 buckets are the ones asked for"""
    return keys_with_homes(
        lambda way, address: model.host_bucket(way, vrf, address, buckets),
        buckets,
        home0,
        home1,
        count,
        lambda: base | rng.getrandbits(64),
    )


def layout_addresses(rng, vrf, buckets, names0, names1, order, find=addresses_with_homes):
    """One key for each home pair of a cuckoo chain layout, its named buckets drawn at random"""
    names = dict(zip(names0, rng.sample(range(buckets), len(names0))))
    names.update(zip(names1, rng.sample(range(buckets), len(names1))))
    addresses = []
    for home0, home1 in order:
        fresh = [
            address
            for address in find(rng, vrf, buckets, names[home0], names[home1], count=4)
            if address not in addresses
        ]
        addresses.append(fresh[0])
    return addresses


def longest_chain_keys(rng, vrf, table, find=addresses_with_homes):
    """Keys, in insert order, whose last insert into an empty table needs a chain of the bound's eight moves.

    The keys follow the bucket layout of the cuckoo chain case, on buckets drawn at random.
    Returns None when the placement model does not give that chain."""
    addresses = layout_addresses(
        rng, vrf, table.buckets, cuckoo_chain.NAMES0, cuckoo_chain.NAMES1, cuckoo_chain.homes_in_order(), find
    )

    # Check the placement: no move before the last insert, then eight moves after a repeat
    for address in addresses[:-1]:
        placement = table.insert(vrf, address, (0, 0))
        if placement.slot is None or placement.chain:
            return None
    placement = table.plan(vrf, addresses[-1])
    if placement.failures != ["repeat"] or len(placement.chain) != cuckoo_chain.MOVES:
        return None
    return addresses


def longest_chain_hosts(rng, build, vrf):
    """Host routes, in insert order, whose last insert needs a chain of the bound's eight moves, or None"""
    addresses = longest_chain_keys(rng, vrf, host_table.HostTable(build.host_buckets))
    return None if addresses is None else [host_route(vrf, address) for address in addresses]


def first_home_chain_hosts(rng, build, vrf):
    """Host routes in insert order and the route deleted before the last insert, which then needs
    a chain of eight moves from its first home.

    The routes follow the first-home layout of the cuckoo chain case, on buckets drawn at random.
    Returns None when the placement model does not give that chain."""
    buckets = build.host_buckets
    addresses = layout_addresses(
        rng,
        vrf,
        buckets,
        cuckoo_chain.FIRST_NAMES0,
        cuckoo_chain.FIRST_NAMES1,
        cuckoo_chain.first_home_order(),
    )
    routes = [host_route(vrf, address) for address in addresses]
    removed = routes[cuckoo_chain.FIRST_REMOVED]

    # Check the placement: no move before the delete, then eight moves from way 0
    table = host_table.HostTable(buckets)
    for address in addresses[:-1]:
        placement = table.insert(vrf, address, (0, 0))
        if placement.slot is None or placement.chain:
            return None
    table.delete(vrf, removed[2])
    placement = table.plan(vrf, addresses[-1])
    if placement.failures or len(placement.chain) != cuckoo_chain.MOVES or placement.chain[0][0] != 0:
        return None
    return routes, removed


# Audit commands and their expectations
@dataclass
class Audit(model.Command):
    """An audit command with the statuses the test accepts, the broken word a commit repairs and
    the change to the model's tables that a commit makes"""

    expect: tuple = (STATUS_OK,)
    repairs: object = None
    changes: object = None
    completion: object = None


def audit(opcode, table, address, lane=0, data=0, flags=0, expect=(STATUS_OK,), repairs=None, changes=None):
    fields = {"table": table, "address": address, "lane": lane, "data": data}
    return Audit(opcode, fields, flags, expect=tuple(expect), repairs=repairs, changes=changes)


def audit_text(command):
    fields = command.fields
    text = f"{AUDIT_NAMES[command.opcode]} table {fields['table']} address {fields['address']} lane {fields['lane']}"
    if command.opcode != model.OP_AUDIT_READ:
        text += f" data {fields['data']:#x}"
    return text + (" ZERO_LANES" if command.flags & ZERO_LANES else "")


# Reference model with the host table placed
class HostRouteModel(commands.RouteModel):
    """Route model whose /128 routes are placed by the specification's cuckoo procedure"""

    def __init__(self, build):
        self.placement = host_table.HostTable(model.BUILDS[build.name].host_buckets)
        self.last_placement = None
        super().__init__(build)

    def reset(self):
        super().reset()
        self.placement.reset()

    @staticmethod
    def is_host(command):
        fields = command.fields
        return (
            command.opcode in commands.ROUTE_OPS
            and fields["family"] & 1 == IPV6
            and fields["length"] == HOST_LENGTH
        )

    def decide(self, command, device_status, strict):
        if not self.is_host(command):
            return self._trie_decide(command, device_status, strict)
        tables = self.tables()
        status, changed_tables = self._apply(command, tables)
        fields = command.fields
        vrf, address = fields["vrf"], fields["prefix"] & model.mask(128)
        placement = None

        # Check the words the command reads, then the room an insert needs
        if status in (STATUS_OK, model.STATUS_EXISTS, model.STATUS_NOT_FOUND):
            reads = [(way, bucket) for way, bucket in enumerate(self.placement.homes(vrf, address))]
            if status == STATUS_OK and command.opcode == model.OP_ROUTE_INSERT:
                placement = self.placement.plan(vrf, address)
                reads = placement.reads
            if any(model.word_host(way, bucket) in tables.broken for way, bucket in reads):
                status = STATUS_ECC_ERROR
        if status == STATUS_OK and placement is not None and not placement.fits:
            status = STATUS_TABLE_FULL

        # Place the entry only when both sides agree that the command worked
        changed = status == STATUS_OK and device_status == STATUS_OK
        if changed:
            route = (fields["kind"] & 1, fields["index"]) if "kind" in fields else None
            if command.opcode == model.OP_ROUTE_INSERT:
                placement = self.placement.insert(vrf, address, route)
            elif command.opcode == model.OP_ROUTE_REPLACE:
                self.placement.replace(vrf, address, route)
            else:
                self.placement.delete(vrf, address)
        self.last_placement = placement
        self.publish(changed_tables if changed else tables)
        return status

    def _trie_decide(self, command, device_status, strict):
        """ECC_ERROR exactly when a word on the command's path or in an array it copies is broken"""
        tables = self.tables()
        walk = command.opcode in commands.ROUTE_OPS and command.fields["length"] <= model.WALK_TOP[command.fields["family"] & 1]
        if walk and tables.broken:
            status, _ = self._apply(command, tables)
            if status in (STATUS_OK, model.STATUS_EXISTS, model.STATUS_NOT_FOUND):
                walked, copied = trie_reads(tables, command, status)
                if any(word in tables.broken for word in walked + copied):
                    self.publish(tables)
                    return STATUS_ECC_ERROR
        return super().decide(command, device_status, strict)


def trie_reads(tables, command, status):
    """Words that a trie route command with this model status reads: the path it walks, then the
    words of every array it copies.

    The walk starts at the root word, or at the short word for /0 to /7, and goes down the nodes
    that exist on the prefix's path to the prefix's own node, stopping at the first broken word. A
    successful insert copies the result array of the prefix's node, or the child array that gains
    its first new node. A successful delete copies what stays of the result array, and of each
    child array that loses a node emptied by the delete. A replace and a failed command copy
    nothing."""
    fields = command.fields
    vrf, family, length = fields["vrf"], fields["family"] & 1, fields["length"]
    width = model.ADDRESS_BITS[family]
    address = fields["prefix"] & model.mask(width)
    routes = tables.routes.get((vrf, family), {})
    route = (model.prefix_bits(address, family, length), length)

    def under(depth, path):
        """Walk routes of depth bits or more that start with path"""
        return [
            (bits, other)
            for other, prefixes in routes.items()
            if depth <= other <= model.WALK_TOP[family]
            for bits in prefixes
            if bits >> (other - depth) == path
        ]

    def children(stage, leaving):
        """Stage nodes under the prefix's parent node, less the ones leaving"""
        parent = model.prefix_bits(address, family, 4 * stage)
        paths = {bits >> (other - 4 * stage - 4) for bits, other in under(4 * stage, parent) if other >= 4 * stage + 4}
        return [model.word_node(vrf, family, stage, path) for path in sorted(paths - set(leaving))]

    # Walk the path
    if length < trie_shape.STRIDE:
        walked = [model.word_short_a(vrf, family)]
        owner, top, last = 0, 3, 0
    elif length < 2 * trie_shape.STRIDE:
        walked = [model.word_short_b(vrf, family, address >> (width - 4))]
        owner, top, last = 4, 7, 0
    else:
        walked = [model.word_root(vrf, family, address >> (width - 8))]
        last = trie_shape.route_stage(family, length)
        owner = 4 * last + 4
        top = owner + 3 if last < model.LAST_STAGE[family] else owner + 4
        for stage in range(1, last + 1):
            if walked[-1] in tables.broken or not tables.has_longer(vrf, family, address, 4 * stage + 4):
                break
            walked.append(model.word_node(vrf, family, stage, model.prefix_bits(address, family, 4 * stage + 4)))
    if status != model.STATUS_OK or command.opcode == model.OP_ROUTE_REPLACE:
        return walked, []

    # Copy the result array that changes, less the route a delete removes
    others = [entry for entry in under(owner, model.prefix_bits(address, family, owner)) if entry[1] <= top]
    copied = [model.word_result(vrf, family, bits, other) for bits, other in sorted(others) if (bits, other) != route]
    if last == 0:
        return walked, copied

    # Copy the child array that takes an insert's first new node
    exists = [tables.has_longer(vrf, family, address, 4 * stage + 4) for stage in range(1, last + 1)]
    if command.opcode == model.OP_ROUTE_INSERT:
        if all(exists):
            return walked, copied
        first = exists.index(False) + 1
        return walked, children(first, []) if first > 1 else []

    # Copy each child array that loses a node the delete empties, up to the first node that stays
    for stage in range(last, 0, -1):
        own = model.prefix_bits(address, family, 4 * stage + 4)
        if any(entry != route for entry in under(4 * stage + 4, own)):
            break
        if stage > 1:
            copied += children(stage, [own])
    return walked, copied


# Lookup traffic with aliases of the host routes
class HostTraffic(stimulus.RouteTraffic):
    """Route traffic that also sends lookups whose key bits equal a host route but must miss it.

    An alias is (vrf, family, dst_addr) with the whole 128-bit address field as sent."""

    def __init__(self, build, seed):
        super().__init__(build, seed)
        self.aliases = []
        self.alias_share = 0.3
        self.aliases_sent = 0

    def __call__(self):
        rng = self.rng
        if self.aliases and rng.random() < self.alias_share:
            vrf, family, address = rng.choice(self.aliases)
            self.aliases_sent += 1
            return dataclasses.replace(request(rng, vrf, family, address), dst_addr=address)
        return super().__call__()


def vrf_aliases(build, vrf, address):
    """IPv6 lookups of a host address with VRFs past the last that share the VRF's low bits"""
    vrfs = {vrf + step for step in (build.vrf_count, 2 * build.vrf_count, 512, 1024 - build.vrf_count)}
    vrfs.add(stimulus.VRF_FIELD_VALUES - build.vrf_count + vrf)
    return [(alias, IPV6, address) for alias in sorted(vrfs) if build.vrf_count <= alias < stimulus.VRF_FIELD_VALUES]


# Random host route commands
class HostChurn:
    """/128 inserts, replaces and deletes under the route churn's IPv6 anchors, a fifth of them on
    addresses that share one pair of homes so that chains and the stash are used"""

    def __init__(self, rng, build, live_target=96, crowded=12):
        self.rng = rng
        self.build = build
        self.live_target = live_target
        self.vrfs = list(range(min(build.vrf_count, 8)))
        anchor = stimulus.ANCHORS[IPV6][0]
        self.crowded = addresses_with_homes(rng, 0, build.host_buckets, 2, 9, count=crowded, base=anchor)
        self.live = set()

    def candidate(self):
        rng = self.rng
        if rng.random() < 0.2:
            return host_route(0, rng.choice(self.crowded))
        vrf = rng.choice(self.vrfs)
        base = rng.choice(stimulus.ANCHORS[IPV6]) ^ vrf << 116
        return host_route(vrf, base | rng.getrandbits(64))

    def __call__(self):
        """One command and the route it names"""
        rng = self.rng
        live = self.live
        weights = {
            "insert": 30 if len(live) < self.live_target else 6,
            "insert_present": 4,
            "replace": 22,
            "replace_absent": 3,
            "delete": 12 if len(live) < self.live_target else 30,
            "delete_absent": 3,
        }
        if not live:
            for name in ("insert_present", "replace", "delete"):
                weights[name] = 0
        kind = rng.choices(list(weights), list(weights.values()))[0]
        index, route_kind = stimulus.route_index(rng)
        if kind in ("insert", "replace_absent", "delete_absent"):
            target = self.candidate()
            while target in live:
                target = self.candidate()
            if kind == "insert":
                live.add(target)
                return commands.insert(*target, index, route_kind), target
            if kind == "replace_absent":
                return commands.replace(*target, index, route_kind), target
            return commands.delete(*target), target
        target = rng.choice(sorted(live))
        if kind == "insert_present":
            return commands.insert(*target, index, route_kind), target
        if kind == "replace":
            return commands.replace(*target, index, route_kind), target
        live.discard(target)
        return commands.delete(*target), target


# Command runner with audits and error injection
@dataclass
class Injection:
    """An ECC_INJECT run, ordered with the commands as a version of its own"""

    word: object
    text: str
    number: int = None
    finished: int = None
    skipped: bool = False
    command: object = None
    done: Event = field(default_factory=Event)


class HostRunner(commands.CommandRunner):
    """Command runner that also checks audit completions and orders injections among commands"""

    def __init__(self, test, window=8):
        super().__init__(test, window)
        self.audits = []

    # Error injection
    async def inject(self, table, address, lane, bits, word, allocator=False):
        """Invert bits of one lane; word is the model word that a double-bit error breaks.

        With allocator set, table is an allocator id and address a bitmap word {class, word index}."""
        registers = self.registers
        target = f"allocator {table} bitmap word {address:#x}" if allocator else f"table {table} address {address} lane {lane}"
        injection = Injection(word if bits == 2 else None, f"inject {bits} bits in {target}")
        injection.number = self.scoreboard.command_pushed(self.test.cycle)
        self.open.append(injection)
        self.idle.clear()
        await registers.write("ECC_INJECT_ADDR", address)
        value = INJECT_GO | bits << INJECT_BITS_SHIFT | lane << INJECT_LANE_SHIFT | table << INJECT_TARGET_SHIFT
        if allocator:
            value |= INJECT_ALLOCATOR
        await registers.write("ECC_INJECT", value)
        for _ in range(400):
            state = await registers.read("ECC_INJECT")
            if not state & INJECT_GO:
                break
        else:
            self.fail(injection.text, "ECC_INJECT.GO back at 0 within 400 reads", f"ECC_INJECT {state:#x}")
        injection.finished = self.test.cycle
        injection.skipped = bool(state & INJECT_SKIPPED)
        if injection.skipped:
            self.fail(injection.text, "SKIPPED clear, no write reached the word", f"ECC_INJECT {state:#x}")
        self.logger.info(f"{injection.text}: done in cycle {injection.finished}")
        self._retire_injections()
        await injection.done.wait()
        return injection

    def _retire_injections(self, force=False):
        while self.open and isinstance(self.open[0], Injection):
            injection = self.open[0]
            if injection.finished is None:
                if not force:
                    return
                self.fail(injection.text, "GO back at 0 before a later command completes", "still running")
                injection.finished = self.test.cycle
            self.open.popleft()
            tables = self.model.tables()
            if injection.word is not None and not injection.skipped:
                tables = tables.with_broken(injection.word)
            self.model.publish(tables)
            self.scoreboard.command_completed(injection.number, injection.finished)
            injection.done.set()
        self.wake_pusher.set()
        if not self.open and not self.waiting:
            self.idle.set()

    # Completions
    def _complete(self, completion, response, counted):
        self._retire_injections(force=True)
        if not self.open or not isinstance(self.open[0].command, Audit):
            super()._complete(completion, response, counted)
            self._retire_injections()
            return
        ticket = self.open.popleft()
        command = ticket.command
        counted = self.dated(ticket, counted)
        ticket.counted = counted
        ticket.status = completion.status
        command.completion = completion
        text = f"{audit_text(command)} (seq {ticket.seq})"
        plain = command.opcode != model.OP_AUDIT_READ
        if response != 0 or (completion.seq, completion.opcode, completion.reserved) != (
            ticket.seq,
            command.opcode,
            0,
        ):
            self.fail(text, f"record seq {ticket.seq} opcode {command.opcode:#04x}, OKAY", f"{completion}")
        if plain and (completion.ecc or completion.data):
            self.fail(text, "ecc and data zero", f"ecc {completion.ecc} data {completion.data:#x}")
        if completion.status not in command.expect:
            expected = " or ".join(status_name(status) for status in command.expect)
            self.fail(text, f"status {expected}", f"status {status_name(completion.status)} in cycle {counted}")

        # An audit write or repair that commits clears the broken word it names
        tables = self.model.tables()
        if plain and completion.status == STATUS_OK and command.repairs is not None:
            tables = tables.with_broken(command.repairs, False)
        if plain and completion.status == STATUS_OK and command.changes is not None:
            tables = command.changes(tables)
        self.model.publish(tables)
        self.audits.append(command)
        self.statuses[(command.opcode, completion.status)] += 1
        self.scoreboard.command_completed(ticket.number, counted)
        ticket.done.set()
        self.wake_pusher.set()
        if not self.open and not self.waiting:
            self.idle.set()
        self._retire_injections()


# Register helpers
async def error_log(registers):
    """Every error log entry as (table, address, source), oldest first, popping them"""
    entries = []
    status = await registers.read("ERRLOG_STATUS")
    for _ in range(status & ERRLOG_COUNT_MASK):
        head = await registers.read("ERRLOG_HEAD")
        if head & ERRLOG_VALID:
            entries.append(
                (
                    head >> ERRLOG_TABLE_SHIFT & ERRLOG_TABLE_MASK,
                    head & ERRLOG_ADDRESS_MASK,
                    head >> ERRLOG_SOURCE_SHIFT & ERRLOG_SOURCE_MASK,
                )
            )
        await registers.write("ERRLOG_POP", 1)
    return entries


def entry_text(entry):
    table, address, source = entry
    return f"table {table} address {address} source {SOURCE_NAMES[source]}"


def log_text(entries):
    return "; ".join(entry_text(entry) for entry in entries) or "empty"


# Audit walk of the trie
class TrieWalker:
    """Follows a key from its root word to a stage node by audit reads, from the word formats"""

    def __init__(self, runner, build):
        self.runner = runner
        self.geometry = trie.BUILDS[build.name]

    async def read(self, table, address):
        command = audit(model.OP_AUDIT_READ, table, address)
        await self.runner.run(command)
        completion = command.completion
        if completion is None or completion.status != STATUS_OK:
            raise AssertionError(f"{audit_text(command)} did not complete with OK")
        return completion.data

    async def node(self, vrf, family, key, stage):
        """(table, address, word) of the stage node on the key's path"""
        width = model.ADDRESS_BITS[family]
        walk_key = key << (128 - width)
        nibble = [walk_key >> (124 - 4 * position) & 0xF for position in range(32)]
        root = (vrf << 9) | (family << 8) | (nibble[0] << 4) | nibble[1]
        valid, address = self.geometry.split_root(await self.read(trie.TABLE_ROOT, root))
        if not valid:
            raise AssertionError(f"stimulus: root word {root} of vrf {vrf} is not valid")
        for level in range(1, stage + 1):
            table = trie.node_table(level)
            word = await self.read(table, address)
            if level == stage:
                return table, address, word
            _, external, child_base, _ = self.geometry.split_node(word)
            branch = nibble[level + 1]
            if not external >> branch & 1:
                raise AssertionError(f"stimulus: stage {level} node has no child on nibble {branch}")
            address = child_base + bin(external & ((1 << branch) - 1)).count("1")
        raise AssertionError(f"stimulus: stage {stage} out of range")


def placement_text(placement):
    if placement is None:
        return "none"
    if placement.stash is not None:
        return f"stash entry {placement.stash} after chains failed ({', '.join(placement.failures)})"
    if placement.slot is None:
        return f"no room, chains failed ({', '.join(placement.failures)})"
    if placement.chain:
        return f"way {placement.slot[0]} bucket {placement.slot[1]} slot {placement.slot[2]} after {len(placement.chain)} moves"
    return f"way {placement.slot[0]} bucket {placement.slot[1]} slot {placement.slot[2]}"

