from .protocol import Kind

NO_HID = 0xFF
SLOT_BASE = 0x80
HOME_AGENT = 17

PENDING = None
INV_ACK = "InvAck"
FWD_CLEAN = "FwdAck clean"
FWD_DIRTY = "FwdAck dirty"
FWD_MISS = "FwdAck miss"
FORCED = "forced WriteBack"
STAND_IN = "WriteBack in the chain"


class Txn:
    """One request at the home, or one back-invalidation slot, as the model sees it."""

    def __init__(self, seq, kind, requester, txn_id, addr, cycle, credited=False):
        self.seq = seq
        self.kind = kind
        self.requester = requester
        self.txn_id = txn_id
        self.addr = addr
        self.line = addr >> 6
        self.cycle = cycle
        self.credited = credited
        self.amo = None
        self.io = None
        self.partition = 0
        self.fate = None
        self.hid = None
        self.state = "waiting"
        self.decision = None
        self.before = None
        self.pulled_by = None
        self.forced_for = None
        self.standin_data_used = None
        self.wbpull = None
        self.answers = {}
        self.snooped = 0
        self.snoop_cycle = None
        self.snoop_presented = None
        self.first_presented = None
        self.standins = {}
        self.awaiting = {}
        self.arrived = {}
        self.memory_wanted = False
        self.memory_issued = False
        self.memory_data = None
        self.memory_error = False
        self.granted = False
        self.grant_cycle = None
        self.owner_delivered = False
        self.compack_wanted = False
        self.compack = False
        self.write_known = False
        self.write_wanted = False
        self.outputs = 0
        self.first_output = None
        self.last_event = cycle
        self.retired = False
        self.retire_cycle = None
        self.follows = None
        self.ambiguous_with = None
        self.alternative_victim = None
        self.victim_way = None
        self.slot_for = None
        self.pending_eviction = None

    @property
    def is_slot(self):
        return self.kind == Kind.BACK_INVALIDATE

    @property
    def is_io(self):
        return self.requester == 16

    def describe(self):
        who = "slot" if self.is_slot else ("io" if self.is_io else f"cluster {self.requester}")
        hid = f" hid {self.hid:#04x}" if self.hid is not None else ""
        return f"{self.kind.name} from {who} txn {self.txn_id:#04x} line {self.line:#x}{hid}"

    def pending_answers(self):
        return [c for c, answer in self.answers.items() if answer is PENDING]

    def pending_mask(self):
        mask = 0
        for c in self.pending_answers():
            mask |= 1 << c
        return mask

    def touch(self, cycle):
        self.last_event = max(self.last_event, cycle)
