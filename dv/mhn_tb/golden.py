import logging

from .refmodel.protocol import atomic_apply

HALVES = 16
HALF_MASK = 0xFFFFFFFF


class GoldenError(AssertionError):
    pass


class Golden:
    """Per-line history of every 32-bit word's values, in the order they became newest.

    Time is a counter shared by every agent, so that events of one cycle keep
    the order in which the testbench saw them. A read must return, in every
    word, a value that was newest at some point between its issue and its
    completion.
    """

    def __init__(self, log=None, raise_errors=True):
        self.log = log or logging.getLogger("golden")
        self.raise_errors = raise_errors
        self.errors = []
        self.time = 0
        self.history = {}
        self.atomics = {}
        self.checked = 0

    def now(self):
        self.time += 1
        return self.time

    def fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        if self.raise_errors:
            raise GoldenError(text)

    def init_line(self, line, data):
        start = self.now()
        for half in range(HALVES):
            self.history[(line, half)] = [(data >> (32 * half) & HALF_MASK, start)]

    def known(self, line):
        return (line, 0) in self.history

    def newest(self, line):
        value = 0
        for half in range(HALVES):
            value |= self.history[(line, half)][-1][0] << (32 * half)
        return value

    def write(self, line, data, byte_mask, who):
        """A store or a home write: bytes under byte_mask take their new value now."""
        time = self.now()
        for half in range(HALVES):
            lanes = byte_mask >> (4 * half) & 0xF
            if not lanes:
                continue
            old = self.history[(line, half)][-1][0]
            new = data >> (32 * half) & HALF_MASK
            mask = 0
            for lane in range(4):
                if lanes >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            self.history[(line, half)].append(((old & ~mask) | (new & mask), time))

    def check_read(self, line, data, byte_mask, issue, complete, who):
        """Each 32-bit word under byte_mask must have been newest within [issue, complete]."""
        self.checked += 1
        for half in range(HALVES):
            lanes = byte_mask >> (4 * half) & 0xF
            if not lanes:
                continue
            mask = 0
            for lane in range(4):
                if lanes >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            value = data >> (32 * half) & mask
            versions = self.history[(line, half)]
            ok = False
            for index, (version, start) in enumerate(versions):
                end = versions[index + 1][1] if index + 1 < len(versions) else None
                if version & mask == value and start <= complete and (end is None or end > issue):
                    ok = True
                    break
            if not ok:
                recent = [(f"{v & mask:#x}", s) for v, s in versions[-4:]]
                self.fail(f"{who} read {value:#x} from line {line:#x} word {half} within [{issue}, {complete}]; "
                          f"newest values (value, from): {recent}")
                return False
        return True

    def register_atomic(self, cluster, txn_id, line, addr, op, size, operand, issue):
        self.atomics[(cluster, txn_id)] = (line, addr, op, size, operand, issue)

    def atomic_done(self, cluster, txn_id, old, error):
        """AtomicData left the slice: the old value was newest just before it,
        and the new value is newest from now."""
        entry = self.atomics.pop((cluster, txn_id), None)
        if entry is None:
            self.fail(f"AtomicData to {cluster} txn {txn_id:#x} for no atomic")
            return
        line, addr, op, size, operand, issue = entry
        if error:
            return
        width_bytes = 8 if size else 4
        offset = (addr & 63) & ~(width_bytes - 1)
        byte_mask = ((1 << width_bytes) - 1) << offset
        current = self.newest(line)
        now = self.now()
        self.check_read(line, old << (8 * offset), byte_mask, issue, now, f"atomic of cluster {cluster}")
        base = current & ~(((1 << (8 * width_bytes)) - 1) << (8 * offset)) | (old << (8 * offset))
        _, new_line = atomic_apply(base, addr, op, size, operand)
        self.write(line, new_line, byte_mask, f"atomic of cluster {cluster}")

    def reset(self, memory_reader, lines):
        self.history.clear()
        self.atomics.clear()
        for line in lines:
            self.init_line(line, memory_reader(line << 6))
