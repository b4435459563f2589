# Congaree-HN

Congaree-HN is a coherent home node for the cluster interconnect of a mobile
SoC, written in SystemVerilog. It is the point of coherence for one quarter of
physical memory. It keeps a snoop filter of 16,384 entries (2,048 sets by 8
ways) with presence vectors and MOESI owner tracking for six clusters, holds
64 transactions in flight on 64-byte lines, and reaches memory through a
256-bit AXI4 master. Registers sit on APB. The repository also holds the
system cache slice, a block of its own that sits below the home nodes
([System cache slice](#system-cache-slice)).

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
  read-modify-write pipeline, bypass for back-to-back ops on one set, a
  decision register toward the other units, and back-invalidation of
  victims. Replacement takes clean shared entries untouched since their
  set's last scrub probe first.
- ReadShared, ReadUnique, Upgrade, WriteBackFull, Evict, CleanShared,
  CleanInvalid and MakeInvalid, with cache-to-cache forwarding and owner
  hand-off into O.
- Ingress checks of parity, opcode, address, duplicate IDs and credits. A
  refused request sent with a credit gets an error response. Its syndrome
  log entry is lost, and counted, when the previous entry of its cluster
  and channel still waits at the ingress (`doc/known_issues.rst`).
- A tracker of 64 entries with an address-hazard CAM, per-line ordering, a
  replay queue, a two-cycle retirement and an admission register that picks
  the next cluster's request a cycle ahead.
- DAT beats read ahead of their credit and held in the output register, so
  clusters whose credits return together are served in one cycle.
- Snoops issued per target, so that a cluster that holds back its SNP
  credits delays no snoop to another cluster, with the credit wait and the
  answer wait timed apart.
- A scrubber at a programmed interval that keeps its rate while fewer than
  half of its probes are deferred and internal tracker entries are free, and
  fencing of a cluster that stops answering.
- A lost-line table of 16 entries for lines lost with a fenced owner, read
  and cleared by software, so that poison never takes a way from a healthy
  cluster while the table has room.
- A reset synchronizer on `rst_n` (asynchronous assertion, release two
  cycles after `rst_n` rises).

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, channels, protocol, ordering, reset |
| `doc/interface_registers.rst` | register map and fields |
| `doc/microarchitecture.rst` | units, pipeline, snoop filter, tracker, data path |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/protocol_models.rst` | protocol models and their findings |
| `doc/test_plan.rst` | testbench, checks, tests and cover points |
| `doc/known_issues.rst` | open failures, missed targets and weaknesses |
| `include/cghn_regs.h` | register offsets and fields for software |

## Build and test

The test command is `make ci`. It runs the formal proofs of both blocks
first and alone, then for both blocks lint (Verilator and slang on the
default, min, mid and max builds), the synthesis elaboration check, the
mutants marked for CI and every unit and top-level test in both simulators,
and last the coverage report of each block. Known failures, listed with their reason in
`dv/tests/known_fail.list` and `dv/slc/tests/known_fail.list`, are reported
without failing the run. `TEST=slc:NAME` picks a test of the slice alone.
The tool set-up and the commands of the simulator, synthesis, the router and
the equivalence checker are in `tools/` (see `tools/README.rst`).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | synthesis elaboration, refusing latches, loops and bad nets |
| `make test` | unit and top-level tests in both simulators |
| `make formal` | small-size proofs of the properties in `formal/` |
| `make mutants` | the mutant table `dv/mutants.tsv`, one run a row |
| `make mutants-slc` | the slice's mutant table `dv/slc/mutants.tsv`, one run a row |
| `make coverage` | line, branch and cover-point coverage |
| `make measure` | the measured targets below, with a limit of its own |
| `make regress` | the random tests on ten seeds at every build in both simulators, outside CI |
| `make synth` | synthesis and timing of the full-size design |
| `make synth-slc` | synthesis and timing of the slice at its default build |
| `make pnr` | synthesis, place and route and equivalence, outside CI |
| `make gates` | the layout build's synthesized netlist from unknown state through reset and one test |
| `make model` | the protocol models, outside CI |

Place and route takes the default build with a 16-entry tracker
(`syn/cghn_pnr.f`) and the same constraints as synthesis. The full-size
design is synthesized and timed only.

The stale-bit target is measured by `stale_bits` under `make measure`,
which runs four walks of the scrubber (131,072 cycles) and is too long for a
CI test. CI runs `stale_bits_short`, the same traffic with one walk sampled, and
`stale_bits_stress`, a small-cache run that is stale by construction and is
listed as a known failure.

## Release 1.0

This release adds the lost-line table, per-target snoops, the two-cycle
retirement, the snoop filter's decision register, the admission register
ahead of the tracker, the DAT output stage that holds a beat for a missing
credit, the REQ input buffers that hold a cluster while its error queue is
full, and the reset synchronizer. It closes the victim hang, two losses of
poison at a fence, the loss of a write-back queued at a leave, a leave that
ended with snoop data, a scrub query or an error response owed, the loss
of dirty data granted to a cluster after its `coh_req` fell, the delay of
other clusters' snoops by a cluster that keeps its SNP credits back, and
dropped error responses. Since then a request of a fenced cluster that had
not been decided at the fence is discarded, the fence unit's log entries
carry the line of the wait, that of a refused request's error response
included, the tracker's bad write data entry keeps the line it had when the
data arrived, a SNP credit wait fences as a downstream-credit wait, a scrub
probe no longer waits for a free scrub slot, and the port delays follow the
neighbours' clock at both corners. Each figure below names the
make target that measured it, on the present RTL unless the row says
otherwise (seed 1 for the simulations). `doc/known_issues.rst` lists every miss and open weakness.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Miss latency, REQ to `arvalid` | 6 cycles | 5 cycles | `make measure` (`miss_latency`) |
| Data path throughput, six clusters, 40-cycle memory, about two memory writes for every five reads (interface section 14) | 0.425 lines per cycle | 0.582 lines per cycle | `make measure` (`throughput`) |
| Stale presence bits, 2,048-line caches, 30% silent drops, probe every 16 cycles | under 10% | 8.50% | `make measure` (`stale_bits`) |
| Silent cluster fenced | within 4,096 cycles | 940 cycles | `make measure` (`silent_cluster`) |
| Healthy snoop wait beside a cluster short of SNP credits, idle block | bound of section 7.4 | within the bound | `make test` (`snoop_wait`, `snoop_wait_ports`) |
| Healthy snoop wait beside a cluster keeping its SNP credits back, under traffic | rule of section 7.4 | within the rule | `make test` (`snoop_withhold_traffic`) |
| Worst setup slack at 333 MHz, slow corner | 0 ps or more | +118.6 ps | `make synth` |
| Cells at the default build | | 324,638 | `make synth` |
| Layout, 16-entry tracker: setup slack, slow and fast corner | 0 ps or more | 1,082.1 ps and 1,434.6 ps | `make pnr` |
| Layout, 16-entry tracker: hold slack, slow and fast corner | 0 ps or more | 46.5 ps and 21.0 ps | `make pnr` |
| Layout, 16-entry tracker: input setup slack, slow and fast corner | 0 ps or more | 1,098.6 ps and 1,434.6 ps | `make pnr` |
| Layout, 16-entry tracker: output hold slack, slow and fast corner | 0 ps or more | 91.0 ps and 29.5 ps | `make pnr` |
| Layout, 16-entry tracker: hold buffers | | 1,099 | `make pnr` |
| Layout: unrouted nets, router DRC violations, ports without min and max delays | 0 | 0 | `make pnr` |
| Routed netlist equal to synthesized netlist | proved | proved | `make pnr` |
| Synthesized netlist equal to RTL | proved | proved | `make pnr` |
| Netlist from unknown state: control outputs known after reset, one test | pass | pass | `make gates` |
| Mutants killed | every row marked for CI | 51 of 51 | `make mutants-ci-home` (run by `make ci`) |
| Line and branch coverage | 90% | 99.5% and 98.2% | `make coverage-report-home` (run by `make ci`) |
| Cover points hit | 50 of 50 | 50 of 50 | `make coverage-report-home` (run by `make ci`) |

The proof of the synthesized netlist takes the reset synchronizer apart: it
is proved alone, and the design is proved with it and the RAM macros as
boxes compared at their pins. The SDC gives setup and hold their own clock
uncertainty (50 ps and 10 ps) and counts every port delay from the
neighbours' clock, which is taken to reach their registers when this
block's clock reaches its own, at each corner (`doc/interface.rst`, section
4.1). The layout references the port delays to a clock pin of the block's
tree, where the clock arrived 359 to 386 ps after the edge at the slow
corner and 217 to 233 ps at the fast one. Synthesis, which has no tree,
takes them from a virtual clock at the registers. Both proofs of the run in
the table passed within a wall budget of 2,400 s
(`make pnr LEC_WALL_SECONDS=2400`), and `make gates` passed on that
netlist. The layout's synthesis of the 16-entry tracker build counted
161,267 cells. `tools/pnr_hold.sh` runs the layout only to the clock tree
for a hold report (`syn/layout_hold_report.tcl`). It is outside the build
and CI, runs at commit 8d67e86 or later with that commit's layout
configuration, and was not run on the present RTL, whose layout needs no
ECO or metal change.

`make regress` passed all 350 runs in Verilator (min 80, default 90, mid
90, max 90) on the present RTL. Its four-state runs and the slice's list
were not run (`doc/known_issues.rst`).

`make ci` on a clean clone of 243e991 (the present RTL and tests) with an
empty home folder took 30 minutes on the 8-core machine. It passed every
proof, lint and elaboration of both blocks at every build, the home node's
51 mutants marked for CI and the slice's 29, and both coverage reports. Of
its 1,190 runs 1,180 passed, and ten were the listed known failures
(`stale_bits_stress`, `ack_before_timeout` and `wdat_before_timeout`).

## System cache slice

The system cache slice is a memory-side, write-back cache for one quarter
of physical memory, below the home nodes and usable without them. It takes
reads and writes of 64-byte lines on a 256-bit AXI4 slave port, keeps them
in a set-associative array of SRAM macros (2,048 sets by 16 ways, 2 MiB, at
the default build) and reaches memory through a 256-bit AXI4 master. Every
request names a partition on its AXI user bits, and software gives each
partition its ways, a capacity limit and an allocation policy. Registers
sit on APB. Its top is `cghn_slc_top`, and its RTL, lists and checkers are
in `rtl/slc/`, its testbench and tests in `dv/slc/`, its documents in
`doc/slc/` and its constraints in `syn/slc/`.

```
   AR AW W (upstream AXI4)                        R B (upstream AXI4)
        |                                                ^
        v                                                |
  +-----------+    +-------------+    +--------------+   |
  |  ingress  |--->| transaction |--->|   response   |---+
  |           |    |   tracker   |    |    return    |
  +-----+-----+    +--+-------+--+    +------+-------+
        | W beats     | ops   ^ results       | beats
        v             v       |               |
  +-----------+    +----------+--+    +-------+------+
  |   line    |<-->| tag pipeline|--->|  data array  |
  |  buffer   |    |  4 banks    |    |   4 banks    |
  +-----+-----+    +------+------+    +--------------+
        |                 ^ walk ops
        v                 |
  +-----------+    +------+------+
  |  memory   |    | maintenance |<-- registers (APB), interrupt
  |   port    |    |   walks     |
  +-----+-----+    +-------------+
        v
   downstream AXI4 master
```

Features:

- Sets 256 to 4,096, ways 4 to 16, tracker entries 16 to 128 and
  partitions 2 to 32 by parameter, built and tested at the default, min,
  mid and max builds.
- Read and write hits, allocating and non-allocating misses, full-line and
  partial writes (read-merge-write on a hit, a write with strobes to memory
  on a miss), dirty victims through eight write-back slots, and failed
  fills that keep their way until it is invalidated.
- Per-line order by a line-hazard CAM and wait chains, per-ID order of R
  and B, and an outstanding-write table of 16 entries that holds a read or
  write of a line until the B of an earlier write of that line.
- A tag pipeline of four one-port banks with a bypass for back-to-back ops
  on one set, way locks, and a victim choice in one step with the partition
  limit checked first and 2-bit re-reference values.
- Partitions with enable, read and write allocation, way mask, capacity
  limit, occupancy and hit and miss counters.
- Clean, clean-invalidate and invalidate walks of the slice or of one
  partition, bounded under traffic, and the init walk after reset.
- Refused AXI forms answered with SLVERR or DECERR after their write data,
  a syndrome log of eight entries with a lost count, and an interrupt.

| Document | Contents |
| --- | --- |
| `doc/slc/interface.rst` | ports, accepted forms, order, partitions, walks, errors, reset, requests that meet |
| `doc/slc/interface_registers.rst` | register map and fields |
| `doc/slc/microarchitecture.rst` | units, pipeline, tag pipeline, tracker, data path |
| `doc/slc/protocol_model.rst` | the per-line order model and its findings |
| `doc/slc/design_review.rst` | review findings and faults found while building, with their tests |
| `doc/slc/test_plan.rst` | testbench, reference model, checkers and tests |
| `doc/slc/known_issues.rst` | open failures, missed targets and checks not yet made |
| `include/cghn_slc_regs.h` | register offsets and fields for software |

Each figure below names the make target that measured it, on the present
RTL (seed 1 for the simulations). `make measure` runs the slice's four
figures in the four-state simulator after the home node's. `make test`
runs the test of every row of the request table at the default, min, mid
and max builds in both simulators, and the runs of
`dv/slc/tests/regress.list` run only under `make regress`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency, AR handshake to the first R beat, idle | within 10 cycles | 10 cycles | `make measure` (`hit_latency`) |
| Read miss latency, AR handshake to the downstream AR, idle | within 7 cycles | 6 cycles | `make measure` (`miss_latency`) |
| Hit throughput, 2:1 mix of whole lines, four IDs, warmed footprint that fits | 0.425 lines per cycle on R | 0.496 | `make measure` (`throughput_hit`) |
| Miss throughput, the same mix over four times the slice, 40-cycle memory | 0.425 lines per cycle on R | 0.445 | `make measure` (`throughput_miss`) |
| Slice clean under a full-rate write flood over one set, W at half rate | 68,436 cycles (interface section 8.4) | 8,723 cycles | `make test` (`walk_write_flood`) |
| Worst setup slack at 333 MHz, slow corner, default build | 0 ps or more | -206.8 ps (missed, see the known issues) | `make synth-slc` |
| Cells at the default build | | 350,954 | `make synth-slc` |
| Mutants killed | every row marked for CI | 29 of 29 rows marked for CI, 29 of 30 in all (m24 waived) | `make mutants-ci-slc` (run by `make ci`) |
| Line and branch coverage | 90% | 100.0% and 100.0% | `make coverage-report-slc` (run by `make ci`) |

The slice has not been placed and routed. `doc/slc/known_issues.rst` lists
this and every other open item.
