from .cluster import I, S, MixWorkload, Op


class HotLineWorkload:
    """Keeps one request for the hot line outstanding whenever the cluster's
    own serialization allows another: mostly ReadShared misses, with stores
    that invalidate every sharer, and evictions that bring the line back to a
    miss. Optional background ReadShared traffic runs beside it."""

    def __init__(self, rng, line, stop=None, store_share=0.06, background=None):
        self.rng = rng
        self.line = line
        self.stop = stop
        self.store_share = store_share
        self.background = background
        self.requests = 0

    def tick(self, cluster, credit=False):
        if self.stop is not None and self.stop():
            return
        if self.background is not None:
            self.background.tick(cluster, credit)
        if not cluster.can_request():
            return
        record = cluster.line(self.line)
        if record.ops or record.request is not None or record.writeback is not None:
            return
        rng = self.rng
        if record.state == I:
            if rng.random() < self.store_share:
                op = Op("store", self.line, rng.randrange(0, 64, 8), value=rng.getrandbits(64),
                        mode="readexclusive" if rng.random() < 0.5 else "")
            else:
                op = Op("load", self.line, rng.randrange(0, 64, 8))
        elif record.state == S:
            if rng.random() < self.store_share:
                op = Op("store", self.line, rng.randrange(0, 64, 8), value=rng.getrandbits(64))
            else:
                op = Op("evict", self.line, mode="silent" if rng.random() < 0.7 else "")
        else:
            op = Op("evict", self.line, mode="silent" if rng.random() < 0.3 else "")
        self.requests += 1
        cluster.submit(op)


THROUGHPUT_MIX = {"readshared": 50, "readexclusive": 20, "upgrade": 10, "writeback": 10, "cleanevict": 10}


def background(rng, lines, stop, depth=6):
    """The request mix of the throughput target on other lines."""
    return MixWorkload(rng, lines, THROUGHPUT_MIX, depth=depth, stop=stop)
