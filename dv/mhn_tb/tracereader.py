from .refmodel.trace import (READ_DATA, READ_INDEX, SNAP_ADDR_HI,
                             SNAP_ADDR_LO, SNAP_DIR, SNAP_ENTRY, SNAP_MATCH, SNAP_STATUS, STATUS_FROZEN,
                             STATUS_OVERFLOW, STATUS_RUNNING, STATUS_SNAP_VALID, STATUS_TRIGGERED, TRACE_CTRL,
                             TRACE_DROPS, TRACE_POSITION, TRACE_POST, TRACE_PRE, TRACE_STATUS, TRACE_TIME,
                             TRIGGER_ADDR_HI, TRIGGER_ADDR_LO, TRIGGER_CTRL, TRIGGER_MASK_HI, TRIGGER_MASK_LO,
                             TraceFilter, decode, record_words)

RECORDS = 4096
BUILD = 0x0004


class TraceReader:
    """Trace control and readout through the APB window. With a watchdog,
    every APB access counts as progress, because a long readout moves no
    other port."""

    def __init__(self, apb, watchdog=None):
        self.apb = apb
        self.accesses = 0
        self.options = None
        if watchdog is not None:
            watchdog.add_progress(lambda: self.accesses)

    async def read(self, offset):
        self.accesses += 1
        return await self.apb.read(offset)

    async def write(self, offset, value):
        self.accesses += 1
        await self.apb.write(offset, value)

    async def build_options(self):
        if self.options is None:
            build = await self.read(BUILD)
            self.options = bool(build >> 16 & 1), bool(build >> 17 & 1)
        return self.options

    # filters and trigger

    async def set_filter(self, trace_filter=None, only=None):
        """Writes the filter registers; `only` names the registers to write,
        by offset, and leaves the others as they are."""
        trace_filter = trace_filter or TraceFilter()
        for offset, value in trace_filter.registers().items():
            if only is None or offset in only:
                await self.write(offset, value)

    async def set_trigger(self, line=None, mask=None, type_code=None, error_only=False, match=True):
        mask = ((1 << 42) - 1 if line is not None else 0) if mask is None else mask
        addr = (line or 0) << 6
        await self.write(TRIGGER_ADDR_LO, addr & 0xFFFFFFC0)
        await self.write(TRIGGER_ADDR_HI, addr >> 32 & 0xFFFF)
        await self.write(TRIGGER_MASK_LO, mask << 6 & 0xFFFFFFC0)
        await self.write(TRIGGER_MASK_HI, mask >> 26 & 0xFFFF)
        control = int(match) | (2 if type_code is not None else 0) | (4 if error_only else 0) \
            | ((type_code or 0) << 8)
        await self.write(TRIGGER_CTRL, control)

    # capture

    async def start(self, pre=2048, post=2048):
        await self.write(TRACE_CTRL, 0)
        await self.write(TRACE_PRE, pre)
        await self.write(TRACE_POST, post)
        await self.write(TRACE_CTRL, 1)

    async def stop(self, limit=200):
        await self.write(TRACE_CTRL, 0)
        for _ in range(limit):
            status = await self.read(TRACE_STATUS)
            if not status & STATUS_RUNNING:
                return status
        raise AssertionError("trace still running after ENABLE was written 0")

    async def trigger(self):
        await self.write(TRACE_CTRL, 1 | 2)

    async def time(self):
        return await self.read(TRACE_TIME)

    async def status(self):
        status = await self.read(TRACE_STATUS)
        position = await self.read(TRACE_POSITION)
        drops = await self.read(TRACE_DROPS)
        return {
            "running": bool(status & STATUS_RUNNING),
            "triggered": bool(status & STATUS_TRIGGERED),
            "frozen": bool(status & STATUS_FROZEN),
            "overflow": bool(status & STATUS_OVERFLOW),
            "snap_valid": bool(status & STATUS_SNAP_VALID),
            "count": status >> 16 & 0x1FFF,
            "write_index": position & 0xFFF,
            "trigger_index": position >> 16 & 0xFFF,
            "drops": drops,
        }

    # readout

    async def read_record(self, index):
        with_state, with_hash = await self.build_options()
        words = record_words(with_state, with_hash)
        await self.write(READ_INDEX, index % RECORDS)
        value = 0
        for word in range(5):
            data = await self.read(READ_DATA + 4 * word)
            if word < words:
                value |= data << (32 * word)
            elif data:
                raise AssertionError(f"READ_DATA[{word}] reads {data:#x} past the record width")
        return decode(index % RECORDS, value, with_state, with_hash)

    async def read_all(self, last=None):
        """The valid records, oldest first: the RECORD_COUNT records that end
        just before WRITE_INDEX, or only the newest `last` of them."""
        status = await self.status()
        if status["running"]:
            raise AssertionError("trace read while capture runs")
        count = status["count"] if last is None else min(last, status["count"])
        start = status["write_index"] - count
        records = [await self.read_record(start + offset) for offset in range(count)]
        return status, records

    async def snapshot(self):
        status = await self.read(SNAP_STATUS)
        addr = await self.read(SNAP_ADDR_LO) | await self.read(SNAP_ADDR_HI) << 32
        directory = await self.read(SNAP_DIR)
        match = 0
        for word in range(5):
            match |= await self.read(SNAP_MATCH + 4 * word) << (32 * word)
        entries = []
        for index in range(status >> 8 & 0xFF):
            value = await self.read(SNAP_ENTRY + 4 * index)
            entries.append({
                "home_id": value & 0xFF,
                "requester": value >> 8 & 0x1F,
                "opcode": value >> 16 & 0xF,
                "txn_id": value >> 20 & 0xFF,
                "active": value >> 28 & 1,
                "looked_up": value >> 29 & 1,
                "granted": value >> 30 & 1,
                "compack_pending": value >> 31 & 1,
            })
        return {
            "valid": bool(status & 1),
            "dir_hit": bool(status >> 1 & 1),
            "entries": status >> 8 & 0xFF,
            "matches": status >> 16 & 0xFF,
            "line": addr >> 6,
            "way": directory & 0xF,
            "state": directory >> 4 & 3,
            "presence": directory >> 16 & 0xFFFF,
            "match": match,
            "entry_list": entries,
        }
