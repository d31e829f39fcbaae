import collections

from .benchtest import results_dir
from .cluster import E, I, M, S, Op
from .env import TbConfig
from .interconnect import InterconnectConfig
from .memory import MemoryConfig

# the specification's performance traffic
MIX = {"readshared": 50, "readexclusive": 20, "upgrade": 10, "writeback": 10, "cleanevict": 10}
WARM_UP = 1000
MEASURED = 20000
MIX_TOLERANCE = 0.02
KIND_NAMES = {"readshared": "READ_SHARED", "readexclusive": "READ_EXCLUSIVE", "upgrade": "UPGRADE",
              "writeback": "WRITE_BACK", "cleanevict": "CLEAN_EVICT"}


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


def longest_cascade(admission):
    """Longest run of one requester's refusals in which every refusal after the
    first is of a request that crossed an earlier Retry."""
    longest = 0
    current = collections.Counter()
    for _, requester, _, reason in admission.decisions:
        if reason is None:
            continue
        if reason == "waiting" and current[requester]:
            current[requester] += 1
        else:
            current[requester] = 1
        longest = max(longest, current[requester])
    return longest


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


class MixTally:
    """Requests issued by kind over every cluster that shares the tally."""

    def __init__(self, mix=None):
        mix = mix or MIX
        total = sum(mix.values())
        self.share = {kind: weight / total for kind, weight in mix.items()}
        self.count = collections.Counter()

    def deficit(self, kind):
        return self.share[kind] * (sum(self.count.values()) + 1) - self.count[kind]


class MixTraffic:
    """The performance mix over a working set, each kind on a line whose
    state allows it. A kind drawn by weight that is already ahead of its share
    in the tally, or that no line allows, gives way to the kind furthest
    behind, so that WriteBacks and CleanEvicts keep their share although
    they need lines in M, S or E. Lines come into M by ReadExclusive stores
    and won Upgrades.

    Requests start at `rate` per cycle on average, in groups of `burst` sent
    on consecutive cycles, with at most `depth` outstanding."""

    WANTED = {"readshared": (I,), "readexclusive": (I,), "upgrade": (S,), "writeback": (M,),
              "cleanevict": (S, E)}

    def __init__(self, rng, lines, tally, depth=8, rate=1.0, burst=1, stop=None):
        self.rng = rng
        self.lines = list(lines)
        self.tally = tally
        self.depth = depth
        self.rate = rate
        self.burst = burst
        self.stop = stop
        self.pending = 0
        self.held = {S: [], M: []}
        self.issued = collections.Counter()

    def tick(self, cluster, credit=False):
        if self.stop is not None and self.stop():
            return
        if not credit and self.rng.random() < self.rate / self.burst:
            self.pending = min(self.pending + self.burst, max(self.burst, self.depth))
        if not credit and not self.pending:
            return
        if len(cluster.requests) >= self.depth or not cluster.can_request():
            return
        if self.issue(cluster) and self.pending:
            self.pending -= 1

    def issue(self, cluster):
        tally = self.tally
        drawn = self.rng.choices(list(tally.share), weights=list(tally.share.values()))[0]
        behind = sorted(tally.share, key=tally.deficit, reverse=True)
        kinds = behind if tally.deficit(drawn) < 0 else [drawn] + behind
        for kind in dict.fromkeys(kinds):
            line = self.pick(cluster, kind)
            if line is None:
                continue
            tally.count[kind] += 1
            self.issued[kind] += 1
            cluster.submit(self.make(kind, line))
            return True
        return False

    def pick(self, cluster, kind):
        wanted = self.WANTED[kind]
        if I in wanted:
            candidates = None
        else:
            candidates = self.held[M if M in wanted else S]
        for _ in range(6):
            if candidates is None:
                line = self.rng.choice(self.lines)
            elif candidates:
                index = self.rng.randrange(len(candidates))
                line = candidates[index]
                state = cluster.state(line)
                if state == I or (state == M) != (candidates is self.held[M]):
                    # lost to another cluster's request, or moved between S or E and M
                    candidates[index] = candidates[-1]
                    candidates.pop()
                    if state != I:
                        self.held[M if state == M else S].append(line)
                    continue
            else:
                return None
            record = cluster.line(line)
            if record.ops or record.request is not None or record.writeback is not None:
                continue
            if record.state in wanted:
                return line
        return None

    def keep(self, op):
        self.held[M if op.kind == "store" else S].append(op.line)

    def make(self, kind, line):
        offset = self.rng.randrange(0, 64, 8)
        if kind == "readshared":
            return Op("load", line, offset, done=self.keep)
        if kind == "readexclusive":
            return Op("store", line, offset, value=self.rng.getrandbits(64), mode="readexclusive", done=self.keep)
        if kind == "upgrade":
            return Op("store", line, offset, value=self.rng.getrandbits(64), done=self.keep)
        return Op("evict", line)


def mix_shares(admission, start, end, requesters=None):
    """Acceptances by kind between two cycles, and each kind's share."""
    counts = collections.Counter(kind.name for cycle, requester, kind in admission.acceptances
                                 if start <= cycle <= end and (requesters is None or requester in requesters))
    total = sum(counts.values()) or 1
    return counts, {name: counts[name] / total for name in KIND_NAMES.values()}


def mix_errors(shares, mix=None):
    """Kinds whose share is more than MIX_TOLERANCE from the mix."""
    mix = mix or MIX
    total = sum(mix.values())
    return {KIND_NAMES[kind]: round(shares[KIND_NAMES[kind]], 4) for kind, weight in mix.items()
            if abs(shares[KIND_NAMES[kind]] - weight / total) > MIX_TOLERANCE}
