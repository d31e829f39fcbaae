from dataclasses import dataclass
from enum import IntEnum

from .directory import DirState, Entry, one_hot


class Kind(IntEnum):
    READ_SHARED = 0
    READ_EXCLUSIVE = 1
    UPGRADE = 2
    WRITE_BACK = 3
    CLEAN_EVICT = 4
    ATOMIC = 5
    CREDIT_RETURN = 6
    READ_ONCE = 8
    WRITE_UNIQUE = 9
    BACK_INVALIDATE = 10


class Grant(IntEnum):
    NONE = 0
    DATA_S = 1
    DATA_E = 2
    GRANT_M = 3
    NACK = 4
    COMP = 5
    WB_PULL_OWN = 6
    WB_PULL_DISCARD = 7
    ATOMIC_DATA = 8
    IO_READ = 9
    IO_WRITE = 10


class Snoop(IntEnum):
    INVALIDATE = 0
    FWD_SHARED = 1
    FWD_EXCLUSIVE = 2


# memory reads: none, at once, or only after a FwdAck miss or an InvAck from the owner
MEM_NONE = 0
MEM_NOW = 1
MEM_ON_MISS = 2


@dataclass
class Decision:
    kind: Kind
    requester: int
    before: Entry
    after: Entry
    allocate: bool = False
    snoop: Snoop = None
    targets: int = 0
    fwd_home: bool = False
    owner: int = None
    memory_read: int = MEM_NONE
    grant: Grant = Grant.NONE
    grant_on_miss: Grant = Grant.NONE
    writes_line: bool = False

    def describe(self):
        text = f"{self.kind.name} by {self.requester} on {self.before}: "
        if self.snoop is not None:
            text += f"{self.snoop.name} {self.targets:#06x}, "
        return text + f"{self.grant.name}, after {self.after}"


def decide(kind, requester, entry):
    """The directory decision table for one lookup."""
    r = requester
    state = entry.state
    owner = entry.owner
    mine = entry.records(r) if r < 16 else False
    d = Decision(kind, r, entry.copy(), entry.copy())

    if kind == Kind.READ_SHARED:
        if state == DirState.I or (state == DirState.E and owner == r):
            d.memory_read, d.grant, d.after = MEM_NOW, Grant.DATA_E, Entry(DirState.E, one_hot(r))
            d.allocate = state == DirState.I
        elif state == DirState.S:
            others = entry.presence & ~one_hot(r)
            d.memory_read = MEM_NOW
            if others:
                d.grant, d.after = Grant.DATA_S, Entry(DirState.S, entry.presence | one_hot(r))
            else:
                d.grant, d.after = Grant.DATA_E, Entry(DirState.E, one_hot(r))
        else:
            d.snoop, d.targets, d.owner = Snoop.FWD_SHARED, one_hot(owner), owner
            d.memory_read, d.grant_on_miss = MEM_ON_MISS, Grant.DATA_S
            d.after = Entry(DirState.S, one_hot(owner) | one_hot(r))
        return d

    if kind == Kind.READ_EXCLUSIVE:
        d.after = Entry(DirState.E, one_hot(r))
        if state == DirState.I or (state == DirState.E and owner == r):
            d.memory_read, d.grant, d.allocate = MEM_NOW, Grant.DATA_E, state == DirState.I
        elif state == DirState.S:
            d.memory_read, d.grant = MEM_NOW, Grant.DATA_E
            targets = entry.presence & ~one_hot(r)
            if targets:
                d.snoop, d.targets = Snoop.INVALIDATE, targets
        else:
            d.snoop, d.targets, d.owner = Snoop.FWD_EXCLUSIVE, one_hot(owner), owner
            d.memory_read, d.grant_on_miss = MEM_ON_MISS, Grant.DATA_E
        return d

    if kind == Kind.UPGRADE:
        if not mine:
            d.grant = Grant.NACK
            return d
        d.grant, d.after = Grant.GRANT_M, Entry(DirState.E, one_hot(r))
        targets = entry.presence & ~one_hot(r) if state == DirState.S else 0
        if targets:
            d.snoop, d.targets = Snoop.INVALIDATE, targets
        return d

    if kind == Kind.WRITE_BACK:
        if state == DirState.E and owner == r:
            d.grant, d.after, d.writes_line = Grant.WB_PULL_OWN, Entry(), True
        else:
            d.grant, d.after = Grant.WB_PULL_DISCARD, entry.without(r)
        return d

    if kind == Kind.CLEAN_EVICT:
        d.grant, d.after = Grant.COMP, entry.without(r)
        return d

    if kind == Kind.ATOMIC:
        d.grant, d.after, d.writes_line = Grant.ATOMIC_DATA, Entry(), True
        if state == DirState.I:
            d.memory_read = MEM_NOW
        elif state == DirState.S:
            d.memory_read, d.snoop, d.targets = MEM_NOW, Snoop.INVALIDATE, entry.presence
        else:
            d.memory_read, d.snoop, d.targets, d.owner = MEM_ON_MISS, Snoop.INVALIDATE, entry.presence, owner
        return d

    if kind == Kind.READ_ONCE:
        d.grant = Grant.IO_READ
        if state == DirState.E:
            d.snoop, d.targets, d.owner, d.fwd_home = Snoop.FWD_SHARED, one_hot(owner), owner, True
            d.memory_read, d.after = MEM_ON_MISS, Entry(DirState.S, one_hot(owner))
        else:
            d.memory_read = MEM_NOW
        return d

    if kind == Kind.WRITE_UNIQUE:
        d.grant, d.after, d.writes_line = Grant.IO_WRITE, Entry(), True
        if state == DirState.S:
            d.snoop, d.targets = Snoop.INVALIDATE, entry.presence
        elif state == DirState.E:
            d.snoop, d.targets, d.owner = Snoop.INVALIDATE, entry.presence, owner
        return d

    raise ValueError(f"no decision for {kind}")


def back_invalidation(victim):
    """Snoops of a back-invalidation slot for its victim entry."""
    d = Decision(Kind.BACK_INVALIDATE, 17, victim.copy(), Entry())
    d.snoop, d.targets = Snoop.INVALIDATE, victim.presence
    d.owner = victim.owner
    return d


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def atomic_result(op, size, old, operand):
    width = 64 if size else 32
    mask = (1 << width) - 1
    value = operand & mask
    if op == 0:
        return value
    if op == 1:
        return (old + value) & mask
    if op == 2:
        return old & value
    if op == 3:
        return old | value
    if op == 4:
        return old ^ value
    if op == 5:
        return old if signed(old, width) <= signed(value, width) else value
    if op == 6:
        return old if signed(old, width) >= signed(value, width) else value
    if op == 7:
        return min(old, value)
    if op == 8:
        return max(old, value)
    if op == 9:
        return (operand >> 64) & mask if old == value else old
    raise ValueError(f"unknown atomic op {op}")


def atomic_apply(line_data, addr, op, size, operand):
    """Returns (old value, new line) for an Atomic on a 64-byte line."""
    width = 64 if size else 32
    offset = (addr & 63) & ~(width // 8 - 1)
    mask = (1 << width) - 1
    old = line_data >> (8 * offset) & mask
    new = atomic_result(op, size, old, operand)
    return old, (line_data & ~(mask << (8 * offset))) | (new << (8 * offset))


def payload_hash(data):
    value = 0
    for word in range(16):
        value ^= data >> (32 * word) & 0xFFFFFFFF
    return value
