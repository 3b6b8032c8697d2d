"""Tree-bitmap images of the route tables and their backdoor loader"""

from dataclasses import dataclass, field

import secded

IPV4 = 0
IPV6 = 1
FAMILIES = (IPV4, IPV6)

STRIDE = 4
STAGES = 14
INTERNAL_BITS = 15
EXTERNAL_BITS = 16
KEY_BITS = 128
ROOT_SPAN = 256
ADDRESS_BITS = {IPV4: 32, IPV6: 128}
LAST_STAGE = {IPV4: 6, IPV6: 14}
MAX_LENGTH = {IPV4: 32, IPV6: 64}

TABLE_ROOT = 0
TABLE_SHORT_A = 1
TABLE_SHORT_B = 2
TABLE_NODE1 = 3
TABLE_RESULT = 17
ROUTE_WORD_BITS = 17


def node_table(stage):
    return TABLE_NODE1 + stage - 1


def width_of(count):
    return (count - 1).bit_length() if count > 1 else 1


class TableFull(Exception):
    """A bank has no room left for the image"""


@dataclass(frozen=True)
class Geometry:
    """Table sizes of one build"""

    vrf_count: int
    node_depth: tuple
    result_depth: int

    @property
    def root_depth(self):
        return self.vrf_count * 2 * ROOT_SPAN

    @property
    def short_a_depth(self):
        return self.vrf_count * 2

    @property
    def short_b_depth(self):
        return self.vrf_count * 2 * 16

    @property
    def node_ptr_width(self):
        return width_of(max(self.node_depth))

    @property
    def result_ptr_width(self):
        return width_of(self.result_depth)

    def depth(self, table):
        if table == TABLE_ROOT:
            return self.root_depth
        if table == TABLE_SHORT_A:
            return self.short_a_depth
        if table == TABLE_SHORT_B:
            return self.short_b_depth
        if table == TABLE_RESULT:
            return self.result_depth
        return self.node_depth[table - TABLE_NODE1]

    def width(self, table):
        if table == TABLE_ROOT:
            return 1 + self.node_ptr_width
        if table in (TABLE_SHORT_A, TABLE_SHORT_B):
            return self.result_ptr_width + INTERNAL_BITS
        if table == TABLE_RESULT:
            return ROUTE_WORD_BITS
        return self.result_ptr_width + self.node_ptr_width + EXTERNAL_BITS + INTERNAL_BITS

    # Word packing, most significant field first as in the package structs
    def root_word(self, valid, child):
        return (int(valid) << self.node_ptr_width) | child

    def short_word(self, internal, result_base):
        return (result_base << INTERNAL_BITS) | internal

    def node_word(self, internal, external, child_base, result_base):
        word = result_base
        word = (word << self.node_ptr_width) | child_base
        word = (word << EXTERNAL_BITS) | external
        return (word << INTERNAL_BITS) | internal

    def split_root(self, word):
        return word >> self.node_ptr_width, word & ((1 << self.node_ptr_width) - 1)

    def split_short(self, word):
        return word & ((1 << INTERNAL_BITS) - 1), word >> INTERNAL_BITS

    def split_node(self, word):
        internal = word & ((1 << INTERNAL_BITS) - 1)
        word >>= INTERNAL_BITS
        external = word & ((1 << EXTERNAL_BITS) - 1)
        word >>= EXTERNAL_BITS
        child_base = word & ((1 << self.node_ptr_width) - 1)
        return internal, external, child_base, word >> self.node_ptr_width


BUILDS = {
    "small": Geometry(2, (64,) * 14, 512),
    "min": Geometry(1, (32,) * 14, 512),
    "max": Geometry(1024, (64,) * 13 + (131072,), 512),
    "scale16": Geometry(
        16, (1024, 1024, 1024, 1024, 8192, 2048, 1024, 1024, 1024, 1024, 2048, 1024, 1024, 1024), 16384
    ),
    "default": Geometry(
        256,
        (16384, 16384, 16384, 16384, 131072, 32768, 16384, 16384, 16384, 16384, 32768, 16384, 16384, 16384),
        262144,
    ),
}


