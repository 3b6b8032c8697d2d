"""Trie image builder and SECDED model against plain references"""

import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import pytest  # noqa: E402

import secded  # noqa: E402
import trie_image as trie  # noqa: E402
from walk_bench import longest_match, random_routes  # noqa: E402


@pytest.mark.parametrize("build", ["small", "scale16", "default"])
def test_image_walk_matches_longest_prefix(build):
    rng = random.Random(7)
    geometry = trie.BUILDS[build]
    count = {"small": 60, "scale16": 200, "default": 400}[build]
    for round_index in range(4):
        vrfs = sorted(rng.sample(range(geometry.vrf_count), min(geometry.vrf_count, 4)))
        routes, image = random_routes(rng, geometry, vrfs, count)
        lookups = 0
        for (vrf, family), prefixes in sorted(routes.items()):
            width = trie.ADDRESS_BITS[family]
            for _ in range(1500):
                if prefixes and rng.random() < 0.75:
                    prefix, length = rng.choice(sorted(prefixes))
                    address = prefix | (rng.getrandbits(width - length) if length < width else 0)
                else:
                    address = rng.getrandbits(width)
                pointer, _ = image.walk(vrf, family, address)
                route = None if pointer is None else image.words[trie.TABLE_RESULT][pointer]
                assert route == longest_match(prefixes, family, address), (
                    f"VRF {vrf} family {family} address {address:#x}"
                )
                lookups += 1
        used = {table: count for table, count in image.used.items() if count}
        print(f"{build} round {round_index}: {lookups} lookups agree, words used {used}")


def test_image_rejects_bad_prefixes():
    geometry = trie.BUILDS["small"]
    for routes in (
        {(0, trie.IPV4): {(0x0A000000, 33): 1}},
        {(0, trie.IPV6): {(1 << 64, 65): 1}},
        {(0, trie.IPV4): {(0x0A000001, 24): 1}},
        {(geometry.vrf_count, trie.IPV4): {(0, 0): 1}},
    ):
        with pytest.raises(ValueError):
            trie.build_image(routes, geometry)
    print("prefix length, host bits and VRF range are checked")


def test_image_reports_full_bank():
    geometry = trie.BUILDS["small"]
    prefixes = {(index << 24, 8): index for index in range(geometry.node_depth[0] + 1)}
    with pytest.raises(trie.TableFull):
        trie.build_image({(0, trie.IPV4): prefixes}, geometry)
    print(f"{len(prefixes)} stage-1 nodes overflow a bank of {geometry.node_depth[0]}")


@pytest.mark.parametrize("width", [7, 11, 12, 26, 46, 66, 128, 201])
def test_secded_corrects_one_and_detects_two(width):
    rng = random.Random(width)
    for lanes in secded.lane_widths(width):
        code_bits = lanes + secded.check_bits(lanes)
        for _ in range(300):
            data = rng.getrandbits(lanes)
            code = secded.encode(data, lanes)
            assert secded.decode(code, lanes) == (data, "clean")
            first, second = rng.sample(range(code_bits), 2)
            assert secded.decode(code ^ (1 << first), lanes) == (data, "corrected")
            assert secded.decode(code ^ (1 << first) ^ (1 << second), lanes)[1] == "double"
    print(f"{width} data bits: {secded.code_width(width)} stored bits in {len(secded.lane_widths(width))} lanes")
