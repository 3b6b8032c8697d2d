"""Top-level range matcher tests"""

import os
import random
import sys
from dataclasses import dataclass
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env"), str(DV / "tests" / "cases")]

import pyuvm  # noqa: E402

import acl_model  # noqa: E402
import acl_stimulus as stimulus  # noqa: E402
import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
from acl_stimulus import audit, field_mask, field_value, range_swap, range_write, rule_insert  # noqa: E402
from apl_scoreboard import ResultPairs  # noqa: E402
from test_top_acl import REDIRECTS, AclTest  # noqa: E402

SEED = 5113
PORT_TOP = 0xFFFF
SOURCE, DESTINATION = 0, 1
FIELD_NAMES = ("source", "destination")

# Labels of a region: its index in bits 5:0, bit 6 set in every region, and bits 15:7 fixed per
# index, so that the rules compare every label bit
INDEX_BITS = 6
PRESENT = 1 << INDEX_BITS
REGION_BITS = INDEX_BITS + 1

# The rule of this destination index matches on the source index alone, because the fill
# layout shadows the destination entry that carries the index
SOURCE_ONLY_RULE = 40

# Share of lookups whose second port is drawn at random, which mostly gives no rule
RANDOM_PARTNER = 0.15
SHADOW_SHARE = 0.2

FILL_CYCLES = 36000
SETTLE_CYCLES = 1500
LAYOUT_CYCLES = 9000


@dataclass
class Layout:
    """64 range entries under the name that the report gives them"""

    name: str
    entries: tuple

    @classmethod
    def build(cls, name, rows):
        entries = tuple(model.RangeEntry(valid, boundary, labels) for valid, boundary, labels in rows)
        return cls(name, entries)

    def writes(self, field):
        return [
            range_write(field, number, entry.boundary, entry.labels, entry.valid)
            for number, entry in enumerate(self.entries)
        ]


def region_index(entries, port):
    """Index carried by the labels that the model gives the port, or None below every boundary"""
    labels = model.range_labels(entries, port)
    return labels & model.mask(INDEX_BITS) if labels & PRESENT else None


def selected_entries(entries):
    """Entries that some port selects, keyed by their index"""
    result = {}
    for number, entry in enumerate(entries):
        if entry.valid and model.range_labels(entries, entry.boundary) == entry.labels:
            result[entry.labels & model.mask(INDEX_BITS)] = number
    return result


def boundary_points(entries):
    """Ports at, one below and one above every boundary that selects its entry"""
    points = set()
    for number in selected_entries(entries).values():
        boundary = entries[number].boundary
        points.update(port for port in (boundary - 1, boundary, boundary + 1) if 0 <= port <= PORT_TOP)
    return sorted(points)


def region_ports(entries):
    """Ports at the edges of every selected region, keyed by index"""
    points = boundary_points(entries)
    result = {}
    for port in points:
        index = region_index(entries, port)
        if index is not None:
            result.setdefault(index, []).append(port)
    return result


# Layouts
def labels_for(index):
    upper = (index * 0x2B5 + 0x0D3) & model.mask(16 - REGION_BITS)
    return index | PRESENT | upper << REGION_BITS


def sorted_boundaries(rng, fixed, count):
    """Distinct boundaries, none below the lowest fixed one"""
    values = set(fixed)
    while len(values) < count:
        values.add(rng.randrange(min(fixed), PORT_TOP + 1))
    return sorted(values)