def walk_key(family, address):
    """Left-align an address in the 128-bit walk key"""
    return address << (KEY_BITS - ADDRESS_BITS[family])


def nibble(key, index):
    return (key >> (KEY_BITS - STRIDE * (index + 1))) & 0xF


def internal_position(level, value):
    """Bitmap position of a prefix that takes level bits of the nibble value"""
    return (1 << level) - 1 + (value >> (STRIDE - level))


def popcount_below(bitmap, position):
    return bin(bitmap & ((1 << position) - 1)).count("1")


def root_address(vrf, family, byte):
    return ((vrf * 2 + family) << 8) | byte


def short_a_address(vrf, family):
    return vrf * 2 + family


def short_b_address(vrf, family, first):
    return ((vrf * 2 + family) << 4) | first


@dataclass
class TrieImage:
    """Words of every route table, by table id and address"""

    geometry: Geometry
    words: dict = field(default_factory=dict)
    used: dict = field(default_factory=dict)
    paths: dict = field(default_factory=dict)
    buddy_words: dict = field(default_factory=dict)

    def __post_init__(self):
        for table in self.tables():
            self.words.setdefault(table, {})
            self.used.setdefault(table, 0)
            self.buddy_words.setdefault(table, 0)

    @staticmethod
    def tables():
        return [TABLE_ROOT, TABLE_SHORT_A, TABLE_SHORT_B] + [
            node_table(stage) for stage in range(1, STAGES + 1)
        ] + [TABLE_RESULT]

    def allocate(self, table, count):
        """Take count consecutive words of a bank from the bump pointer"""
        base = self.used[table]
        if base + count > self.geometry.depth(table):
            raise TableFull(f"table {table} needs {base + count} words, has {self.geometry.depth(table)}")
        self.used[table] = base + count
        # Count the words a buddy allocator would hand out for the same array
        self.buddy_words[table] += 1 << (count - 1).bit_length()
        return base

    def place(self, table, address, word, vrf, family, path, length):
        """Store a word and the key path (path, length) whose prefixes it holds"""
        self.words[table][address] = word
        self.paths[(table, address)] = (vrf, family, path, length)

    def word(self, table, address):
        return self.words[table].get(address, 0)

    def walk(self, vrf, family, address):
        """Follow the images as a lookup would: (result pointer or None, words read)"""
        geometry = self.geometry
        key = walk_key(family, address)
        best = None
        root = (TABLE_ROOT, root_address(vrf, family, key >> (KEY_BITS - 8)))
        short_a = (TABLE_SHORT_A, short_a_address(vrf, family))
        short_b = (TABLE_SHORT_B, short_b_address(vrf, family, nibble(key, 0)))
        read = [root, short_a, short_b]

        # Short nodes, short-B beating short-A
        for word, index in ((short_a, 0), (short_b, 1)):
            internal, result_base = geometry.split_short(self.word(*word))
            hit = _internal_match(internal, nibble(key, index))
            if hit is not None:
                best = result_base + hit

        # Node stages
        valid, node = geometry.split_root(self.word(*root))
        stage = 1
        while valid:
            table = node_table(stage)
            read.append((table, node))
            internal, external, child_base, result_base = geometry.split_node(self.word(table, node))
            value = nibble(key, stage + 1)
            hit = _internal_match(internal, value)
            last = stage == LAST_STAGE[family]
            external_hit = (external >> value) & 1
            if last and external_hit:
                best = result_base + bin(internal).count("1") + popcount_below(external, value)
            elif hit is not None:
                best = result_base + hit
            valid = external_hit and not last
            node = child_base + popcount_below(external, value)
            stage += 1
        return best, read


def _internal_match(internal, value):
    """Offset of the longest internal match, or None"""
    for level in reversed(range(STRIDE)):
        position = internal_position(level, value)
        if (internal >> position) & 1:
            return popcount_below(internal, position)
    return None


