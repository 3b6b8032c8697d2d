"""Backdoor table loading for top-level tests"""

from dataclasses import dataclass

import apl_model as model
import result_stage
import secded
import trie_image as trie

TABLE_GROUP = result_stage.TABLE_GROUP
TABLE_BUCKET = result_stage.TABLE_BUCKET
TABLE_NEXT_HOP = result_stage.TABLE_NEXT_HOP
RESULT_TABLES = {
    result_stage.TABLE_RESULT: "u_result_bank",
    result_stage.TABLE_GROUP: "u_group_bank",
    result_stage.TABLE_BUCKET: "u_bucket_bank",
    result_stage.TABLE_NEXT_HOP: "u_next_hop_bank",
}
WALK_BANK_NAMES = ("u_root_bank", "u_short_a_bank", "u_short_b_bank")
GROUP_BLOCK_WORDS = 32


def find_instance(root, names, candidates=()):
    """Instance below root that has every child in names: a candidate name, else a search"""
    for candidate in candidates:
        handle = _child(root, candidate)
        if handle is not None and all(_child(handle, name) is not None for name in names):
            return handle

    # Iterating the top makes Verilator print index warnings for packed ports, so search last
    level = [root]
    for _ in range(3):
        following = []
        for handle in level:
            if all(_child(handle, name) is not None for name in names):
                return handle
            following += [child for child in handle if hasattr(child, "_sub_handles")]
        level = following
    raise LookupError(f"no instance with {', '.join(names)} below {root._path}")


def _child(handle, name):
    try:
        return getattr(handle, name)
    except AttributeError:
        return None


@dataclass
class Loaded:
    """What a load put into the banks, kept to clear it and to corrupt words later"""

    image: object = None
    pool_base: dict = None


