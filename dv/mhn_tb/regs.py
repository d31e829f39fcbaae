STATUS = 0x0000
STATUS_SLICE_ID = 0x3
STATUS_INIT_DONE = 1 << 8

BUILD = 0x0004
IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
ID = 0x0014
BUFFERS = 0x0018


def build_fields(value):
    return {
        "trackers": value & 0xFF,
        "set_bits": value >> 8 & 0xF,
        "reserved": value >> 12 & 0x3,
        "slice_id": value >> 14 & 0x3,
        "trace_state": value >> 16 & 1,
        "trace_hash": value >> 17 & 1,
        "shared": value >> 24 & 0xFF,
    }


def id_fields(value):
    return {
        "minor": value & 0xFF,
        "major": value >> 8 & 0xFF,
        "part_number": value >> 16,
    }


def buffers_fields(value):
    return {
        "data_line_bits": value & 0xF,
        "trace_record_bits": value >> 4 & 0xF,
    }


class Irq:
    SF_CORRECTED = 1 << 0
    SF_UNCORRECTED = 1 << 1
    MEM_READ_ERROR = 1 << 2
    MEM_WRITE_ERROR = 1 << 3
    POISON_FULL = 1 << 4
    PROTOCOL = 1 << 5
    CONFIG = 1 << 6
    TRACE_TRIGGERED = 1 << 8
    TRACE_FROZEN = 1 << 9
    TRACE_OVERFLOW = 1 << 10