def _key_prefixes(family, prefixes):
    """Left-align prefixes in the walk key and check their lengths"""
    aligned = []
    for (prefix, length), route in prefixes.items():
        if not 0 <= length <= MAX_LENGTH[family]:
            raise ValueError(f"prefix length {length} is outside the walk for family {family}")
        if prefix >> ADDRESS_BITS[family]:
            raise ValueError(f"prefix {prefix:#x} is wider than the family's address")
        key = walk_key(family, prefix)
        if key & ((1 << (KEY_BITS - length)) - 1):
            raise ValueError(f"prefix {prefix:#x}/{length} has host bits set")
        if route >> ROUTE_WORD_BITS:
            raise ValueError(f"route word {route:#x} is wider than {ROUTE_WORD_BITS} bits")
        aligned.append((key, length, route))
    return aligned


def _internal_bitmap(entries, first_length, nibble_index):
    """Internal bitmap and its result array for prefixes of first_length to first_length + 3"""
    by_position = {}
    for key, length, route in entries:
        level = length - first_length
        by_position[internal_position(level, nibble(key, nibble_index))] = route
    internal = 0
    for position in by_position:
        internal |= 1 << position
    return internal, [by_position[position] for position in sorted(by_position)]


def build_image(routes, geometry):
    """Build every route table from {(vrf, family): {(prefix, length): route_word}}"""
    image = TrieImage(geometry)
    for (vrf, family), prefixes in sorted(routes.items()):
        if not 0 <= vrf < geometry.vrf_count:
            raise ValueError(f"VRF {vrf} is outside the build's {geometry.vrf_count} VRFs")
        entries = _key_prefixes(family, prefixes)
        _build_short(image, vrf, family, entries)
        _build_root(image, vrf, family, entries)
    return image


def _store_results(image, results):
    if not results:
        return 0
    base = image.allocate(TABLE_RESULT, len(results))
    for offset, route in enumerate(results):
        image.words[TABLE_RESULT][base + offset] = route
    return base


def _build_short(image, vrf, family, entries):
    geometry = image.geometry

    # Short-A: /0 to /3 on the first nibble
    short = [entry for entry in entries if entry[1] < STRIDE]
    if short:
        internal, results = _internal_bitmap(short, 0, 0)
        word = geometry.short_word(internal, _store_results(image, results))
        image.place(TABLE_SHORT_A, short_a_address(vrf, family), word, vrf, family, 0, 0)

    # Short-B: /4 to /7 on the second nibble, one word per first nibble
    for first in range(16):
        short = [
            entry
            for entry in entries
            if STRIDE <= entry[1] < 2 * STRIDE and nibble(entry[0], 0) == first
        ]
        if short:
            internal, results = _internal_bitmap(short, STRIDE, 1)
            word = geometry.short_word(internal, _store_results(image, results))
            path = first << (KEY_BITS - STRIDE)
            image.place(TABLE_SHORT_B, short_b_address(vrf, family, first), word, vrf, family, path, STRIDE)


def _build_root(image, vrf, family, entries):
    by_byte = {}
    for entry in entries:
        if entry[1] >= 2 * STRIDE:
            by_byte.setdefault(entry[0] >> (KEY_BITS - 8), []).append(entry)
    for byte, below in sorted(by_byte.items()):
        node = image.allocate(node_table(1), 1)
        _build_node(image, vrf, family, 1, node, below)
        word = image.geometry.root_word(1, node)
        path = byte << (KEY_BITS - 2 * STRIDE)
        image.place(TABLE_ROOT, root_address(vrf, family, byte), word, vrf, family, path, 2 * STRIDE)


