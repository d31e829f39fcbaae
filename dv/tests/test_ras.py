import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.messages import DatInMsg, ReqMsg, ReqOp, RspInMsg
from mhn_tb.regs import Irq

SEEDS = [6607]

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
MEM_STATUS, MEM_ADDR_LO, MEM_ADDR_HI, MEM_INFO = 0x0420, 0x0424, 0x0428, 0x042C
PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI = 0x0430, 0x0434, 0x0438, 0x043C
CFG_STATUS, CFG_INFO = 0x0440, 0x0444
LOG_PARTS = [0x0400, 0x0410, MEM_STATUS, PROTO_STATUS, CFG_STATUS]

VALID = 1 << 0
OVERFLOW = 1 << 1
POISON_LOST = 1 << 2

REQ, RSP_IN, DAT_IN = 0, 1, 2
UNEXPECTED_RESPONSE, UNEXPECTED_DATA, DUPLICATE, CREDIT_ERROR, UNKNOWN_OPCODE = range(5)


def status(count, overflow=False, poison_lost=False):
    return VALID | (OVERFLOW if overflow else 0) | (POISON_LOST if poison_lost else 0) | min(count, 0xFFFF) << 16


def proto_info(kind, channel, source, opcode, txn_id):
    return kind | channel << 4 | source << 8 | opcode << 12 | txn_id << 16


class RasTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.irq_high = 0
        self.bench.cycle_hooks.append(self._sample_irq)

    def _sample_irq(self, cycle):
        self.irq_high += int(self.env.dut.irq.value)

    async def settle(self, cycles=60):
        await self.env.cycles(cycles)

    async def clear_all(self):
        for offset in LOG_PARTS:
            await self.env.apb.write(offset, VALID | OVERFLOW | POISON_LOST)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)

    async def expect_log(self, offset, want, details):
        apb = self.env.apb
        got = await apb.read(offset)
        assert got == want, f"log status at {offset:#06x} is {got:#010x}, expected {want:#010x}"
        for address, value in details.items():
            got = await apb.read(address)
            assert got == value, f"log detail at {address:#06x} is {got:#010x}, expected {value:#010x}"

    async def expect_irq_status(self, bits):
        got = await self.env.apb.read(IRQ_STATUS)
        assert got == bits, f"IRQ_STATUS {got:#x}, expected {bits:#x}"

    async def wait_irq(self, level, limit=8):
        for _ in range(limit):
            if int(self.env.dut.irq.value) == level:
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"irq not {level} within {limit} cycles")

    async def end_clean(self):
        await self.clear_all()
        for offset in LOG_PARTS:
            got = await self.env.apb.read(offset)
            assert got == 0, f"log status at {offset:#06x} is {got:#x} after clearing"
        await self.wait_irq(0)
        await self.finish()


