import pyuvm

from mhn_tb.benchtest import busy_config
from mhn_tb.cluster import I, Op
from mhn_tb.env import TbConfig
from mhn_tb.flows import FlowTest
from mhn_tb.memory import MemoryConfig
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [4409]

REQUESTER = 7
SLVERR = 2
MEM_STATUS = 0x0420
MEM_INFO = 0x042C
IRQ_STATUS = 0x0008
SHARERS = (1, 2)
OWNER = 3

# old value negative, operand positive, so that every signed and unsigned
# comparison picks a different side
OLD = {32: 0x8000_0005, 64: 0x8000_0000_0000_0005}
OPERAND = 7
# operand bits the size does not use, which must be ignored
NOISE = {32: 0x5A5A_5A5A_0000_0000, 64: 0}
OFFSET = {32: 12, 64: 40}

OPERATIONS = [("swap", 0), ("add", 1), ("and", 2), ("or", 3), ("xor", 4), ("smin", 5), ("smax", 6),
              ("umin", 7), ("umax", 8), ("cas hit", 9), ("cas miss", 9)]


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def new_value(name, width, old, operand, swap):
    mask = (1 << width) - 1
    results = {
        "swap": operand,
        "add": (old + operand) & mask,
        "and": old & operand,
        "or": old | operand,
        "xor": old ^ operand,
        "smin": min(old, operand, key=lambda v: to_signed(v, width)),
        "smax": max(old, operand, key=lambda v: to_signed(v, width)),
        "umin": min(old, operand),
        "umax": max(old, operand),
        "cas hit": swap if operand == old else old,
        "cas miss": swap if operand == old else old,
    }
    return results[name]


def operand_field(name, width, old):
    """The 128-bit req_operand for one case, and the value it compares or
    combines, and the swap value."""
    swap = 0x1234_5678_9ABC_DEF0 & ((1 << width) - 1)
    if name.startswith("cas"):
        compare = old if name == "cas hit" else old ^ 1
        return compare | NOISE[width] | (swap | NOISE[width]) << 64, compare, swap
    return OPERAND | NOISE[width], OPERAND, swap


class AtomicTable(FlowTest):
    """Every operation at 32 and 64 bits on lines in one directory state.
    The old value returned with AtomicData and the new line in memory are
    computed here, and the model checks them as well."""

    holder = None

    async def body(self):
        bench = self.bench
        for width in (32, 64):
            for name, code in OPERATIONS:
                line = self.fresh()
                offset = OFFSET[width]
                base = bench.rng.getrandbits(512)
                base &= ~(((1 << width) - 1) << (8 * offset))
                base |= OLD[width] << (8 * offset)
                bench.init_lines([line], {line: base})
                line_before = await self.setup(line, base)

                operand, value, swap = operand_field(name, width, OLD[width])
                old, error = await bench.atomic(REQUESTER, line, offset, code, operand, size=int(width == 64))
                await bench.quiesce()
                case = f"{name} {width}-bit on {self.holder or 'a miss'}"
                assert not error, f"{case}: error flag"
                assert old == OLD[width], f"{case}: AtomicData {old:#x}, expected {OLD[width]:#x}"
                new = new_value(name, width, OLD[width], value, swap)
                mask = ((1 << width) - 1) << (8 * offset)
                expected = (line_before & ~mask) | (new << (8 * offset))
                assert self.memory(line) == expected, \
                    f"{case}: memory {self.memory(line):#x}, expected {expected:#x}"
                self.check_decision(self.last_lookup(line, Kind.ATOMIC), case)
                assert self.entry(line) == "I"
                for cluster in set(SHARERS) | {OWNER, REQUESTER}:
                    assert self.state(cluster, line) == I, f"{case}: cluster {cluster} keeps a copy"
        await self.finish()

    async def setup(self, line, base):
        return base

    def check_decision(self, txn, case):
        d = txn.decision
        assert d.grant == Grant.ATOMIC_DATA and str(d.after) == "I", f"{case}: {d.describe()}"


@pyuvm.test()
class AtomicMiss(AtomicTable):
    """I: memory read, ALU, write, AtomicData, no snoop."""

    def check_decision(self, txn, case):
        super().check_decision(txn, case)
        assert str(txn.decision.before) == "I" and txn.decision.snoop is None, f"{case}: {txn.decision.describe()}"


@pyuvm.test()
class AtomicShared(AtomicTable):
    """S{P}: Invalidate P, memory read at once, ALU after the last InvAck."""

    holder = "a line shared by two clusters"

    async def setup(self, line, base):
        await self.share(line, SHARERS)
        return base

    def check_decision(self, txn, case):
        super().check_decision(txn, case)
        self.expect(txn, "S{1,2}", "I", Snoop.INVALIDATE, 0b110, Grant.ATOMIC_DATA)
        assert txn.answers == {1: "InvAck", 2: "InvAck"}, f"{case}: {txn.answers}"


@pyuvm.test()
class AtomicOtherModified(AtomicTable):
    """E{o} with o in M: Invalidate o, which answers with a forced
    WriteBack, and the ALU works on o's data."""

    holder = "a line another cluster holds in M"
    writer = OWNER

    async def setup(self, line, base):
        value = 0x0123_4567_89AB_CDEF
        await self.modify(self.writer, line, value, offset=0)
        return base & ~((1 << 64) - 1) | value

    def check_decision(self, txn, case):
        super().check_decision(txn, case)
        self.expect(txn, f"E{{{self.writer}}}", "I", Snoop.INVALIDATE, 1 << self.writer, Grant.ATOMIC_DATA)
        assert txn.answers == {self.writer: "forced WriteBack"}, f"{case}: {txn.answers}"
        pull = self.messages("RSP_OUT", cluster=self.writer, message="WbPull")[-1]
        assert pull["inv_valid"] == 1 and pull["home_txn_id"] == txn.hid, f"{case}: {pull}"


