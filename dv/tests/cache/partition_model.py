"""Age order and victim rule of a cache set, written from the specification (Row cache, Partitions)."""

WAYS = 8
ALL_WAYS = (1 << WAYS) - 1


def pair_bits():
    """Bit number of each way pair (i, j), i < j, in the LRU word, in row order."""
    bits = {}
    for i in range(WAYS):
        for j in range(i + 1, WAYS):
            bits[(i, j)] = len(bits)
    return bits


PAIR_BIT = pair_bits()
LRU_W = len(PAIR_BIT)


class AgeOrder:
    """Ways of one set from least to most recently used."""

    def __init__(self, order=None):
        self.order = list(range(WAYS)) if order is None else list(order)
        if sorted(self.order) != list(range(WAYS)):
            raise ValueError(f"not an order of {WAYS} ways: {self.order}")

    def copy(self):
        return AgeOrder(self.order)

    def touch(self, way):
        """A hit, merge or allocation makes the way the most recently used."""
        self.order.remove(way)
        self.order.append(way)

    def reset(self):
        self.order = list(range(WAYS))

    def rank(self, way):
        return self.order.index(way)

    def oldest(self, ways_mask):
        for way in self.order:
            if (ways_mask >> way) & 1:
                return way
        return None

    def to_word(self):
        """The age matrix: bit (i, j) set when way i was used after way j."""
        word = 0
        for (i, j), bit in PAIR_BIT.items():
            if self.rank(i) > self.rank(j):
                word |= 1 << bit
        return word

    @classmethod
    def from_word(cls, word):
        """The order a consistent age matrix describes; None for a matrix with a cycle."""
        later_than = {way: 0 for way in range(WAYS)}
        for (i, j), bit in PAIR_BIT.items():
            if (word >> bit) & 1:
                later_than[i] += 1
            else:
                later_than[j] += 1
        order = sorted(range(WAYS), key=lambda way: later_than[way])
        if [later_than[way] for way in order] != list(range(WAYS)):
            return None
        return cls(order)

    def __eq__(self, other):
        return isinstance(other, AgeOrder) and self.order == other.order

    def __repr__(self):
        return f"AgeOrder({self.order})"


def used_before(word, first, second):
    """Whether the age matrix says way first was used before way second."""
    if first < second:
        return not (word >> PAIR_BIT[(first, second)]) & 1
    return bool((word >> PAIR_BIT[(second, first)]) & 1)


def matrix_oldest(word, candidates):
    """The candidate that the matrix says was used before every other candidate, or None."""
    found = [way for way in range(WAYS) if (candidates >> way) & 1
             and all(used_before(word, way, other) for other in range(WAYS)
                     if other != way and (candidates >> other) & 1)]
    return found[0] if len(found) == 1 else None


def choose_victim(allowed, valid, filling, ages_word):
    """(found, way) of the victim rule: the lowest allowed way that is neither valid
    nor filling, else the least recently used allowed way that is not filling."""
    candidates = allowed & ~filling & ALL_WAYS
    empty = candidates & ~valid
    if empty:
        return True, (empty & -empty).bit_length() - 1
    if candidates & valid:
        way = matrix_oldest(ages_word, candidates & valid)
        if way is None:
            raise ValueError(f"age matrix {ages_word:#x} gives no single oldest of {candidates & valid:#04x}")
        return True, way
    return False, None


class SetState:
    """Shadow of one set: valid, sector and filling per way, and the age order."""

    def __init__(self):
        self.valid = 0
        self.filling = 0
        self.sectors = [None] * WAYS
        self.ages = AgeOrder()

    def way_of(self, sector):
        for way in range(WAYS):
            if (self.valid >> way) & 1 and self.sectors[way] == sector:
                return way
        return None

    def expected_kind(self, sector, allowed):
        """'hit', 'merge', 'alloc' or 'bypass' for a lookup, with the way it uses."""
        way = self.way_of(sector)
        if way is not None:
            return ("merge" if (self.filling >> way) & 1 else "hit"), way
        found, way = choose_victim(allowed, self.valid, self.filling, self.ages.to_word())
        return ("alloc", way) if found else ("bypass", None)

    def allocate(self, way, sector):
        self.valid |= 1 << way
        self.filling |= 1 << way
        self.sectors[way] = sector
        self.ages.touch(way)

    def use(self, way):
        self.ages.touch(way)

    def land(self, way):
        self.filling &= ~(1 << way)

    def drop(self, way):
        self.valid &= ~(1 << way)
        self.sectors[way] = None


# ----------------------------------------------------------------------
# Checks of the model itself, run by the bench's first test and by pytest


