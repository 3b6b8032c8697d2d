"""Buddy allocator reference model, written from the allocator rules of the specification.

Free blocks are kept as sets of block indices per order (order = size class - smallest class),
which shares nothing with the bitmap and summary layout of the RTL. The model also follows the
bitmap words only as far as errors need them: a word is 64 blocks of one order, injected bit
flips sit on a word until something writes it, and a word with an uncorrectable error is
rewritten with every block taken. The free blocks it held stay out of use until reset, while a
later free of a block it covers is returned as usual.
"""

WORD_BLOCKS = 64
OK, PENDING, FULL = 0, 1, 2
STATUS_NAMES = {OK: "Ok", PENDING: "Pending", FULL: "Full"}


class BuddyModel:
    def __init__(self, units, min_class, max_order):
        self.units = units
        self.min_class = min_class
        self.max_order = max_order
        self.orders = max_order + 1
        self.free = [set() for _ in range(self.orders)]
        self.free[max_order] = set(range(units >> max_order))
        self.counts = [0] * self.orders
        self.counts[max_order] = units >> max_order
        self.lost = set()
        self.flips = {}

    # Geometry

    def words(self, order):
        return ((self.units >> order) + WORD_BLOCKS - 1) // WORD_BLOCKS

    def class_counts(self):
        """Free counts by absolute size class 0 to 5"""
        counts = [0] * 6
        for order in range(self.orders):
            counts[self.min_class + order] = self.counts[order]
        return counts

    def reset_counts(self):
        counts = [0] * 6
        counts[self.min_class + self.max_order] = self.units >> self.max_order
        return counts

    # Bitmap words

    def _read(self, order, word, events):
        """Read one word the way the allocator does. Returns True when this read found an
        uncorrectable error. Every word read is written back, which clears its flips."""
        flips = self.flips.pop((order, word), 0)
        weight = bin(flips).count("1")
        if weight == 1:
            events.append((self.min_class + order, word, False))
        elif weight == 2:
            events.append((self.min_class + order, word, True))
            self._lose(order, word)
        return weight == 2

    def _lose(self, order, word):
        self.lost.add((order, word))
        first = word * WORD_BLOCKS
        self.free[order] -= set(range(first, first + WORD_BLOCKS))

    def inject(self, size_class, word, double):
        """Flip data bit 0, or bits 0 and 1, of a stored word. Returns False when the address
        names no word of this allocator."""
        order = size_class - self.min_class
        if not 0 <= order < self.orders or word >= self.words(order):
            return False
        self.flips[(order, word)] = self.flips.get((order, word), 0) ^ (3 if double else 1)
        return True

    # Allocation

    def allocate(self, size_class, reserve, frees_pending):
        """Returns (status, table address, reserve used, event list in report order)."""
        events = []
        if size_class > self.min_class + self.max_order:
            return FULL, None, False, events
        want = max(size_class - self.min_class, 0)
        while True:
            order = None
            for candidate in range(want, self.orders):
                if not self.free[candidate]:
                    continue
                if candidate == self.max_order and not reserve and self.counts[candidate] <= 1:
                    continue
                order = candidate
                break
            if order is None:
                return (PENDING if frees_pending else FULL), None, False, events
            block = min(self.free[order])
            word = block // WORD_BLOCKS
            found_events = []
            unusable = self._read(order, word, found_events)
            if unusable:
                events += found_events
                continue
            break

        # Take the block and free the upper halves below it
        reserve_used = order == self.max_order and self.counts[order] == 1
        self.free[order].remove(block)
        self.counts[order] -= 1
        unit = block << order
        split_events = []
        for lower in range(want, order):
            half = (unit >> lower) | 1
            if self._read(lower, half // WORD_BLOCKS, split_events):
                continue
            self.free[lower].add(half)
            self.counts[lower] += 1
        events += sorted(split_events + found_events)
        return OK, unit << self.min_class, reserve_used, events

    # Free

    def release(self, addr, size_class):
        """Return a block, merging it with free buddies. Returns (returned, events)."""
        order = size_class - self.min_class
        unit = addr >> self.min_class
        assert unit << self.min_class == addr and unit % (1 << order) == 0, "unaligned free"
        events = []
        unusable = {}
        for above in range(order, self.orders):
            index = unit >> above
            unusable[above] = self._read(above, index // WORD_BLOCKS, events)
        events.sort()

        # Find how far the merge goes before changing anything, because a word lost on the way
        # retires the whole free
        top = order
        while not unusable[top]:
            if top == self.max_order or ((unit >> top) ^ 1) not in self.free[top]:
                break
            top += 1
        if unusable[top]:
            return False, events

        # Merge with every free buddy below the top
        for lower in range(order, top):
            self.free[lower].remove((unit >> lower) ^ 1)
            self.counts[lower] -= 1
        index = unit >> top
        assert index not in self.free[top], "free of a block that is free"
        self.free[top].add(index)
        self.counts[top] += 1
        return True, events
