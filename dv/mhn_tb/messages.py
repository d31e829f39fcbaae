from dataclasses import dataclass
from enum import IntEnum

CLUSTERS = 16
IO_REQUESTER = 16
LINE_BYTES = 64
DISCARD_TXN_ID = 0xFF
BACKINV_TXN_BASE = 0x80


def line_address(addr):
    return addr & ~(LINE_BYTES - 1)


class ReqOp(IntEnum):
    READ_SHARED = 0
    READ_EXCLUSIVE = 1
    UPGRADE = 2
    WRITE_BACK = 3
    CLEAN_EVICT = 4
    ATOMIC = 5
    CREDIT_RETURN = 6


class AmoOp(IntEnum):
    SWAP = 0
    ADD = 1
    AND = 2
    OR = 3
    XOR = 4
    SMIN = 5
    SMAX = 6
    UMIN = 7
    UMAX = 8
    COMPARE_SWAP = 9


class SnpOp(IntEnum):
    INVALIDATE = 0
    FWD_SHARED = 1
    FWD_EXCLUSIVE = 2


class RspInOp(IntEnum):
    INV_ACK = 0
    FWD_ACK_CLEAN = 1
    FWD_ACK_DIRTY = 2
    FWD_ACK_MISS = 3
    COMP_ACK = 4


class RspOutOp(IntEnum):
    RETRY = 0
    CREDIT_GRANT = 1
    GRANT_M = 2
    NACK = 3
    WB_PULL = 4
    COMP = 5


class DatOp(IntEnum):
    DATA_S = 0
    DATA_E = 1
    ATOMIC_DATA = 2


@dataclass
class ReqMsg:
    opcode: int
    src: int
    txn_id: int
    addr: int
    credited: int = 0
    amo_op: int = 0
    amo_size: int = 0
    operand: int = 0


@dataclass
class SnpMsg:
    opcode: int
    targets: int
    txn_id: int
    addr: int
    fwd_home: int = 0
    fwd_cluster: int = 0
    fwd_txn_id: int = 0

    def target_list(self):
        return [c for c in range(CLUSTERS) if self.targets >> c & 1]


@dataclass
class RspInMsg:
    opcode: int
    src: int
    txn_id: int


@dataclass
class DatInMsg:
    src: int
    txn_id: int
    data: int


@dataclass
class RspOutMsg:
    opcode: int
    dst: int
    txn_id: int
    home_txn_id: int
    inv_valid: int = 0
    inv_txn_id: int = 0


@dataclass
class DatOutMsg:
    opcode: int
    dst: int
    txn_id: int
    home_txn_id: int
    data: int
    error: int = 0


@dataclass
class PeerDatMsg:
    """Owner-to-requester line; it travels through the interconnect only."""

    opcode: int
    src: int
    dst: int
    txn_id: int
    home_txn_id: int
    data: int
    dirty: int = 0
