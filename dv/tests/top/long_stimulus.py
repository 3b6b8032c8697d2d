"""Long IPv6 prefixes, anchor placement and anchor audits for the long-prefix tests"""

from collections import Counter

import anchor_table
import apl_model as model
import host_stimulus as host
import route_commands as commands
import route_stimulus as stimulus
import trie_image as trie
import trie_shape
from anchor_table import AnchorTable
from apl_model import IPV6, STATUS_ECC_ERROR, STATUS_OK, STATUS_TABLE_FULL
from route_commands import delete, insert

LONG_BASE = 0x20010DB8_0E000000
ECC_NAMES = ("clean", "corrected", "uncorrectable")


def long_route(vrf, upper, low, length):
    """(vrf, family, prefix, length) of a long prefix in the /64 upper"""
    address = upper << 64 | (low & model.mask(64))
    return vrf, IPV6, stimulus.top_bits(IPV6, address, length), length


def upper_of(route):
    return route[2] >> 64


def uppers_with_homes(rng, vrf, buckets, home0=None, home1=None, count=1, base=LONG_BASE):
    """Random /64s (address bits 127:64) whose anchor buckets in way 0 and way 1 are the ones asked for"""
    return host.keys_with_homes(
        lambda way, upper: model.anchor_bucket(way, vrf, upper, buckets),
        buckets,
        home0,
        home1,
        count,
        lambda: base ^ rng.getrandbits(24),
    )


def node_bits(build):
    """Width of a node word, which a trie entry holds in its payload"""
    geometry = trie.BUILDS[build.name]
    return geometry.result_ptr_width + geometry.node_ptr_width + trie.EXTERNAL_BITS + trie.INTERNAL_BITS


def command_reads(tables, vrf, address, length):
    """Extension nodes that a command on a long prefix walks, from bank 2 to the prefix's own node"""
    if len(tables.long_prefixes(vrf, address >> 64)) < 2:
        return []
    reads = []
    for stage in range(model.EXTENSION_STAGES[0], model.extension_stage(length) + 1):
        depth = model.extension_depth(stage)
        if not tables.has_longer(vrf, IPV6, address, depth, top=model.LONG_LENGTHS[-1]):
            break
        word = model.word_extension(vrf, stage, model.prefix_bits(address, IPV6, depth))
        reads.append(word)
        if word in tables.broken:
            break
    return reads


def lost_words(prefixes):
    """Words per allocator of the extension trie of one /64, which stay allocated once its anchor is invalidated"""
    words = Counter()
    for (allocator, size_class), count in trie_shape.long_arrays(set(prefixes)).items():
        words[allocator] += count << size_class
    return words


class LongRouteModel(host.HostRouteModel):
    """Route model that also places the anchor entry of every /64 that holds a long prefix"""

    def __init__(self, build):
        self.anchors = AnchorTable(max(1, model.BUILDS[build.name].anchor_buckets))
        self.lost = Counter()
        super().__init__(build)

    def reset(self):
        super().reset()
        self.anchors.reset()
        self.lost = Counter()

    def is_long(self, command):
        fields = command.fields
        return (
            command.opcode in commands.ROUTE_OPS
            and self.build.ext_depth
            and fields["family"] & 1 == IPV6
            and fields["length"] in model.LONG_LENGTHS
        )

    def decide(self, command, device_status, strict):
        if not self.is_long(command):
            return super().decide(command, device_status, strict)
        tables = self.tables()
        status, changed_tables = self._apply(command, tables)
        fields = command.fields
        vrf, length = fields["vrf"], fields["length"]
        address = stimulus.top_bits(IPV6, fields["prefix"] & model.mask(128), length)
        upper = address >> 64
        inserting = command.opcode == model.OP_ROUTE_INSERT
        new_anchor = status == STATUS_OK and inserting and self.anchors.find(vrf, upper) is None
        placement = None

        # Check the anchor buckets and the path the command reads, then the anchor place
        if status in (STATUS_OK, model.STATUS_EXISTS, model.STATUS_NOT_FOUND):
            buckets = list(enumerate(self.anchors.homes(vrf, upper)))
            if new_anchor:
                placement = self.anchors.plan(vrf, upper)
                buckets = placement.reads
            if tables.broken:
                reads = [model.word_anchor(way, bucket) for way, bucket in buckets]
                reads += command_reads(tables, vrf, address, length)
                if any(word in tables.broken for word in reads):
                    status = STATUS_ECC_ERROR
        if status == STATUS_OK and placement is not None and not placement.fits:
            status = STATUS_TABLE_FULL
        elif status == STATUS_OK and inserting and device_status == STATUS_TABLE_FULL and not strict:
            status = STATUS_TABLE_FULL

        # Follow the anchor only when both sides agree that the command worked
        changed = status == STATUS_OK and device_status == STATUS_OK
        if changed and new_anchor:
            placement = self.anchors.insert(vrf, upper, None)
        elif changed and not changed_tables.long_prefixes(vrf, upper) and self.anchors.find(vrf, upper):
            self.anchors.delete(vrf, upper)
        self.last_placement = placement
        self.publish(changed_tables if changed else tables)
        return status

    def form(self, vrf, upper):
        """"inline", "trie" or None for the anchor of a /64 in the current version"""
        count = len(self.tables().long_prefixes(vrf, upper))
        return None if not count else "inline" if count == 1 else "trie"

    def clear_anchors(self, way, bucket, keys=None):
        """Model change of an audit write or repair of an anchor bucket, which invalidates its four entries.

        keys names the /64s that the bucket held, as audit reads found them; by default the placement's."""

        def change(tables):
            held = keys
            placed = self.anchors.clear_bucket(way, bucket)
            if held is None:
                held = placed
            for vrf, upper in held:
                location = self.anchors.find(vrf, upper)
                if location is not None:
                    self.anchors._put(location, None)
                self.lost.update(lost_words(tables.long_prefixes(vrf, upper)))
                tables = anchor_table.without_long(tables, vrf, upper)
            return tables

        return change

    def anchored(self):
        """Every /64 that holds a long prefix in the current version"""
        keys = set()
        for vrf, family, prefix, length in self.present():
            if family == IPV6 and length in model.LONG_LENGTHS:
                keys.add((vrf, prefix >> 64))
        return keys


