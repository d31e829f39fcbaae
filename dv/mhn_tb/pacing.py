import random
from dataclasses import dataclass


@dataclass
class Pacing:
    """Random handshake timing for one channel endpoint.

    stall is the chance, per cycle, that a source withholds valid or a sink
    withholds ready. delay is an inclusive range of extra cycles: a source
    waits that long before offering each message, a sink holds ready low that
    long after each transfer, and a pipe adds it to each message's transit.
    """

    stall: float = 0.0
    delay: tuple = (0, 0)

    def next_delay(self):
        low, high = self.delay
        return low if low == high else random.randint(low, high)

    def stalled(self):
        return self.stall > 0.0 and random.random() < self.stall

    def pause_generator(self):
        """Endless pause pattern for cocotbext-axi channels."""
        while True:
            hold = self.next_delay()
            for _ in range(hold):
                yield True
            yield self.stalled()


FREE = Pacing()
