import collections

from .benchtest import results_dir
from .env import TbConfig
from .interconnect import InterconnectConfig
from .memory import MemoryConfig

# the specification's performance traffic
MIX = {"readshared": 50, "readexclusive": 20, "upgrade": 10, "writeback": 10, "cleanevict": 10}
WARM_UP = 1000
MEASURED = 20000


def perf_config(memory_latency, watchdog=4000):
    """Memory without backpressure at a fixed latency, REQ served round-robin."""
    config = TbConfig(memory=MemoryConfig(read_latency=(memory_latency, memory_latency),
                                          write_latency=(memory_latency, memory_latency)),
                      watchdog_cycles=watchdog)
    config.interconnect = InterconnectConfig()
    config.interconnect.set_latency(0, 3)
    return config


def working_set(build, count=2048):
    """Lines spread over the filter's sets, few enough that no request evicts."""
    return [0x40000 + (index * 7919) % (8 * build.sf_sets) for index in range(count)]


def rate(admission, start, end, requesters=None):
    """Acceptances per cycle from the first acceptance at or after start to end."""
    accepted = sorted(cycle for cycle, requester, _ in admission.acceptances
                      if start <= cycle <= end and (requesters is None or requester in requesters))
    if not accepted:
        return 0.0, 0, 0
    window = end - accepted[0]
    return len(accepted) / window, len(accepted), window


def cascades(admission):
    """Longest run of one requester's refusals in which every refusal after the
    first is of a request that crossed an earlier Retry."""
    longest = {}
    current = collections.Counter()
    for cycle, requester, txn_id, reason in admission.decisions:
        if reason is None:
            continue
        if reason == "waiting" and current[requester]:
            current[requester] += 1
        else:
            current[requester] = 1
        longest[requester] = max(longest.get(requester, 0), current[requester])
    return max(longest.values(), default=0), longest


def refusal_delays(admission, requesters, start=0):
    """Cycles from each request's first refusal to its acceptance, both counted
    at their REQ handshakes, for the requests first refused at or after start."""
    refused = {}
    delays = []
    for cycle, requester, txn_id, reason in admission.decisions:
        if requester not in requesters:
            continue
        key = (requester, txn_id)
        if reason is not None:
            refused.setdefault(key, cycle)
        elif key in refused:
            first = refused.pop(key)
            if first >= start:
                delays.append((cycle - first, requester, txn_id, first))
    return delays, refused


def report(name, build, text):
    (results_dir() / f"{name}_{build}.txt").write_text(text + "\n")