def anchor_text(route_model, build):
    """Anchor table occupancy and the forms of its entries"""
    anchors = route_model.anchors
    tables = route_model.tables()
    forms = Counter(len(tables.long_prefixes(*entry.key)) > 1 for entry in anchors.entries())
    slots = 2 * build.anchor_buckets * anchor_table.SLOTS
    return (
        f"{forms[False]} inline and {forms[True]} trie anchors, {sum(forms.values()) - anchors.stash_count()} of "
        f"{slots} way slots and {anchors.stash_count()} stash entries in use"
    )


# Anchor audits
async def read_lanes(runner, table, address, lanes):
    """Lane data and ECC status of every lane of one word, by audit read"""
    reads = [host.audit(model.OP_AUDIT_READ, table, address, lane) for lane in range(lanes)]
    await runner.run_all(reads)
    datas, eccs = [], []
    for command in reads:
        completion = command.completion
        if completion is None or completion.status != STATUS_OK:
            runner.fail(host.audit_text(command), "status OK", f"{completion}")
            datas.append(0)
            eccs.append(None)
            continue
        datas.append(completion.data)
        eccs.append(completion.ecc)
    return datas, eccs


async def read_bucket(runner, way, bucket):
    """The four stored entries of one anchor bucket and the ECC status of its lanes"""
    datas, eccs = await read_lanes(runner, anchor_table.TABLE_WAYS[way], bucket, len(anchor_table.BUCKET_LANES))
    return anchor_table.bucket_entries(datas), eccs


async def read_stash(runner, index):
    datas, eccs = await read_lanes(runner, anchor_table.TABLE_STASH, index, len(anchor_table.STASH_LANES))
    return anchor_table.StoredEntry.decode(anchor_table.join_lanes(datas, anchor_table.STASH_LANES)), eccs


async def find_anchor(runner, anchors, vrf, upper):
    """Where the device holds the anchor of a /64, as ("way", way, bucket, slot) or ("stash", index), and the entry"""
    for way, bucket in enumerate(anchors.homes(vrf, upper)):
        entries, _ = await read_bucket(runner, way, bucket)
        for slot, entry in enumerate(entries):
            if entry.valid and entry.key == (vrf, upper):
                return ("way", way, bucket, slot), entry
    for index in range(anchor_table.STASH_ENTRIES):
        entry, _ = await read_stash(runner, index)
        if entry.valid and entry.key == (vrf, upper):
            return ("stash", index), entry
    return None, None