def _build_node(image, vrf, family, stage, address, entries):
    """Write the stage node at address for prefixes of at least 4 * stage + 4 bits on its path"""
    geometry = image.geometry
    first_length = STRIDE * stage + STRIDE
    value_index = stage + 1
    last = stage == LAST_STAGE[family]

    internal, results = _internal_bitmap(
        [entry for entry in entries if entry[1] < first_length + STRIDE], first_length, value_index
    )

    deeper = {}
    for entry in entries:
        if entry[1] >= first_length + STRIDE:
            deeper.setdefault(nibble(entry[0], value_index), []).append(entry)
    external = 0
    for value in deeper:
        external |= 1 << value

    # Last stage: full-length prefixes follow the internal results
    child_base = 0
    if last:
        results += [deeper[value][0][2] for value in sorted(deeper)]
    elif deeper:
        child_base = image.allocate(node_table(stage + 1), len(deeper))
        for offset, value in enumerate(sorted(deeper)):
            _build_node(image, vrf, family, stage + 1, child_base + offset, deeper[value])

    result_base = _store_results(image, results)
    word = geometry.node_word(internal, external, child_base, result_base)
    path = (entries[0][0] >> (KEY_BITS - first_length)) << (KEY_BITS - first_length)
    image.place(node_table(stage), address, word, vrf, family, path, first_length)


class BankBackdoor:
    """Direct access to the RAM of one table bank through simulator handles"""

    def __init__(self, bank, width):
        self.width = width
        self.bank = bank
        ram = bank.u_ram
        if hasattr(ram, "gen_flop"):
            self.rows = [[ram.gen_flop.mem]]
        else:
            self.rows = [
                [_macro_memory(column) for column in row.gen_column] for row in ram.gen_macro.gen_row
            ]
        self.tile_depth = len(self.rows[0][0])
        self.tile_width = len(self.rows[0][0][0])

    def write(self, address, data, flip=()):
        """Write one encoded word, inverting the code bits listed in flip"""
        code = secded.encode_word(data, self.width)
        for bit in flip:
            code ^= 1 << bit
        row, offset = divmod(address, self.tile_depth)
        for column, memory in enumerate(self.rows[row]):
            tile = (code >> (column * self.tile_width)) & ((1 << self.tile_width) - 1)
            memory[offset].value = tile

    def read(self, address):
        """Stored code word, check bits included"""
        row, offset = divmod(address, self.tile_depth)
        code = 0
        for column, memory in enumerate(self.rows[row]):
            code |= int(memory[offset].value) << (column * self.tile_width)
        return code

    def read_data(self, address):
        """Data of one single-lane word as (data, status), status as secded.decode gives it"""
        return secded.decode(self.read(address), self.width)

    def flip(self, address, bits):
        """Invert stored bits, leaving the rest of the word as it is; returns the new code word.

        Each tile is written once, because a value written through a handle reads back only after
        the current time step."""
        code = self.read(address)
        for bit in bits:
            code ^= 1 << bit
        row, offset = divmod(address, self.tile_depth)
        for column, memory in enumerate(self.rows[row]):
            memory[offset].value = (code >> (column * self.tile_width)) & ((1 << self.tile_width) - 1)
        return code


def _macro_memory(column):
    for child in column:
        if hasattr(child, "u_macro"):
            return child.u_macro.mem
    raise AttributeError(f"no macro model under {column._path}")


def walk_banks(walk, geometry):
    """Backdoors to the banks of an apl_walk instance, by table id"""
    banks = {
        TABLE_ROOT: walk.u_root_bank,
        TABLE_SHORT_A: walk.u_short_a_bank,
        TABLE_SHORT_B: walk.u_short_b_bank,
    }
    for stage in range(1, STAGES + 1):
        banks[node_table(stage)] = walk.gen_stage[stage].u_bank
    return {table: BankBackdoor(bank, geometry.width(table)) for table, bank in banks.items()}


def load_image(backdoors, image, clear=True):
    """Write the image into every bank given, and zero the remaining words if clear is set"""
    for table, backdoor in backdoors.items():
        words = image.words[table]
        addresses = range(image.geometry.depth(table)) if clear else sorted(words)
        for address in addresses:
            backdoor.write(address, words.get(address, 0))
