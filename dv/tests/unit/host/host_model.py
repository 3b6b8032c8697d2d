"""Host table reference: hashes, entry words and lookups, written from the interface and architecture"""

CRC32 = 0x04C11DB7
CRC32C = 0x1EDC6F41
SLOTS = 4
STASH_ENTRIES = 8
WAYS = 2
ROUTE_BITS = 17
ADDRESS_BITS = 128
VRF_BITS = 10
ENTRY_BITS = 1 + VRF_BITS + ADDRESS_BITS + ROUTE_BITS
TABLE_WAY0, TABLE_WAY1, TABLE_STASH = 18, 19, 43
HOST_BUCKETS = {"small": 16, "scale16": 128, "default": 2048}
VRF_COUNT = {"small": 2, "scale16": 16, "default": 256}


def crc(value, width, poly):
    """CRC of a width-bit value, most significant bit first, init all ones, no reflection or final XOR"""
    state = 0xFFFFFFFF
    for index in reversed(range(width)):
        feedback = (state >> 31 & 1) ^ (value >> index & 1)
        state = (state << 1) & 0xFFFFFFFF
        if feedback:
            state ^= poly
    return state


def home(way, vrf, address, buckets):
    """Bucket of {vrf, address} in one way: low bits of the CRC over 18 bytes"""
    value = (vrf << ADDRESS_BITS) | address
    return crc(value, 144, CRC32 if way == 0 else CRC32C) & (buckets - 1)


def entry_word(vrf, address, route, valid=1):
    return (valid << (ENTRY_BITS - 1)) | (vrf << (ADDRESS_BITS + ROUTE_BITS)) | (address << ROUTE_BITS) | route


def bucket_word(entries):
    """Four entry words, entry e in bits [156e+155:156e]"""
    word = 0
    for slot, entry in enumerate(entries):
        word |= entry << (ENTRY_BITS * slot)
    return word


def split_bucket(word):
    return [(word >> (ENTRY_BITS * slot)) & ((1 << ENTRY_BITS) - 1) for slot in range(SLOTS)]


class HostTables:
    """Both ways and the stash as lookups see them"""

    def __init__(self, build):
        self.buckets = HOST_BUCKETS[build]
        self.vrf_count = VRF_COUNT[build]
        self.ways = [[[0] * SLOTS for _ in range(self.buckets)] for _ in range(WAYS)]
        self.stash = [0] * STASH_ENTRIES

    def copy(self):
        other = HostTables.__new__(HostTables)
        other.buckets = self.buckets
        other.vrf_count = self.vrf_count
        other.ways = [[list(bucket) for bucket in way] for way in self.ways]
        other.stash = list(self.stash)
        return other

    def lookup(self, family, vrf, address):
        """Route of the first matching entry (way 0, way 1, stash), or None"""
        if family != 1 or vrf >= self.vrf_count:
            return None
        wanted = entry_word(vrf, address, 0) >> ROUTE_BITS
        candidates = []
        for way in range(WAYS):
            candidates += self.ways[way][home(way, vrf, address, self.buckets)]
        candidates += self.stash
        for entry in candidates:
            if entry >> ROUTE_BITS == wanted:
                return entry & ((1 << ROUTE_BITS) - 1)
        return None

    def read_buckets(self, family, vrf, address):
        """Buckets a lookup reads, as (way, bucket)"""
        if family != 1 or vrf >= self.vrf_count:
            return []
        return [(way, home(way, vrf, address, self.buckets)) for way in range(WAYS)]
