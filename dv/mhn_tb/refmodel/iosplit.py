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
    """Line requests in the order the burst visits its lines, one per visit:
    a WRAP burst that starts inside a line visits that line again at its end
    and gives it a second request."""
    ordered = []
    for beat in beats(addr, length, size, burst):
        line = beat.lanes[0] // LINE_BYTES
        if not ordered or ordered[-1].line != line:
            ordered.append(IoLine(line, kind, axi_id, order, len(ordered)))
        ordered[-1].beats.append(beat)
    return ordered


def apply_write(requests, beat_list, data_beats):
    """Fold W beats into the line requests (a later FIXED beat overwrites an earlier one)."""
    by_index = {beat.index: request for request in requests for beat in request.beats}
    for beat, (wdata, wstrb) in zip(beat_list, data_beats):
        request = by_index[beat.index]
        for byte in beat.lanes:
            lane = byte % BUS_BYTES
            if not wstrb >> lane & 1:
                continue
            offset = byte % LINE_BYTES
            value = wdata >> (8 * lane) & 0xFF
            request.mask |= 1 << offset
            request.data = (request.data & ~(0xFF << (8 * offset))) | (value << (8 * offset))
    return [request for request in requests if request.mask]
