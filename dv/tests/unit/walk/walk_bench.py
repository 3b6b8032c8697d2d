"""Shared pieces of the walk unit tests"""

import os

import cocotb
from cocotb.clock import Clock

import apl_model as model
import trie_image as trie

CLOCK_NS = 2.778
STEP_CYCLES = 2

# The walk is done in cycle 30 and waits three cycles more for the long-prefix extension
WALK_DONE_CYCLE = 30
EXTENSION_WAIT = 3 if model.BUILDS[os.environ.get("APL_BUILD", "small")].ext_depth else 0
RESULT_READ_CYCLE = WALK_DONE_CYCLE + EXTENSION_WAIT


class Packed:
    """A packed struct given as (name, width) fields, most significant first"""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if value >> width:
                raise ValueError(f"{name} = {value:#x} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


# Offset of a match within its node's result array
OFFSET_BITS = (trie.INTERNAL_BITS + trie.EXTERNAL_BITS).bit_length()

TOKEN = Packed(("valid", 1), ("table_id", 6), ("epoch_advance", 1))


def lookup_struct(geometry):
    return Packed(
        ("valid", 1),
        ("epoch", 2),
        ("tag", 16),
        ("vrf", trie.width_of(geometry.vrf_count)),
        ("bad_vrf", 1),
        ("family", 1),
        ("key", 128),
        ("flow_hash", 16),
    )


def walk_result_struct(geometry):
    return Packed(
        ("valid", 1),
        ("epoch", 2),
        ("tag", 16),
        ("bad_vrf", 1),
        ("flow_hash", 16),
        ("route_hit", 1),
        ("result_ptr", geometry.result_ptr_width),
        ("ecc_error", 1),
    )


def context_struct(geometry):
    return Packed(
        ("valid", 1),
        ("epoch", 2),
        ("tag", 16),
        ("family", 1),
        ("key", 64),
        ("flow_hash", 16),
        ("bad_vrf", 1),
        ("best_valid", 1),
        ("best_base", geometry.result_ptr_width),
        ("best_offset", OFFSET_BITS),
        ("ecc_error", 1),
        ("token", TOKEN.width),
    )


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


def longest_match(prefixes, family, address):
    """Search a VRF's prefixes by descending length"""
    width = trie.ADDRESS_BITS[family]
    for length in range(trie.MAX_LENGTH[family], -1, -1):
        prefix = (address >> (width - length)) << (width - length) if length else 0
        if (prefix, length) in prefixes:
            return prefixes[(prefix, length)]
    return None


def random_prefixes(rng, family, count):
    """Prefixes clustered around a few anchors so that they share nodes"""
    width = trie.ADDRESS_BITS[family]
    top = trie.MAX_LENGTH[family]
    anchors = [rng.getrandbits(width) for _ in range(rng.randint(2, 4))]
    lengths = list(range(top + 1))
    weights = [1 + 4 * (length >= top // 2) for length in lengths]
    prefixes = set()
    if rng.random() < 0.5:
        prefixes.add((0, 0))
    while len(prefixes) < count:
        length = rng.choices(lengths, weights)[0]
        address = rng.choice(anchors)
        for _ in range(rng.randint(0, 3)):
            address ^= 1 << (width - rng.randint(max(1, length - 7), max(1, length)))
        prefix = (address >> (width - length)) << (width - length) if length else 0
        prefixes.add((prefix, length))
    return prefixes


def random_routes(rng, geometry, vrfs, count):
    """Route sets for a few VRFs that fit the build, each prefix with its own route word"""
    while True:
        routes = {}
        index = 0
        for vrf in vrfs:
            for family in trie.FAMILIES:
                scale = 1.0 if family == trie.IPV4 else 0.6
                prefixes = {}
                for prefix in sorted(random_prefixes(rng, family, int(count * scale))):
                    prefixes[prefix] = (rng.getrandbits(1) << 16) | index
                    index += 1
                routes[(vrf, family)] = prefixes
        try:
            return routes, trie.build_image(routes, geometry)
        except trie.TableFull:
            count = int(count * 0.8)