async def audit_anchors(test, when, tables=None, broken=()):
    """Read every lane of the anchor ways and stash and compare them with the model's placement.

    Lanes of words in broken are read but not compared. Returns the number of lanes that differ."""
    runner = test.runner
    placement = test.model.anchors
    current = test.model.tables()
    bits = node_bits(test.build)
    tables = tables or anchor_table.TABLE_WAYS + (anchor_table.TABLE_STASH,)
    reads = []
    for table in tables:
        if table == anchor_table.TABLE_STASH:
            depth, lanes = anchor_table.STASH_ENTRIES, len(anchor_table.STASH_LANES)
        else:
            depth, lanes = test.build.anchor_buckets, len(anchor_table.BUCKET_LANES)
        for address in range(depth):
            for lane in range(lanes):
                reads.append(host.audit(model.OP_AUDIT_READ, table, address, lane))
    for first in range(0, len(reads), 32):
        await runner.run_all(reads[first : first + 32])
    wrong = 0
    for command in reads:
        fields = command.fields
        table, address, lane = fields["table"], fields["address"], fields["lane"]
        completion = command.completion
        if (table, address) in broken:
            continue
        if completion is None or completion.status != STATUS_OK:
            wrong += 1
            runner.fail(f"{host.audit_text(command)} {when}", "status OK", f"{completion}")
            continue
        value, care = placement.lane(table, address, lane, current, bits)
        if completion.ecc != host.ECC_CLEAN:
            wrong += 1
            runner.fail(f"{host.audit_text(command)} {when}", "ecc 0 (clean)", f"ecc {completion.ecc}")
        elif completion.data & care != value:
            wrong += 1
            runner.fail(
                f"{host.audit_text(command)} {when}", f"lane data {value:#x} under mask {care:#x}", f"{completion.data:#x}"
            )
    anchors = sum(1 for _ in placement.entries())
    test.logger.info(
        f"anchor audit {when}: {len(reads)} lanes read, {wrong} differ from the placement, {anchors} anchors "
        f"with {placement.stash_count()} in the stash"
    )
    return wrong


class ExtensionWalker:
    """Follows a key from its anchor entry down the extension banks by audit reads"""

    def __init__(self, runner, model_of_routes):
        self.runner = runner
        self.model = model_of_routes
        self.geometry = trie.BUILDS[model_of_routes.build.name]
        self.bits = node_bits(model_of_routes.build)

    async def read(self, table, address):
        command = host.audit(model.OP_AUDIT_READ, table, address)
        await self.runner.run(command)
        completion = command.completion
        if completion is None or completion.status != STATUS_OK:
            raise AssertionError(f"{host.audit_text(command)} did not complete with OK")
        return completion.data

    async def path(self, vrf, key):
        """(stage, table, address, word) of every extension node on the key's path, bank 2 first"""
        _, entry = await find_anchor(self.runner, self.model.anchors, vrf, key >> 64)
        if entry is None or entry.form != anchor_table.FORM_TRIE:
            return []
        word = entry.payload & model.mask(self.bits)
        nodes = []
        for stage in range(1, model.EXTENSION_STAGES[-1]):
            _, external, child_base, _ = self.geometry.split_node(word)
            nibble = key >> (124 - 4 * (15 + stage)) & 0xF
            if not external >> nibble & 1:
                break
            address = child_base + bin(external & model.mask(nibble)).count("1")
            table = anchor_table.extension_table(stage + 1)
            word = await self.read(table, address)
            nodes.append((stage + 1, table, address, word))
        return nodes


def extension_word(vrf, key, stage):
    """Model word of the extension node on a key's path at stage"""
    return model.word_extension(vrf, stage, model.prefix_bits(key, IPV6, model.extension_depth(stage)))


# Random long-prefix commands
class LongChurn(stimulus.Churn):
    """The route churn with a larger share of long prefixes, under /64s that some of them share"""

    def __init__(self, rng, build, traffic, live_target, long_share=0.4):
        super().__init__(rng, build, traffic, live_target)
        self.long_share = long_share

    def __call__(self):
        rng = self.rng
        if rng.random() >= self.long_share:
            return super().__call__()
        index, route_kind = stimulus.route_index(rng)
        present = sorted(route for route in self.shadow if route[1] == IPV6 and route[3] in model.LONG_LENGTHS)
        # Keep about half of the live target in long prefixes
        draw = rng.random()
        deletes = 0.15 if len(present) < self.live_target // 2 else 0.45
        if present and draw < deletes:
            target = rng.choice(present)
            self.shadow.discard(target)
            return self.disguise(delete(*target))
        if present and draw < deletes + 0.2:
            return self.disguise(commands.replace(*rng.choice(present), index, route_kind))
        target = self.pool.long_prefix()
        if present and rng.random() < 0.5:
            neighbour = rng.choice(present)
            target = long_route(neighbour[0], upper_of(neighbour), target[2], target[3])
        self.traffic.aim(*target)
        if target in self.shadow:
            return insert(*target, index, route_kind)
        if draw < deletes + 0.25:
            return delete(*target)
        self.shadow.add(target)
        return self.disguise(insert(*target, index, route_kind))