@pyuvm.test()
class RasProtocolErrors(RasTest):
    """Each protocol error, provoked alone, fills PROTO_INFO and the address
    registers with its message, counts once and sets IRQ_STATUS.PROTOCOL. The
    slice keeps serving afterwards."""

    async def provoke(self, send, info, addr=0):
        apb = self.env.apb
        await self.clear_all()
        send()
        await self.settle()
        want = [status(1), info, addr & 0xFFFFFFC0, addr >> 32 & 0xFFFF, Irq.PROTOCOL]
        got = [await apb.read(offset) for offset in (PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI,
                                                     IRQ_STATUS)]
        if got != want:
            self.wrong.append(f"PROTO_STATUS, INFO, ADDR_LO, ADDR_HI, IRQ_STATUS {[hex(v) for v in got]}, "
                              f"expected {[hex(v) for v in want]}")

    async def body(self):
        bench = self.bench
        env = self.env
        self.wrong = []
        line = self.lines(1, base=0x52000)[0]
        bench.init_lines([line])
        addr = line << 6 | 0x28
        high = (0x9ABC << 32) | 0x12345640

        port = env.cluster(3)
        await self.provoke(lambda: port.send_req(ReqMsg(9, 3, 0x21, high)),
                           proto_info(UNKNOWN_OPCODE, REQ, 3, 9, 0x21), high)
        await self.provoke(lambda: port.send_req(ReqMsg(int(ReqOp.ATOMIC), 3, 0x22, addr & ~7, amo_op=12,
                                                        amo_size=1)),
                           proto_info(UNKNOWN_OPCODE, REQ, 3, int(ReqOp.ATOMIC), 0x22), addr & ~7)
        await self.provoke(lambda: port.send_req(ReqMsg(int(ReqOp.READ_SHARED), 3, 0x23, addr, credited=1)),
                           proto_info(CREDIT_ERROR, REQ, 3, int(ReqOp.READ_SHARED), 0x23), addr)
        await self.provoke(lambda: port.send_req(ReqMsg(int(ReqOp.CREDIT_RETURN), 3, 0x24, 0)),
                           proto_info(CREDIT_ERROR, REQ, 3, int(ReqOp.CREDIT_RETURN), 0x24), 0)

        port = env.cluster(6)
        await self.provoke(lambda: port.send_rsp(RspInMsg(5, 6, 0x31)),
                           proto_info(UNKNOWN_OPCODE, RSP_IN, 6, 5, 0x31))
        bench.model.inject("rsp_in", 6, 0x32)
        await self.provoke(lambda: port.send_rsp(RspInMsg(0, 6, 0x32)),
                           proto_info(UNEXPECTED_RESPONSE, RSP_IN, 6, 0, 0x32))
        bench.model.inject("rsp_in", 6, 0x33)
        await self.provoke(lambda: port.send_rsp(RspInMsg(4, 6, 0x33)),
                           proto_info(UNEXPECTED_RESPONSE, RSP_IN, 6, 4, 0x33))
        bench.model.inject("dat_in", 6, 0x34)
        await self.provoke(lambda: port.send_dat(DatInMsg(6, 0x34, (1 << 512) - 1)),
                           proto_info(UNEXPECTED_DATA, DAT_IN, 6, 0, 0x34))

        await bench.load(9, line)
        await bench.load(10, line)
        assert not self.wrong, "; ".join(self.wrong)
        await self.end_clean()


@pyuvm.test()
class RasDuplicateRequest(RasTest):
    """Two CleanEvicts of one line from one cluster, the second sent before
    the first is answered: the second is logged as a duplicate and both get
    their Comp in accept order."""

    async def body(self):
        bench = self.bench
        env = self.env
        line = self.lines(1, base=0x52100)[0]
        bench.init_lines([line])
        cluster = bench.cluster(7)
        comps = []
        original = cluster.receive_rsp

        def receive(msg):
            if msg.txn_id in (0xE0, 0xE1):
                comps.append(msg.txn_id)
            else:
                original(msg)

        cluster.receive_rsp = receive
        await self.clear_all()
        port = env.cluster(7)
        port.send_req(ReqMsg(int(ReqOp.CLEAN_EVICT), 7, 0xE0, line << 6))
        port.send_req(ReqMsg(int(ReqOp.CLEAN_EVICT), 7, 0xE1, line << 6))
        await self.settle(80)
        assert comps == [0xE0, 0xE1], f"Comps for {[hex(c) for c in comps]}"
        await self.expect_log(PROTO_STATUS, status(1), {
            PROTO_INFO: proto_info(DUPLICATE, REQ, 7, int(ReqOp.CLEAN_EVICT), 0xE1),
            PROTO_ADDR_LO: (line << 6) & 0xFFFFFFC0,
            PROTO_ADDR_HI: (line << 6) >> 32 & 0xFFFF,
        })
        await self.expect_irq_status(Irq.PROTOCOL)

        await self.clear_all()
        io_reads = [cocotb.start_soon(env.io.read(line << 6, 64, arid=k)) for k in range(3)]
        for read in io_reads:
            assert (await read).resp == AxiResp.OKAY
        await self.settle()
        assert await env.apb.read(PROTO_STATUS) == 0, "I/O requests to one line were logged as duplicates"
        await self.end_clean()