def test_reset_order_is_zero_word():
    ages = AgeOrder()
    assert ages.to_word() == 0
    assert AgeOrder.from_word(0) == ages
    assert ages.oldest(ALL_WAYS) == 0
    assert matrix_oldest(0, ALL_WAYS) == 0
    assert matrix_oldest(0, 0xF0) == 4


def test_pair_bits():
    assert LRU_W == 28
    assert PAIR_BIT[(0, 1)] == 0 and PAIR_BIT[(0, 7)] == 6 and PAIR_BIT[(1, 2)] == 7 and PAIR_BIT[(6, 7)] == 27


def test_touch_and_word():
    ages = AgeOrder()
    ages.touch(0)
    # Way 0 now used after every other way: bits (0, j) all set
    assert ages.to_word() == 0x7F
    assert ages.order == [1, 2, 3, 4, 5, 6, 7, 0]
    assert matrix_oldest(ages.to_word(), ALL_WAYS) == 1
    ages.touch(5)
    assert used_before(ages.to_word(), 1, 5) and not used_before(ages.to_word(), 5, 1)
    assert used_before(ages.to_word(), 0, 5)
    assert AgeOrder.from_word(ages.to_word()) == ages


def test_round_trip_random():
    import random
    rng = random.Random(5)
    for _ in range(500):
        order = list(range(WAYS))
        rng.shuffle(order)
        ages = AgeOrder(order)
        word = ages.to_word()
        assert AgeOrder.from_word(word) == ages
        for mask in (rng.randrange(1, 256) for _ in range(8)):
            assert matrix_oldest(word, mask) == ages.oldest(mask)


def test_cyclic_matrix():
    # 0 after 1, 1 after 2, 2 after 0: no order
    word = (1 << PAIR_BIT[(0, 1)]) | (1 << PAIR_BIT[(1, 2)])
    assert AgeOrder.from_word(word) is None
    assert matrix_oldest(word, 0b111) is None


def test_victim_rule():
    order = AgeOrder([3, 1, 0, 2, 4, 5, 6, 7])
    word = order.to_word()
    # Lowest candidate that is not valid comes first, whatever the ages
    assert choose_victim(ALL_WAYS, 0b1111_0111, 0, word) == (True, 3)
    assert choose_victim(0xF0, 0b0111_0111, 0, word) == (True, 7)
    # An invalid way that is filling is no candidate
    assert choose_victim(ALL_WAYS, 0b1111_0111, 0b1000, word) == (True, 1)
    # All valid: least recent among the candidates
    assert choose_victim(ALL_WAYS, ALL_WAYS, 0, word) == (True, 3)
    assert choose_victim(0b0000_0101, ALL_WAYS, 0, word) == (True, 0)
    assert choose_victim(0b0000_0101, ALL_WAYS, 0b1, word) == (True, 2)
    assert choose_victim(0xF0, ALL_WAYS, 0, word) == (True, 4)
    # No candidate
    assert choose_victim(0, 0, 0, word) == (False, None)
    assert choose_victim(0x0C, ALL_WAYS, 0x0C, word) == (False, None)
    assert choose_victim(0x0C, 0, 0x0C, word) == (False, None)
    # The examples of the specification
    ages = AgeOrder([5, 1, 6, 0, 2, 3, 4, 7])
    assert choose_victim(0xFF, ALL_WAYS, 0, ages.to_word()) == (True, 5)
    assert choose_victim(0x0F, ALL_WAYS, 0, ages.to_word()) == (True, 1)


def test_set_state():
    state = SetState()
    assert state.expected_kind(100, 0xF0) == ("alloc", 4)
    state.allocate(4, 100)
    assert state.expected_kind(100, 0x0F) == ("merge", 4)
    assert state.expected_kind(612, 0x10) == ("bypass", None)
    state.land(4)
    assert state.expected_kind(100, 0) == ("hit", 4)
    assert state.expected_kind(612, 0) == ("bypass", None)
    assert state.expected_kind(612, 0x10) == ("alloc", 4)
    for way, sector in enumerate(range(1000, 1008)):
        state.allocate(way, sector)
        state.land(way)
    state.use(0)
    assert state.expected_kind(2000, ALL_WAYS) == ("alloc", 1)
    assert state.expected_kind(2000, 0b1001) == ("alloc", 3)
    state.drop(6)
    assert state.expected_kind(2000, 0b1001) == ("alloc", 3)
    assert state.expected_kind(2000, ALL_WAYS) == ("alloc", 6)


def self_check():
    for name, check in sorted(globals().items()):
        if name.startswith("test_") and callable(check):
            check()


if __name__ == "__main__":
    self_check()
    print("partition model: all checks passed")
