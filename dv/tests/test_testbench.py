import cocotb

from mhn_tb import selfcheck
from mhn_tb.interconnect import Pipe
from mhn_tb.pacing import Pacing

BUILDS = ("default",)
SEEDS = [1701]

RUNS = [
    dict(build="small", workload="mix", lines=64, cycles=3000, trace=True),
    dict(build="default", workload="random", lines=24, cycles=3000, trace=True),
    dict(build="default", workload="random", lines=8, cycles=3000, evicting=True, rate=0.3, depth=2),
]


@cocotb.test()
async def models_against_python_slice(dut):
    """The cluster models, the reference model, the checkers and the trace
    rebuild against the Python slice of refmodel.pyslice, with no RTL
    involved: retries and credits, forced and stale WriteBacks, forwards,
    atomics and back-invalidations must all check out."""
    for index, run in enumerate(RUNS):
        result = selfcheck.run(seed=1701 + index, **run)
        dut._log.info("%s: %d acceptances, %d refusals, %d reads checked", run, result["acceptances"],
                      result["refusals"], result["reads_checked"])
        assert not result["problems"], result["problems"][:5]
        assert not result["open"], f"operations never completed: {result['open']}"
        assert result["reads_checked"] > 100


@cocotb.test()
async def interconnect_keeps_pipe_order(dut):
    """A pipe delivers its messages in the order they were pushed, and
    fails when two of them have been swapped behind its back."""
    pipe = Pipe(Pacing(delay=(0, 5)))
    for number in range(4):
        pipe.push(number, f"message {number}")
    assert [pipe.pop() for _ in range(2)] == ["message 0", "message 1"]

    pipe.entries[0], pipe.entries[1] = pipe.entries[1], pipe.entries[0]
    try:
        pipe.pop()
    except AssertionError as error:
        assert "message 3" in str(error), str(error)
    else:
        raise AssertionError("a swapped pipe delivered without an error")

    pipe.clear()
    pipe.push(10, "after reset")
    assert pipe.pop() == "after reset"
