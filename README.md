# Congaree-HN

Congaree-HN is a coherent home node for the cluster interconnect of a mobile
SoC, written in SystemVerilog. It is the point of coherence for one quarter of
physical memory. It keeps a snoop filter of 16,384 entries (2,048 sets by 8
ways) with presence vectors and MOESI owner tracking for six clusters, holds
64 transactions in flight on 64-byte lines, and reaches memory through a
256-bit AXI4 master. Registers sit on APB.

```
          REQ SRSP WDAT (x N clusters)              SNP RSP DAT (x N clusters)
                 |                                          ^
                 v                                          |
          +-------------+    +-------------+    +-----------+-----------+
          |   ingress   |--->| transaction |--->| snoop     | response  |
          |   checker   |    |   tracker   |    | engine    | return    |
          +-------------+    +------+------+    +-----------+-----------+
                 |             ops  |  ^ decisions   ^            ^
                 |                  v  |             |            |
                 |           +-------------+   +----------+       |
                 |           | snoop filter|<--| scrubber |       |
                 |           | 4 banks     |   +----------+       |
                 |           +------+------+                      |
                 |                  | AR                          |
                 v                  v                             |
          +-------------+    +-------------+                      |
          | data buffer |<-->| memory port |---> AXI4 master      |
          +-------------+    +-------------+                      |
                 +------------------------------------------------+
          fence and error control, registers (APB), interrupt
```

## Features

- Six coherent clusters by default (2 to 16 by parameter), each with
  credited REQ, SRSP, WDAT, SNP, RSP and DAT channels and header parity.
- Snoop filter of 2,048 sets by 8 ways in four one-port banks, with a
  read-modify-write pipeline, bypass for back-to-back ops on one set,
  not-recently-used replacement and back-invalidation of victims.
- ReadShared, ReadUnique, Upgrade, WriteBackFull, Evict, CleanShared,
  CleanInvalid and MakeInvalid, with cache-to-cache forwarding and owner
  hand-off into O.
- Ingress checks of parity, opcode, address, duplicate IDs and credits, each
  answered with an error response and a syndrome log entry.
- A tracker of 64 entries with an address-hazard CAM, per-line ordering and
  a replay queue.
- A scrubber that clears stale presence bits, and fencing of a cluster that
  stops answering.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, channels, protocol, ordering, registers |
| `doc/microarchitecture.rst` | units, pipeline, snoop filter, tracker, data path |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/protocol_models.rst` | protocol models and their findings |
| `doc/test_plan.rst` | testbench, checks, tests and cover points |
| `doc/known_issues.rst` | open failures, missed targets and missing features |
| `include/cghn_regs.h` | register offsets and fields for software |

## Build and test

The test command is `make ci`. It runs lint (Verilator and slang on the
default, min, mid and max builds), the synthesis elaboration check, the formal
proofs, the mutants marked for CI, every unit and top-level test in both
simulators, and the coverage report. The tool set-up and the commands of the
simulator, synthesis, the router and the equivalence checker are in `tools/`
(see `tools/README.rst`).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | synthesis elaboration, refusing latches, loops and bad nets |
| `make test` | unit and top-level tests in both simulators |
| `make formal` | small-size proofs of the properties in `formal/` |
| `make mutants` | the mutant table `dv/mutants.tsv`, one run a row |
| `make coverage` | line, branch and cover-point coverage |
| `make measure` | the measured targets below |
| `make synth` | synthesis and timing of the full-size design |
| `make pnr` | place and route, outside CI |
| `make model` | the protocol models, outside CI |

Place and route takes the default build with a 16-entry tracker
(`syn/cghn_pnr.f`) and the same constraints as synthesis. The full-size
design is synthesized and timed only.

## Measured results

The figures below were measured on the current design. Each names the make
target that measured it, and `doc/known_issues.rst` lists every miss.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Miss latency, REQ to `arvalid` | 6 cycles | 5 cycles | `make measure` (`miss_latency`) |
| Data path throughput, six clusters, 40-cycle memory | 0.425 lines per cycle | 0.700 lines per cycle | `make measure` (`throughput`) |
| Stale presence bits, 30% silent drops, probe every 16 cycles | under 10% | 39.22% (missed) | `make measure` (`stale_bits`) |
| Silent cluster fenced | within 4,096 cycles | 953 cycles | `make measure` (`silent_cluster`) |
| Worst setup slack at 333 MHz, slow corner | 0 ps or more | -373 ps (missed) | `make synth` |
| Cells at the default build | | 208,941 | `make synth` |
| Mutants killed | 30 of 30 | 30 of 30 | `make mutants` |
| Line coverage | 90% | 98.7% | `make coverage-report` (run by `make ci`) |
| Branch coverage | 90% | 98.0% | `make coverage-report` (run by `make ci`) |
| Cover points hit | 49 of 49 | 46 of 49 (missed) | `make coverage-report` (run by `make ci`) |

The miss latency is 5 cycles at the min, mid and max builds too, and a silent
cluster is fenced within 1,082 cycles at every build (`make test`).