@pyuvm.test()
class RasLogOverflow(RasTest):
    """Three protocol errors, two of them in one RSP in beat: the details are
    those of lane 0 of the first, COUNT is 3 and OVERFLOW is set. Writing
    VALID clears VALID and COUNT and leaves OVERFLOW until it is written."""

    async def body(self):
        env = self.env
        await self.clear_all()
        port = env.cluster(5)
        port.send_req(ReqMsg(12, 5, 0x41, 0x1_0000_0040))
        await self.settle(20)
        env.cluster(8).send_rsp(RspInMsg(6, 8, 0x42))
        env.cluster(9).send_rsp(RspInMsg(7, 9, 0x43))
        await self.settle()
        await self.expect_log(PROTO_STATUS, status(3, overflow=True), {
            PROTO_INFO: proto_info(UNKNOWN_OPCODE, REQ, 5, 12, 0x41),
            PROTO_ADDR_LO: 0x40,
            PROTO_ADDR_HI: 0x1,
        })
        await env.apb.write(PROTO_STATUS, VALID)
        await self.expect_log(PROTO_STATUS, OVERFLOW, {})
        await env.apb.write(PROTO_STATUS, OVERFLOW)
        await self.expect_log(PROTO_STATUS, 0, {})

        await self.clear_all()
        self.bench.model.inject("rsp_in", 8, 0x50)
        self.bench.model.inject("rsp_in", 9, 0x51)
        env.rsp_in.put(RspInMsg(4, 8, 0x50))
        env.rsp_in.put(RspInMsg(4, 9, 0x51))
        await self.settle()
        await self.expect_log(PROTO_STATUS, status(2, overflow=True), {
            PROTO_INFO: proto_info(UNEXPECTED_RESPONSE, RSP_IN, 8, 4, 0x50),
        })
        await self.end_clean()


@pyuvm.test()
class RasConfigErrors(RasTest):
    """A write that leaves a class weight at 0 logs kind 1 with the lowest
    such class, one that leaves a way mask at 0 logs kind 0 with the
    partition, and each sets IRQ_STATUS.CONFIG."""

    async def body(self):
        bench = self.bench
        apb = self.env.apb
        await self.clear_all()
        await bench.write_register(0x0180, 0x2 | 0x0 << 4 | 0x3 << 8 | 0x0 << 12)
        await self.settle(4)
        await self.expect_log(CFG_STATUS, status(1), {CFG_INFO: 1 | 1 << 4})
        await self.expect_irq_status(Irq.CONFIG)
        assert await apb.read(0x0180) == 0x0302, "CLASS_WEIGHT does not read back what was written"

        await self.clear_all()
        await bench.write_register(0x0200 + 4 * 5, 0)
        await self.settle(4)
        await self.expect_log(CFG_STATUS, status(1), {CFG_INFO: 0 | 5 << 4})
        await bench.write_register(0x0200 + 4 * 2, 0)
        await self.settle(4)
        await self.expect_log(CFG_STATUS, status(2, overflow=True), {CFG_INFO: 0 | 5 << 4})
        await self.expect_irq_status(Irq.CONFIG)

        await self.clear_all()
        await bench.write_register(0x0180, 0x1111)
        await bench.write_register(0x0200 + 4 * 5, 0xFFFF)
        await bench.write_register(0x0200 + 4 * 2, 0x00F0)
        await self.settle(4)
        assert await apb.read(CFG_STATUS) == 0, "a non-zero weight or mask was logged"

        # a mask of 0 allocates in every way
        await bench.write_register(0x0200, 0)
        lines = self.same_set(16, set_index=33)
        bench.init_lines(lines)
        for index, line in enumerate(lines):
            await bench.load(index, line)
        await bench.quiesce()
        await self.end_clean()


@pyuvm.test()
class RasMemoryErrors(RasTest):
    """A failed memory read is logged with channel R and marks the data; a
    failed write is logged with channel B and poisons the line, whose next
    read is marked without a second log entry. A full-line write that ends
    with OKAY clears the poison."""

    async def body(self):
        bench = self.bench
        env = self.env
        read_line, write_line = self.lines(2, base=(0x1234 << 26) | 0x52200, stride=7)
        bench.init_lines([read_line, write_line])
        await self.clear_all()

        env.memory.inject_error("r", read_line << 6, AxiResp.SLVERR)
        await bench.load(2, read_line)
        await self.settle()
        addr = read_line << 6
        await self.expect_log(MEM_STATUS, status(1), {
            MEM_ADDR_LO: addr & 0xFFFFFFC0, MEM_ADDR_HI: addr >> 32 & 0xFFFF, MEM_INFO: 2,
        })
        await self.expect_irq_status(Irq.MEM_READ_ERROR)
        await bench.evict(2, read_line)
        await self.clear_all()

        await bench.store(4, write_line, 0x77, offset=8)
        env.memory.inject_error("b", write_line << 6, AxiResp.DECERR)
        await bench.evict(4, write_line)
        await bench.quiesce()
        addr = write_line << 6
        await self.expect_log(MEM_STATUS, status(1), {
            MEM_ADDR_LO: addr & 0xFFFFFFC0, MEM_ADDR_HI: addr >> 32 & 0xFFFF, MEM_INFO: 3 | 1 << 4,
        })
        await self.expect_irq_status(Irq.MEM_WRITE_ERROR)
        assert write_line in bench.model.poison
        await self.clear_all()

        await bench.load(5, write_line)
        assert bench.cluster(5).line(write_line).poisoned, "the read of a poisoned line was not marked"
        await bench.evict(5, write_line, silent=True)
        await self.settle()
        assert await env.apb.read(MEM_STATUS) == 0, "the read of a poisoned line was logged again"

        value = bytes(range(64))
        response = await env.io.write(addr, value)
        assert response.resp == AxiResp.OKAY
        await bench.quiesce()
        assert write_line not in bench.model.poison
        await bench.load(5, write_line)
        assert not bench.cluster(5).line(write_line).poisoned, "a full-line write did not clear the poison"
        await self.end_clean()


