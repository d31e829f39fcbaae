# Morganite-HN

Morganite-HN is the home-node slice of a 16-cluster server die. It keeps an
inclusive snoop filter of 4,096 sets by 16 ways with SECDED and partitioned
pseudo-LRU, serializes every 64-byte line in accept order through 128
trackers with an address-hazard CAM and per-line waiter chains, admits one
request per cycle with retry-and-credit admission, snoops with
owner-to-requester forwarding, moves lines through a 64-line data buffer to a
512-bit AXI4 memory master and a 128-bit coherent AXI4 I/O slave, runs far
atomics, records a coherence trace and holds its registers and RAS log on
APB4. The design is SystemVerilog, one clock of 333 MHz and one reset.

```
            REQ in ─►┌─────────┐ accept  ┌──────────────┐ lookup ┌─────────────────┐   ┌──────────┐
  I/O AXI slave ────►│ ingress │────────►│ tracker table│───────►│ snoop-filter    │──►│ SF RAM   │
    RSP out (retry,◄─│ credits │◄─ frees─│ CAM, chains, │◄─result│ pipeline S0..S3 │   │ 4 banks  │
     credit grant)   └─────────┘         │ scheduler    │        └──────┬──────────┘   └──────────┘
                                         └──┬───┬───┬───┘      victim   ▼
            SNP out ◄── snoop dispatcher ◄──┘   │   │        ┌──────────────────┐
            RSP in  ──► ack collector ──────────┘   │        │ back-invalidation│ (8 slots, in CAM)
                                                    ▼        └──────────────────┘
        DAT in/out ◄──► data buffer 64 x 512 ◄──► memory AXI4 master (512-bit, 32 IDs)
                          ▲        ▲
                 atomics ALU    I/O AXI4 slave (128-bit)
  taps from every port and the pipeline ─► trace (4096 records)      APB4 ─► registers, RAS log, irq
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, messages, directory decisions, cluster rules, admission, ordering cases, trace, registers, errors, reset, targets |
| `doc/microarchitecture.rst` | units, pipelines, RAM mapping, budgets |
| `doc/design_review.rst` | review findings, model counterexamples, their fixes and the tests that cover them |
| `model/README.rst` | the two rumur models and what they leave out |
| `dv/README.rst` | the testbench and how to run single tests |
| `dv/mutants/README.rst` | the mutation table and its results |
| `sw/include/mhn_regs.h` | register offsets and fields for software |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/common` (package, RAM wrappers, SECDED, FIFO, arbiter), `rtl/macros` (simulation models of the ASAP7 macros), `rtl/top` |
| `rtl/mhn_slice.f`, `rtl/mhn_slice_small.f` | the default build and the make pnr build (256 sets, 32 trackers, one reserved tracker per requester), each with a `_sim.f` variant adding macro models and checkers |
| `dv/` | cocotb and pyuvm testbench, reference model, cluster models, unit and top-level tests, directed cases in `dv/tests/cases` |
| `model/` | rumur models of the protocol and the pipeline |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Running

`make lint test elab` is the test command. CI (`.ci/run`) installs the
Python packages into `build/venv`, runs it and then `make mutants`. Verilator 5.052,
slang and Yosys with read_slang must be on PATH.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` with reasons |
| `make test` | every unit and top-level test on fixed seeds, from random initial state with assertions on; ends with `N passed, N failed` |
| `make elab` | Yosys read_slang of both builds, failing on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | the due rows of the mutation table; CI runs it after the three above |
| `make model` | both rumur models, outside CI (installs rumur) |
| `make synth`, `make pnr` | ASAP7 synthesis of the full size and layout of the reduced build, outside CI |

## Status

Every unit is written in its final microarchitecture and connected in
`mhn_slice`. What is measured:

| Result | Figure | Measured by |
|---|---|---|
| ReadShared rows (miss, miss with eviction, S hit with DataS and DataE, E{r} re-read, forward clean, dirty, miss) | pass on both builds | `make test`, `test_readshared` |
| I/O ReadOnce, retries and credits, races of the design review, first cycles after reset | pass on both builds | `make test`, `test_io`, `test_admission`, `test_races`, `test_reset` |
| SECDED single and double errors injected in the filter RAM models | pass on the default build | `make test`, `test_secded` |
| Reset in mid-traffic | passes on the reduced build, listed as a known issue on the default build | `make test`, `test_reset.ResetMidTraffic` |
| Shares under weights 8, 4, 2, 1 | within 10% on the default build | `make test`, `test_second_review.SharesUnderWeights` |
| Throughput on ReadShared traffic only, a first figure | 0.503 accepted requests per cycle, target 0.9 | `make test`, `test_perf_throughput` |
| Protocol models | no error in the three configurations; each of the 16 replays finds its counterexample | `make model`, `make -C model replay` |
| Mutants of the due units | 16 of 18 killed, M18 and M22 listed as survivors | `make mutants` |

The flood target, the full request mix of the throughput target and the
trace zero-drop target at full load are not measured yet. `make synth` and
`make pnr` have not completed yet.

## Known issues

Tests listed in `dv/known_issues.txt` run in `make test` and are reported as
`KNOWN FAIL` without failing it. Each line there gives the reason. Beyond
those tests:

- The throughput target is missed (0.503 on ReadShared traffic against 0.9).
  Refusals for running ahead start chains of refusals of requests that had
  already crossed a Retry. With the earlier virtual-time rule the same test
  measured 0.983, but that rule gave equal shares under unequal weights.
- Trace records of RSP out, DAT out, DAT in and CompAck carry no line,
  partition or directory state, because the tracker does not pass them to
  those units, and the REQ record is stamped in I2 rather than at the port.
- A freed tracker returns to the shared pool while its requester holds any
  shared tracker, instead of to the pool it came from, because the
  allocation does not record which pool it used.
- The I/O slave returns B at the commit point, and a memory write error does
  not reach BRESP, while the interface returns B after the memory B
  response.
- The trace is large: a generic Yosys synthesis of it alone, run by hand and
  not by a make target, gave about 170,000 gates, most of them in the network
  that writes up to 31 records of one line into staging in one cycle. The
  same kind of run gave about 69,000 cells for the filter pipeline of the
  reduced build, so the reduced layout will likely need the unit-by-unit run.
- Mutants M18 and M22 survive their tests (`dv/mutants/survivors.txt`),
  and the data buffer rows M02, M03 and M04 survive `test_readshared`.
- The rumur models bound each check by a request budget and leave out the
  I/O port, more than one partition, exact virtual time, buffer capacity,
  memory errors, SECDED, trace, registers and reset.
- Coverage and formal targets are not set up.