class TableLoader:
    """Writes route, group and next-hop tables into the banks of apl_top by backdoor"""

    def __init__(self, dut, build):
        self.build = model.BUILDS[build]
        self.geometry = trie.BUILDS[build]
        walk = find_instance(dut, WALK_BANK_NAMES, ("u_walk",))
        self.trie_banks = trie.walk_banks(walk, self.geometry)
        stage = find_instance(dut, tuple(RESULT_TABLES.values()), ("u_result_stage", "u_result"))
        self.trie_banks[trie.TABLE_RESULT] = trie.BankBackdoor(
            stage.u_result_bank, self.geometry.width(trie.TABLE_RESULT)
        )
        pool_words = (self.build.ecmp_groups + 8) * GROUP_BLOCK_WORDS
        self.widths = {
            result_stage.TABLE_GROUP: trie.width_of(pool_words) + 11,
            result_stage.TABLE_BUCKET: 16 * result_stage.BUCKETS_PER_WORD,
            result_stage.TABLE_NEXT_HOP: 35,
        }
        self.side_banks = {
            table: trie.BankBackdoor(getattr(stage, name), self.widths[table])
            for table, name in RESULT_TABLES.items()
            if table != result_stage.TABLE_RESULT
        }
        self.written = {table: set() for table in self.side_banks}
        self.loaded = Loaded(pool_base={})

    # Routes
    def load_routes(self, routes):
        """Write a route set {(vrf, family): {(prefix, length): (kind, index)}} over the old one"""
        words = {
            key: {prefix: result_stage.route_word(*route) for prefix, route in prefixes.items()}
            for key, prefixes in routes.items()
        }
        image = trie.build_image(words, self.geometry)
        old = self.loaded.image
        for table, backdoor in self.trie_banks.items():
            addresses = set(image.words[table])
            if old is not None:
                addresses |= set(old.words[table])
            for address in sorted(addresses):
                backdoor.write(address, image.words[table].get(address, 0))
        self.loaded.image = image
        return image

    # Next hops and groups
    def write_next_hop(self, index, entry):
        word = result_stage.next_hop_word(
            result_stage.NextHop(data=entry.data, action=entry.action, valid=bool(entry.valid))
        )
        self._write(result_stage.TABLE_NEXT_HOP, index, word)

    def write_group(self, index, group, valid=True, members=None):
        """Write a group descriptor and its buckets in the group's own pool block"""
        base = index * GROUP_BLOCK_WORDS
        if group is not None:
            for word in range(len(group.buckets) // result_stage.BUCKETS_PER_WORD):
                lanes = group.buckets[8 * word : 8 * word + 8]
                self._write(result_stage.TABLE_BUCKET, base + word, result_stage.bucket_word(lanes))
        count = len(group.members()) if members is None else members
        descriptor = result_stage.Group(
            bucket_base=base,
            members=count,
            wide=bool(group is not None and group.wide),
            valid=valid,
        )
        self._write(result_stage.TABLE_GROUP, index, result_stage.group_word(descriptor))
        self.loaded.pool_base[index] = base

    def clear_side_tables(self):
        for table, addresses in self.written.items():
            for address in sorted(addresses):
                self.side_banks[table].write(address, 0)
            addresses.clear()

    def _write(self, table, address, word, flip=()):
        self.side_banks[table].write(address, word, flip)
        self.written[table].add(address)

    # Corruption
    def corrupt_node(self, vrf, family, stage, path_bits, flips):
        """Corrupt the stage node on a path given as the top 4s + 4 address bits"""
        length = 4 * stage + 4
        table = trie.node_table(stage)
        image = self.loaded.image
        key = trie.walk_key(family, path_bits << (trie.ADDRESS_BITS[family] - length))
        for (word_table, address), owner in image.paths.items():
            if word_table == table and owner[:2] == (vrf, family) and owner[2] == key:
                self._flip_trie(table, address, flips)
                return address
        raise LookupError(f"no stage {stage} node on path {path_bits:#x} in VRF {vrf}")

    def corrupt_result(self, vrf, family, address, flips):
        """Corrupt the result entry that a lookup of address ends on"""
        pointer, _ = self.loaded.image.walk(vrf, family, address)
        if pointer is None:
            raise LookupError(f"address {address:#x} has no route to corrupt")
        self._flip_trie(trie.TABLE_RESULT, pointer, flips)
        return pointer

    def corrupt_next_hop(self, index, entry, flips):
        word = result_stage.next_hop_word(
            result_stage.NextHop(data=entry.data, action=entry.action, valid=bool(entry.valid))
        )
        self._write(result_stage.TABLE_NEXT_HOP, index, word, flips)

    def corrupt_group(self, index, group, flips):
        descriptor = result_stage.Group(
            bucket_base=self.loaded.pool_base[index],
            members=len(group.members()),
            wide=group.wide,
            valid=True,
        )
        self._write(result_stage.TABLE_GROUP, index, result_stage.group_word(descriptor), flips)

    def corrupt_bucket(self, index, group, pool_word, flips):
        lanes = group.buckets[8 * pool_word : 8 * pool_word + 8]
        address = self.loaded.pool_base[index] + pool_word
        self._write(result_stage.TABLE_BUCKET, address, result_stage.bucket_word(lanes), flips)

    def corrupt_trie(self, table, address, flips):
        """Corrupt any root, short or node word by table id and address"""
        self._flip_trie(table, address, flips)

    def _flip_trie(self, table, address, flips):
        self.trie_banks[table].write(address, self.loaded.image.word(table, address), flips)

    def code_bits(self, table):
        """Code-word width of the first SECDED lane of a table word"""
        width = self.geometry.width(table) if table in self.trie_banks else self.widths[table]
        lane = secded.lane_widths(width)[0]
        return lane + secded.check_bits(lane)


def route_tables(tables, routes):
    """Model tables with a route set added"""
    for (vrf, family), prefixes in routes.items():
        for (prefix, length), route in prefixes.items():
            tables = tables.with_route(vrf, family, prefix, length, route)
    return tables


class AclBucketBackdoor:
    """Stored code words of the ACL bucket banks, read and corrupted in place"""

    def __init__(self, dut, groups, width, slots=1):
        self.width = width
        self.slots = slots
        self.banks = {}
        for group in range(groups):
            unit = dut.u_acl_lookup.gen_group[group].u_group
            for table, bank in enumerate((unit.u_table0.u_bank, unit.u_table1.u_bank)):
                self.banks[(group, table)] = trie.BankBackdoor(bank, width)

    def read(self, group, table, bucket):
        """Raw code word, check bits included"""
        backdoor = self.banks[(group, table)]
        row, offset = divmod(bucket, backdoor.tile_depth)
        code = 0
        for column, memory in enumerate(backdoor.rows[row]):
            code |= int(memory[offset].value) << (column * backdoor.tile_width)
        return code

    def flip_two(self, group, table, bucket, lane):
        """Invert data bits 0 and 1 of one lane, as a two-bit ECC_INJECT does, lanes aligned to slots"""
        backdoor = self.banks[(group, table)]
        widths = secded.lane_widths(self.width // self.slots) * self.slots
        low = sum(width + secded.check_bits(width) for width in widths[:lane])
        code = self.read(group, table, bucket) ^ 0b11 << low
        row, offset = divmod(bucket, backdoor.tile_depth)
        tile_mask = (1 << backdoor.tile_width) - 1
        for column, memory in enumerate(backdoor.rows[row]):
            memory[offset].value = code >> (column * backdoor.tile_width) & tile_mask