@pyuvm.test()
class RasPoisonFull(RasTest):
    """Nine lines whose writes fail: the ninth finds the poison table full,
    is logged with POISON_LOST and sets IRQ_STATUS.POISON_FULL, and a later
    read of it is not marked."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(9, base=0x52400, stride=3)
        bench.init_lines(lines)
        await self.clear_all()
        for line in lines:
            env.memory.inject_error("b", line << 6, AxiResp.SLVERR)
            await env.io.write(line << 6, bytes([0x5A] * 64))
            await bench.quiesce()
        await self.expect_log(MEM_STATUS, status(9, overflow=True, poison_lost=True), {
            MEM_ADDR_LO: (lines[0] << 6) & 0xFFFFFFC0, MEM_INFO: 2 | 1 << 4,
        })
        await self.expect_irq_status(Irq.MEM_WRITE_ERROR | Irq.POISON_FULL)
        assert lines[-1] not in bench.model.poison and all(line in bench.model.poison for line in lines[:8])
        await self.clear_all()

        # the lost write left memory as it was
        bench.golden.init_line(lines[-1], env.memory.read_line(lines[-1] << 6))
        await bench.load(3, lines[-1])
        assert not bench.cluster(3).line(lines[-1]).poisoned, "the line lost to a full table was marked"
        await bench.load(3, lines[0])
        assert bench.cluster(3).line(lines[0]).poisoned, "a poisoned line was not marked"
        await self.end_clean()


@pyuvm.test()
class RasInterrupt(RasTest):
    """irq is the registered OR of IRQ_STATUS AND IRQ_ENABLE: it stays low for
    a disabled class, rises one cycle after the status bit of an enabled
    class, rises when the enable is written for a status already set, and
    falls after the W1C write."""

    async def body(self):
        env = self.env
        apb = env.apb
        await self.clear_all()
        await apb.write(IRQ_ENABLE, Irq.CONFIG)
        port = env.cluster(1)
        port.send_rsp(RspInMsg(7, 1, 0x11))
        await self.settle()
        await self.expect_irq_status(Irq.PROTOCOL)
        assert self.irq_high == 0, "irq rose for a disabled class"

        await apb.write(IRQ_ENABLE, Irq.CONFIG | Irq.PROTOCOL)
        await self.wait_irq(1, limit=3)
        await apb.write(IRQ_STATUS, Irq.CONFIG)
        await env.cycles(3)
        assert int(env.dut.irq.value), "a W1C write of another bit dropped irq"
        await apb.write(IRQ_STATUS, Irq.PROTOCOL)
        await self.wait_irq(0, limit=3)

        await self.bench.write_register(0x0180, 0x1101)
        rise = None
        for cycle in range(8):
            await RisingEdge(env.dut.clk)
            if int(env.dut.irq.value):
                rise = cycle
                break
        assert rise is not None, "irq did not follow IRQ_STATUS.CONFIG"
        await self.expect_irq_status(Irq.CONFIG)
        await apb.write(IRQ_ENABLE, 0)
        await self.wait_irq(0, limit=3)
        await apb.write(IRQ_STATUS, Irq.CONFIG)
        await self.bench.write_register(0x0180, 0x1111)
        await self.end_clean()
