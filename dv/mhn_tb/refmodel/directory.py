from dataclasses import dataclass, field
from enum import IntEnum

WAYS = 16
CLUSTERS = 16
ALL_WAYS = (1 << WAYS) - 1
PLRU_NODES = WAYS - 1


class DirState(IntEnum):
    I = 0
    S = 1
    E = 2


def bits(mask):
    return [c for c in range(CLUSTERS) if mask >> c & 1]


def one_hot(cluster):
    return 1 << cluster


@dataclass
class Entry:
    """Directory entry of one line; presence is one-hot for E."""

    state: DirState = DirState.I
    presence: int = 0

    @property
    def owner(self):
        return self.presence.bit_length() - 1 if self.state == DirState.E else None

    def copy(self):
        return Entry(self.state, self.presence)

    def records(self, cluster):
        return self.state != DirState.I and bool(self.presence >> cluster & 1)

    def without(self, cluster):
        if not self.records(cluster):
            return self.copy()
        if self.state == DirState.E:
            return Entry()
        presence = self.presence & ~one_hot(cluster)
        return Entry(DirState.S, presence) if presence else Entry()

    def __str__(self):
        if self.state == DirState.I:
            return "I"
        return f"{self.state.name}{{{','.join(str(c) for c in bits(self.presence))}}}"


# hsiao columns: odd weight of at least 3, by weight then value
def _hsiao_columns():
    columns = []
    for weight in (3, 5, 7):
        columns += [value for value in range(128) if bin(value).count("1") == weight]
    return columns


HSIAO_COLUMNS = _hsiao_columns()
CHECK_BITS = 7


def hsiao_encode(entry_bits, width):
    code = 0
    for j in range(width):
        if entry_bits >> j & 1:
            code ^= HSIAO_COLUMNS[j]
    return code


def hsiao_decode(entry_bits, code, width):
    """Returns (syndrome, corrected entry bits or None when uncorrectable)."""
    syndrome = hsiao_encode(entry_bits, width) ^ code
    if syndrome == 0:
        return 0, entry_bits
    if syndrome in HSIAO_COLUMNS[:width]:
        return syndrome, entry_bits ^ (1 << HSIAO_COLUMNS.index(syndrome))
    if bin(syndrome).count("1") == 1:
        return syndrome, entry_bits
    return syndrome, None


def pack_entry(tag, entry, tag_width):
    return (tag & ((1 << tag_width) - 1)) << 18 | int(entry.state) << 16 | entry.presence


@dataclass
class Way:
    line: int
    entry: Entry


@dataclass
class FilterSet:
    ways: list = field(default_factory=lambda: [None] * WAYS)
    plru: int = 0

    def copy(self):
        # ways are replaced, never changed, so the list can be shared out
        return FilterSet(list(self.ways), self.plru)

    def find(self, line):
        for index, way in enumerate(self.ways):
            if way is not None and way.line == line:
                return index
        return None

    def touch(self, way):
        node, low, high = 0, 0, WAYS
        while high - low > 1:
            middle = (low + high) // 2
            if way < middle:
                self.plru |= 1 << node
                node, high = 2 * node + 1, middle
            else:
                self.plru &= ~(1 << node)
                node, low = 2 * node + 2, middle
        return self.plru

    def apply(self, line, new_entry, allocate, mask):
        """One lookup on this row under the given way mask, as SnoopFilter.lookup."""
        way = self.find(line)
        if way is not None:
            self.touch(way)
            if new_entry.state == DirState.I:
                self.ways[way] = None
            else:
                self.ways[way] = Way(line, new_entry.copy())
            return way, None
        if not allocate or new_entry.state == DirState.I:
            return None, None
        way, evicts = self.victim(mask or ALL_WAYS)
        victim = None
        if evicts:
            old = self.ways[way]
            victim = (old.line, old.entry.copy())
        self.ways[way] = Way(line, new_entry.copy())
        self.touch(way)
        return way, victim

    def victim(self, mask):
        for way in range(WAYS):
            if mask >> way & 1 and self.ways[way] is None:
                return way, False
        node, low, high = 0, 0, WAYS
        while high - low > 1:
            middle = (low + high) // 2
            lower = mask & ((1 << middle) - 1) & ~((1 << low) - 1)
            upper = mask & ((1 << high) - 1) & ~((1 << middle) - 1)
            go_upper = bool(self.plru >> node & 1)
            if go_upper and not upper:
                go_upper = False
            elif not go_upper and not lower:
                go_upper = True
            if go_upper:
                node, low = 2 * node + 2, middle
            else:
                node, high = 2 * node + 1, middle
        return low, True


class SnoopFilter:
    """Sets and ways of the filter as the specification's lookups leave them."""

    def __init__(self, sets):
        self.sets_count = sets
        self.set_bits = sets.bit_length() - 1
        self.sets = {}
        self.way_masks = [ALL_WAYS] * 8

    def reset(self):
        self.sets.clear()
        self.way_masks = [ALL_WAYS] * 8

    def set_index(self, line):
        return line & (self.sets_count - 1)

    def tag(self, line):
        return line >> self.set_bits

    def row(self, line):
        index = self.set_index(line)
        if index not in self.sets:
            self.sets[index] = FilterSet()
        return self.sets[index]

    def mask(self, partition):
        return self.way_masks[partition] or ALL_WAYS

    def entry(self, line):
        row = self.row(line)
        way = row.find(line)
        return row.ways[way].entry.copy() if way is not None else Entry()

    def way_of(self, line):
        return self.row(line).find(line)

    def lines_in_set(self, index):
        row = self.sets.get(index)
        return [] if row is None else [way.line for way in row.ways if way is not None]

    def lookup(self, line, partition, new_entry, allocate, mask=None):
        """Apply one lookup. Returns (way, victim) where victim is (line, entry)
        when the allocation evicts a valid way; writes nothing and returns
        (None, None) when new_entry is None and the line is absent."""
        return self.row(line).apply(line, new_entry, allocate, self.mask(partition) if mask is None else mask)

    def needs_victim(self, line, partition):
        row = self.row(line)
        if row.find(line) is not None:
            return None
        way, evicts = row.victim(self.mask(partition))
        return (row.ways[way].line, way) if evicts else None

    def drop(self, line):
        row = self.row(line)
        way = row.find(line)
        if way is not None:
            row.ways[way] = None
        return way
