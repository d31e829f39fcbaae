from dataclasses import dataclass, field

LINE_BYTES = 64
BUS_BYTES = 16
FIXED, INCR, WRAP = 0, 1, 2


@dataclass
class Beat:
    index: int
    address: int
    lanes: list


@dataclass
class IoLine:
    """One line request of an I/O burst."""

    line: int
    kind: int
    axi_id: int
    burst: int
    order: int
    mask: int = 0
    data: int = 0
    beats: list = field(default_factory=list)
    txn: object = None


def beats(addr, length, size, burst):
    """Byte addresses that each beat of an AXI4 burst transfers."""
    count = length + 1
    size_bytes = 1 << size
    burst = INCR if burst == 3 else burst
    aligned = addr & ~(size_bytes - 1)
    total = size_bytes * count
    wrap_base = addr & ~(total - 1)
    result = []
    for n in range(count):
        if burst == FIXED:
            start = addr
        elif n == 0:
            start = addr
        elif burst == INCR:
            start = aligned + n * size_bytes
        else:
            start = wrap_base + ((aligned - wrap_base + n * size_bytes) % total)
        end = (start & ~(size_bytes - 1)) + size_bytes
        result.append(Beat(n, start, list(range(start, end))))
    return result


def split(addr, length, size, burst, kind, axi_id, order):
    """Line requests in the order the burst visits its lines."""
    lines = {}
    ordered = []
    for beat in beats(addr, length, size, burst):
        for byte in beat.lanes:
            line = byte // LINE_BYTES
            if line not in lines:
                lines[line] = IoLine(line, kind, axi_id, order, len(ordered))
                ordered.append(lines[line])
            request = lines[line]
            if not request.beats or request.beats[-1] is not beat:
                request.beats.append(beat)
    return ordered


def apply_write(requests, beat_list, data_beats):
    """Fold W beats into the line requests (a later FIXED beat overwrites an earlier one)."""
    by_line = {request.line: request for request in requests}
    for beat, (wdata, wstrb) in zip(beat_list, data_beats):
        for byte in beat.lanes:
            lane = byte % BUS_BYTES
            if not wstrb >> lane & 1:
                continue
            request = by_line[byte // LINE_BYTES]
            offset = byte % LINE_BYTES
            value = wdata >> (8 * lane) & 0xFF
            request.mask |= 1 << offset
            request.data = (request.data & ~(0xFF << (8 * offset))) | (value << (8 * offset))
    return [request for request in requests if request.mask]