def fill_layouts(rng):
    """Every entry valid and sorted. The destination field starts at 0, holds an equal pair and
    ends at 65535. The source field starts at 1, so port 0 has no region, and ends at 65535."""
    fixed = (0, 1, 2, 79, 80, 81, 443, 444, 1023, 1024, 8080, 65533, 65534, 65535)
    destination = sorted_boundaries(rng, fixed, model.RANGE_ENTRIES - 1)
    pair = destination.index(8080)
    destination.insert(pair, 8080)

    # Give the shadowed entry of the equal pair the index of the source-only rule
    indices = list(range(model.RANGE_ENTRIES))
    indices[pair], indices[SOURCE_ONLY_RULE] = indices[SOURCE_ONLY_RULE], indices[pair]
    fixed = (1, 2, 3, 1023, 1024, 1025, 32767, 32768, 65534, 65535)
    source = sorted_boundaries(rng, fixed, model.RANGE_ENTRIES)
    return (
        Layout.build(
            "fill source", [(1, boundary, labels_for(entry)) for entry, boundary in enumerate(source)]
        ),
        Layout.build(
            "fill destination",
            [(1, boundary, labels_for(indices[entry])) for entry, boundary in enumerate(destination)],
        ),
    )


def permuted_layout(rng, name, boundaries, invalid=(), swapped=()):
    """Sorted boundaries with shuffled indices, some invalid entries and some pairs out of order"""
    indices = list(range(model.RANGE_ENTRIES))
    rng.shuffle(indices)
    boundaries = list(boundaries)
    for entry in swapped:
        boundaries[entry], boundaries[entry + 1] = boundaries[entry + 1], boundaries[entry]
    rows = [
        (0 if entry in invalid else 1, boundary, labels_for(indices[entry]))
        for entry, boundary in enumerate(boundaries)
    ]
    return Layout.build(name, rows)


def rewrite_layouts(rng):
    """Second source and destination layouts and a sparse destination layout"""
    spaced = [1024 * entry for entry in range(model.RANGE_ENTRIES)]
    spaced[-1] = PORT_TOP
    spaced[-2] = PORT_TOP
    source = permuted_layout(rng, "second source", spaced, invalid=(7, 33))
    destination = permuted_layout(
        rng,
        "second destination",
        sorted_boundaries(rng, (100, 101, 65535), model.RANGE_ENTRIES),
        invalid=(3, 20, 21, 50),
        swapped=(12, 44),
    )
    sparse_rows = [(0, rng.getrandbits(16), labels_for(entry)) for entry in range(model.RANGE_ENTRIES)]
    boundaries = (0, 2, 3000, 3001, 20000, 40000, 65534, 65535)
    for entry, boundary in zip(range(0, model.RANGE_ENTRIES, 9), boundaries):
        sparse_rows[entry] = (1, boundary, sparse_rows[entry][2])
    sparse = Layout.build("sparse destination", sparse_rows)
    return source, destination, sparse


# Rules
class RegionRules:
    """One rule per destination index, each requiring its own source index as well"""

    def __init__(self, rng):
        self.partner = list(range(model.RANGE_ENTRIES))
        rng.shuffle(self.partner)
        self.by_source = {source: rule for rule, source in enumerate(self.partner)}

    def commands(self, rng, build):
        result = []
        for rule in range(model.RANGE_ENTRIES):
            value = field_value("src_labels", labels_for(self.partner[rule]))
            mask = field_mask("src_labels")
            if rule == SOURCE_ONLY_RULE:
                value |= field_value("dst_labels", PRESENT)
                mask |= field_value("dst_labels", PRESENT)
            else:
                value |= field_value("dst_labels", labels_for(rule))
                mask |= field_mask("dst_labels")
            value |= rng.getrandbits(model.ACL_KEY_BITS) & ~mask & model.mask(model.ACL_KEY_BITS)
            action = stimulus.random_action(rng, build, REDIRECTS)
            result.append(rule_insert(rule, rng.randrange(16), value, mask, action))
        return result

    def rule_for(self, source, destination):
        """Rule that matches these two indices, or None"""
        if source is None or destination is None:
            return None
        rule = self.by_source[source]
        return rule if rule == SOURCE_ONLY_RULE or rule == destination else None

    def wanted(self, field, index):
        """Index of the other field that makes a rule match, or None when any present index does"""
        if field == DESTINATION:
            return self.partner[index]
        rule = self.by_source[index]
        return None if rule == SOURCE_ONLY_RULE else rule


