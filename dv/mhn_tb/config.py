import os
from dataclasses import dataclass


@dataclass(frozen=True)
class BuildConfig:
    name: str
    sf_sets: int
    trackers: int
    reserved_per_requester: int
    sf_ways: int = 16
    backinv_slots: int = 8
    data_buffer_lines: int = 64
    trace_records: int = 4096

    @property
    def init_walk_cycles(self):
        return self.sf_sets // 4


BUILDS = {
    "default": BuildConfig("default", sf_sets=4096, trackers=128, reserved_per_requester=2),
    "small": BuildConfig("small", sf_sets=256, trackers=32, reserved_per_requester=1),
}


def current_build():
    return BUILDS[os.environ.get("MHN_BUILD", "default")]
