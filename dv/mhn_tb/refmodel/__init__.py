from .directory import DirState, Entry, SnoopFilter, hsiao_decode, hsiao_encode, pack_entry
from .model import ModelError, SliceModel
from .protocol import Grant, Kind, Snoop, atomic_apply, atomic_result, decide, payload_hash