# Patterns: group 0 takes the pair rules, group 1 the pair rules that group 0 cannot place and
# the source-only rule
PATTERNS = (
    field_mask("src_labels", INDEX_BITS) | field_mask("dst_labels", INDEX_BITS),
    field_mask("src_labels", INDEX_BITS),
)


class Probes:
    """Lookups on the routes with ports at the boundaries of the active tables and the shadows"""

    def __init__(self, test, seed):
        self.test = test
        self.rules = test.region_rules
        self.rng = random.Random(seed)
        self.cache = {}
        self.turn = 0
        self.queues = {}

    # Keep each table with its points, so that its id cannot be given to another table
    def layout_points(self, entries):
        key = id(entries)
        if key not in self.cache:
            self.cache[key] = (entries, boundary_points(entries), region_ports(entries))
        return self.cache[key]

    def next_point(self, field, entries):
        """Cycle through the points of one table in a shuffled order"""
        _, points, _ = self.layout_points(entries)
        if not points:
            return self.rng.getrandbits(16)
        key = (field, id(entries))
        queue = self.queues.get(key)
        if not queue:
            queue = list(points)
            self.rng.shuffle(queue)
            self.queues[key] = queue
        return queue.pop()

    def __call__(self):
        rng = self.rng
        request = self.test.route_traffic()
        tables = self.test.model.tables()
        field = self.turn % 2
        self.turn += 1
        other = 1 - field
        active = tables.ranges[field]
        if tables.shadows[field] != active and rng.random() < SHADOW_SHARE:
            port = self.next_point(field, tables.shadows[field])
        else:
            port = self.next_point(field, active)

        # Place the other port in the region that makes the rule of this one match
        partner_table = tables.ranges[other]
        _, partner_points, partner_regions = self.layout_points(partner_table)
        index = region_index(active, port)
        wanted = None if index is None else self.rules.wanted(field, index)
        if index is None or rng.random() < RANDOM_PARTNER or not partner_points:
            partner = rng.choice(partner_points) if partner_points else rng.getrandbits(16)
        elif wanted is None:
            partner = rng.choice(rng.choice(list(partner_regions.values())))
        elif wanted in partner_regions:
            partner = rng.choice(partner_regions[wanted])
        else:
            partner = rng.getrandbits(16)
        ports = (port, partner) if field == SOURCE else (partner, port)
        request.src_port, request.dst_port = ports
        return request


class RegionTally(ResultPairs):
    """Results whose version window holds one pair of range tables, by layout, region and port"""

    def build_phase(self):
        super().build_phase()
        self.layouts = {}
        self.names = {}
        self.regions = set()
        self.points = set()

    def known_layout(self, field, layout):
        self.layouts[(field, layout.entries)] = layout.name

    def name_of(self, field, entries):
        """Layout name of a table the model holds, looked up once per table object"""
        key = (field, id(entries))
        if key not in self.names:
            self.names[key] = (entries, self.layouts.get((field, entries)))
        return self.names[key][1]

    def count(self, test):
        """Count every result whose window is settled"""
        versions = test.scoreboard.versions
        remaining = []
        for request, seen in self.waiting:
            if not versions.known(seen.cycle):
                remaining.append((request, seen))
                continue
            low = versions.lower(request.cycle)
            high = max(low, min(versions.upper(seen.cycle), test.model.version))
            tables = {
                tuple(id(entries) for entries in test.model.tables(version).ranges)
                for version in range(low, high + 1)
            }
            if len(tables) > 1:
                self.spanning += 1
                outcomes = {
                    test.model.lookup(request.request, version, test.scoreboard.registers).pack()
                    for version in range(low, high + 1)
                }
                self.deciding += len(outcomes) > 1
                continue
            self.single += 1
            self._count_one(test, request.request, seen.result, test.model.tables(low).ranges)
        self.waiting = remaining

    def _count_one(self, test, request, result, ranges):
        ports = (request.src_port, request.dst_port)
        indices = [region_index(ranges[field], ports[field]) for field in (SOURCE, DESTINATION)]
        rule = test.region_rules.rule_for(*indices)
        if rule is None and result.acl_hit:
            return
        if rule is not None and not (result.acl_hit and result.rule_id == rule):
            return
        for field in (SOURCE, DESTINATION):
            if rule is None and indices[field] is not None:
                continue
            name = self.name_of(field, ranges[field])
            if name is not None:
                self.regions.add((name, indices[field]))
                self.points.add((name, ports[field]))