@pyuvm.test()
class AtomicOwnModified(AtomicOtherModified):
    """E{r} with r in M: the Atomic invalidates its own requester, which
    answers with a forced WriteBack, and the ALU works on that data."""

    holder = "a line the requester holds in M"
    writer = REQUESTER


@pyuvm.test()
class AtomicReadError(FlowTest):
    """DR-10: the Atomic's memory read returns SLVERR. AtomicData carries
    the error flag, nothing is written, and the error is logged. The next
    Atomic on the line works on the unchanged value."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        word = self.memory(line) >> 64 & ((1 << 64) - 1)
        self.env.memory.inject_error("r", line << 6, SLVERR, 1)
        _, error = await bench.atomic(REQUESTER, line, 8, 1, 0x100)
        await bench.quiesce()
        assert error, "AtomicData after a failed read has no error flag"
        txn = self.last_lookup(line, Kind.ATOMIC)
        assert not self.seen("write", lambda p: p[0] is txn), "a flagged Atomic wrote memory"
        assert self.memory(line) >> 64 & ((1 << 64) - 1) == word
        status = await self.env.apb.read(MEM_STATUS)
        info = await self.env.apb.read(MEM_INFO)
        assert status & 1 and info & 0x13 == SLVERR, f"MEM_STATUS {status:#x}, MEM_INFO {info:#x}"
        assert await self.env.apb.read(IRQ_STATUS) >> 2 & 1

        old, error = await bench.atomic(REQUESTER, line, 8, 1, 0x100)
        await bench.quiesce()
        assert not error and old == word
        assert self.memory(line) >> 64 & ((1 << 64) - 1) == (word + 0x100) & ((1 << 64) - 1)
        await self.finish()


@pyuvm.test()
class AtomicOwnShared(AtomicTable):
    """S{P} with r in P: the Invalidate includes r, which answers InvAck
    from S at once."""

    holder = "a line the requester shares"

    async def setup(self, line, base):
        await self.share(line, (REQUESTER, SHARERS[0]))
        return base

    def check_decision(self, txn, case):
        super().check_decision(txn, case)
        presence = 1 << REQUESTER | 1 << SHARERS[0]
        self.expect(txn, str(txn.decision.before), "I", Snoop.INVALIDATE, presence, Grant.ATOMIC_DATA)
        assert txn.decision.before.presence == presence, f"{case}: {txn.decision.describe()}"
        assert txn.answers == {REQUESTER: "InvAck", SHARERS[0]: "InvAck"}, f"{case}: {txn.answers}"


@pyuvm.test()
class AtomicUnderBackpressure(FlowTest):
    """A few operations in each directory state, with random stalls on every
    port, random transit and memory latency from 20 to 60 cycles."""

    def configure(self):
        return busy_config()

    async def body(self):
        bench = self.bench
        cases = [("swap", 0, 64), ("smin", 5, 32), ("cas hit", 9, 64), ("umax", 8, 32)]
        for holder in ("miss", "shared", "other", "own"):
            for name, code, width in cases:
                line = self.fresh()
                offset = OFFSET[width]
                base = self.memory(line)
                base &= ~(((1 << width) - 1) << (8 * offset))
                base |= OLD[width] << (8 * offset)
                bench.init_lines([line], {line: base})
                if holder == "shared":
                    await self.share(line, SHARERS)
                elif holder in ("other", "own"):
                    writer = OWNER if holder == "other" else REQUESTER
                    await self.modify(writer, line, 0x0F0F_0F0F, offset=0)
                    base = base & ~((1 << 64) - 1) | 0x0F0F_0F0F
                operand, value, swap = operand_field(name, width, OLD[width])
                old, error = await bench.atomic(REQUESTER, line, offset, code, operand, size=int(width == 64))
                await bench.quiesce()
                mask = ((1 << width) - 1) << (8 * offset)
                new = new_value(name, width, OLD[width], value, swap)
                case = f"{name} {width}-bit on {holder}"
                assert not error and old == OLD[width], f"{case}: AtomicData {old:#x}"
                assert self.memory(line) == (base & ~mask) | (new << (8 * offset)), f"{case}: memory"
        await self.finish()


@pyuvm.test()
class AtomicsOnOneLine(FlowTest):
    """All 16 clusters add 1 to one word at once, with memory writes taking
    80 cycles to their B, so that every Atomic's read waits for the write of
    the one before. The old values are 0 to 15, each once, and memory ends at
    16."""

    def configure(self):
        config = TbConfig()
        config.memory = MemoryConfig(read_latency=(20, 20), write_latency=(80, 80))
        return config

    async def body(self):
        bench = self.bench
        line = self.fresh(data=0)
        ops = [Op("atomic", line, 16, size=1, amo_op=1, operand=1) for _ in range(16)]
        done = [bench.start(cluster, op) for cluster, op in enumerate(ops)]
        await self.until(lambda: all(event.is_set() for event in done), limit=6000, what="every Atomic")
        await bench.quiesce()
        olds = sorted(op.result[0] for op in ops)
        assert olds == list(range(16)), olds
        assert not any(op.result[1] for op in ops)
        assert self.memory(line) >> 128 & ((1 << 64) - 1) == 16
        await self.finish()