@pyuvm.test()
class RangeTableTest(AclTest):
    """All 64 entries of both range tables under lookups, then rewrites and swaps under lookups"""

    seed_offset = 200
    patterns = PATTERNS
    ready = 1.0
    window = 8
    watchdog_cycles = 600000

    def build_phase(self):
        super().build_phase()
        self.tally = RegionTally("tally", self)

    def connect_phase(self):
        super().connect_phase()
        self.tally.attach(self.env.monitor)

    async def scenario(self):
        rng = random.Random(self.seed + self.seed_offset + 3)
        self.region_rules = RegionRules(rng)
        self.traffic.routes = Probes(self, self.seed + self.seed_offset + 4)

        # Fill both shadows, check that audits still read the empty active tables, then swap
        source, destination = fill_layouts(rng)
        self.known_layout(SOURCE, source)
        self.known_layout(DESTINATION, destination)
        await self.runner.run_all(source.writes(SOURCE) + destination.writes(DESTINATION), strict=True)
        await self.read_tables(entries=(0, 40, 63))
        await self.runner.run_all([range_swap(SOURCE), range_swap(DESTINATION)], strict=True)
        await self.read_tables()
        self.logger.info(f"ranges: both fill layouts active by cycle {self.cycle}")

        # Install one rule per destination region, paired with a source region
        tickets = await self.runner.run_all(self.region_rules.commands(rng, self.build), strict=True)
        placed = sum(1 for ticket in tickets if ticket.status == model.STATUS_OK)
        overflow = sum(1 for entry in acl_model.state_of(self.model.tables(), self.build).overflow if entry)
        self.logger.info(f"ranges: {placed} rules in by cycle {self.cycle}, {overflow} in the overflow array")
        checked = self.scoreboard.figures.checked
        await self.cycles(FILL_CYCLES)
        self.logger.info(
            f"ranges: fill layouts, {self.scoreboard.figures.checked - checked} results checked in "
            f"{FILL_CYCLES} cycles"
        )
        self.report((source, destination), require=True)

        await self.rewrites(rng, source, destination)

    async def rewrites(self, rng, fill_source, fill_destination):
        """Rewrite the tables through their shadows while the lookups run"""
        source, destination, sparse = rewrite_layouts(rng)
        for layout, field in ((source, SOURCE), (destination, DESTINATION), (sparse, DESTINATION)):
            self.known_layout(field, layout)
        checked = self.scoreboard.figures.checked
        versions = self.model.version

        # Load the destination shadow entry by entry with lookups on both copies, then swap
        await self.runner.run_all(destination.writes(DESTINATION), strict=True)
        await self.cycles(SETTLE_CYCLES)
        await self.read_tables(entries=(3, 12, 13, 63))
        await self.runner.run(range_swap(DESTINATION), strict=True)
        await self.cycles(LAYOUT_CYCLES)

        # Load both shadows, swap the source alone, then the destination. The writes and the swap
        # outside the two fields and 64 entries must give BAD_COMMAND and change no shadow entry,
        # including the entries that their low bits name.
        refused = [
            range_write(SOURCE, 127, 5, PRESENT),
            range_write(DESTINATION, model.RANGE_ENTRIES + SOURCE_ONLY_RULE, 7, PRESENT),
            range_write(0xFF, 62, 9, PRESENT),
            range_swap(3),
        ]
        await self.runner.run_all(source.writes(SOURCE) + sparse.writes(DESTINATION) + refused, strict=True)
        await self.runner.run(range_swap(SOURCE), strict=True)
        await self.cycles(LAYOUT_CYCLES)
        await self.runner.run(range_swap(DESTINATION), strict=True)
        await self.cycles(LAYOUT_CYCLES)

        # Move one boundary at a time and swap after each write, back to back
        steps = []
        current = list(sparse.entries)
        for entry, boundary in ((9, 1), (9, 2), (18, 2999), (18, 3002), (27, 3002), (54, 65535), (0, 1)):
            current[entry] = model.RangeEntry(1, boundary, current[entry].labels)
            write = range_write(DESTINATION, entry, boundary, current[entry].labels)
            steps += [write, range_swap(DESTINATION)]
        steps += [range_swap(SOURCE), range_swap(DESTINATION)]
        await self.runner.run_all(steps, strict=True)
        stepped = Layout("stepped destination", tuple(current))
        self.known_layout(DESTINATION, stepped)
        await self.cycles(LAYOUT_CYCLES)

        # Restore the fill layouts with the two swaps next to each other in the queue
        writes = fill_source.writes(SOURCE) + fill_destination.writes(DESTINATION)
        rng.shuffle(writes)
        await self.runner.run_all(writes + [range_swap(DESTINATION), range_swap(SOURCE)], strict=True)
        await self.cycles(LAYOUT_CYCLES)
        await self.read_tables()

        self.tally.count(self)
        self.logger.info(
            f"ranges: rewrites, {self.model.version - versions} versions, "
            f"{self.scoreboard.figures.checked - checked} results checked. Since reset "
            f"{self.tally.single} results had one pair of range tables in their window and "
            f"{self.tally.spanning} more than one, "
            f"{self.tally.deciding} of them with a different result in the old and new tables"
        )
        self.report((source, destination, sparse, stepped), require=False)

    def known_layout(self, field, layout):
        self.tally.known_layout(field, layout)

    async def read_tables(self, entries=range(model.RANGE_ENTRIES)):
        """Audit-read active range entries; the runner compares each with the model"""
        reads = [
            audit(model.OP_AUDIT_READ, table, entry)
            for table in (acl_model.TABLE_SRC_RANGE, acl_model.TABLE_DST_RANGE)
            for entry in entries
        ]
        await self.runner.run_all(reads, strict=True)

    def report(self, layouts, require):
        """Log the regions and boundaries hit per layout; on the required ones every one must be hit"""
        self.tally.count(self)
        for layout in layouts:
            field = next(field for (field, _), name in self.tally.layouts.items() if name == layout.name)
            selected = selected_entries(layout.entries)
            regions = {index for name, index in self.tally.regions if name == layout.name}
            ports = {port for name, port in self.tally.points if name == layout.name}
            points = boundary_points(layout.entries)
            boundaries = [
                number
                for number in selected.values()
                if all(
                    port in ports
                    for port in (layout.entries[number].boundary + step for step in (-1, 0, 1))
                    if 0 <= port <= PORT_TOP
                )
            ]
            valid = sum(entry.valid for entry in layout.entries)
            below = region_index(layout.entries, 0) is None
            text = (
                f"ranges: {layout.name} ({FIELD_NAMES[field]} port, {valid} valid entries): "
                f"{len(regions - {None})} of {len(selected)} regions hit, "
                f"{len(boundaries)} of {len(selected)} boundaries hit at b - 1, b and b + 1, "
                f"{len(ports & set(points))} of {len(points)} boundary ports hit"
            )
            if below:
                text += f", ports below every boundary hit: {None in regions}"
            self.logger.info(text)
            missed = sorted(set(selected) - regions)
            missed_points = [port for port in points if port not in ports]
            if require and (missed or missed_points or (below and None not in regions)):
                self.runner.fail(
                    f"lookups at every boundary of the {layout.name} layout",
                    f"all {len(selected)} regions and {len(points)} ports hit",
                    f"regions missed by index {missed}, ports missed {missed_points[:12]}",
                )


def test_top_ranges_small():
    os.environ["APL_BUILD"] = "small"
    apl_sim.run(
        "apl_top",
        "test_top_ranges",
        build="small",
        seed=SEED,
        name="top_ranges/top_ranges_small",
        testcase=["RangeTableTest"],
    )

