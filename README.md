# Swellendam-LPM

Swellendam-LPM is a multi-tenant IPv4 and IPv6 longest-prefix-match
coprocessor in SystemVerilog. Every lookup tests one on-chip Bloom filter per
active prefix length in the same cycle, reads 64-byte hash buckets over AXI4
only for the lengths that the filters flag, longest first, and returns the
next hop of the longest match. Up to 512 lookups are in flight, 16 tenants
are isolated by context quotas, deficit round robin on memory read beats and
per-tenant result credits.

```
 lookup ──► admission ──► hash ──► Bloom ──► priority select ──► probe scheduler ──► AR
                ▲                              │   ▲                    ▲
       releases └──────────────────────────────┤   │ outcomes           │ overflow hops
                                               │   │                    │
 result ◄── completion ◄───── decisions ───────┘  read tracker ◄───────┴────────────── R

 APB ──► register file: configuration banks, H3 matrix, quotas, errors, interrupt
```

## Builds

| | large | small |
|---|---|---|
| tenants | 16 | 4 |
| filter banks, words per bank | 32, 4,096 x 64 | 16, 1,024 x 64 |
| lookup contexts, outstanding reads | 512, 512 | 256, 256 |
| AXI data width | 512 (one beat a bucket) | 256 (two beats a bucket) |

The top module `swl_lpm` takes the parameter `Build` (`BuildLarge` or
`BuildSmall`).

## What works

- The whole lookup path from request stream to result stream: per-tenant
  ingress queues, guaranteed and shared context quotas, tenant-salted H3
  hashing of every active length in one pass, Bloom banks, probe rounds by
  the tenant's budget, longest-first issue with deficit round robin on read
  beats across tenants, overflow hops, out-of-order and interleaved read
  returns, decisions that wait for every longer candidate, per-tenant
  in-order results with credits.
- The APB register file with both configuration banks per tenant, the H3
  matrix, configuration checks, the PSLVERR rules, error causes and the
  interrupt. `sw/swl_lpm_regs.h` gives the register map to software.
- Both builds lint, elaborate, synthesize and pass all top-level tests and
  both unit testbenches, apart from the runs listed under known issues. `doc/test_plan.rst` lists the tests.

The update engine (ADD, DELETE, FILTER_WRITE, EPOCH_SWITCH) is not built.
Its ports are on the top and stay idle, and the testbench loads the filter
banks through their simulation models.

## Use

The test command, run by continuous integration:

```
make ci          # lint, elab, test and mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis tool's read-in: no latch, combinational loop, undriven or multiply driven net |
| `make test` | model self-test, unit testbenches of priority select and the probe scheduler, top-level tests of both builds |
| `make test-one TEST=random BUILD=small` | one top-level test |
| `make coverage` | line and branch coverage of the top-level tests |
| `make test-sim` | the top-level tests in the second simulator |
| `make synth` | synthesis and timing of both builds at the ASAP7 slow corner |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test |

Which tool runs each step, and every tool-specific command, is in `tools/`
(see `tools/README.rst`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `swl_lpm.f` |
| `dv/model/` | C++ reference model: a trie per tenant and family, and a transaction model of filters and buckets |
| `dv/tb/` | C++ top-level testbench with the AXI memory model |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutation table and scripts |
| `doc/` | interface specification, design document, design review |
| `syn/` | timing constraints and macro port views |
| `sw/` | C register header |
| `tools/` | tool commands and their versions |

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| request handshake to ARVALID, empty pipeline | at most 12 cycles | 12, both builds | `make test` (`latency`) |
| last R beat to result TVALID | at most 8 cycles | 8, both builds | `make test` (`latency`) |
| lookups admitted and results sent per cycle, no reads | 1 | 1.000, both builds | `make test` (`throughput`) |
| results per cycle, one read each, zero-latency memory | 1 (large), 0.5 (small) | 0.987 (large), 0.500 (small) | `make test` (`throughput`) |
| read-beat shares, weights 1, 4 and 16, all tenants backlogged | within 5% | within 0.1%, scheduler alone | `make test` (probe scheduler unit testbench) |
| lookups per cycle, 16 tenants backlogged, memory 200 to 400 cycles | 90% of the memory bound | 0.455 at a bound of 0.455 (large), 0.262 at 0.262 (small) | `make test` (`perf_throughput`) |
| read-beat share over weight share, 100,000 cycles, equal, unequal and fault-loaded | 0.95 to 1.05 | 0.998 to 1.000 (large), 1.000 (small) | `make test` (`perf_fairness`) |
| lookup of a tenant under its share, cycles past its memory latency | at most 24 | worst 174, median 34 (large), worst 203, median 54 (small) | `make test` (`perf_latency`) |
| line and branch coverage, top-level tests | 90% | 98% of lines, 95% of branches, both builds merged | `make coverage` |
| timing at 3,125 ps, slow corner, layout estimate | met | met with 6 ps (large) and 50 ps (small) to spare | `make synth` |
| timing at 3,125 ps, slow corner, timing report | met | worst slack -1,476 ps (large) and -686 ps (small) | `make synth` |
| cells, registers, area (large) | | 446,876 cells, 73,686 registers, 424,600 um2, 512 RAM and 52 register-file macros | `make synth` |
| cells, registers, area (small) | | 177,826 cells, 31,001 registers, 73,987 um2, 64 RAM and 24 register-file macros | `make synth` |
| mutants killed or proved equivalent | 30, at most two waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |

## Known issues

- The update engine is not built, so table updates, filter writes through
  the command stream and epoch switches are missing, and the write channels
  stay idle.
- The per-tenant statistics counters are not built. Their address space is
  reserved and returns PSLVERR.
- The latency target is missed: a lookup of a tenant under its share
  finishes up to 174 cycles (large) and 203 cycles (small) after the memory
  latency of its last needed read, against 24, with medians of 34 and 54.
  Most of the time is spent by the read waiting for the R channel, which the
  block's own reads keep fully loaded, for up to 154 (large) and 174 (small)
  cycles. Request to AR takes up to 18 (large) and 26 (small) cycles against
  12 plus 4 for arbitration. `perf_latency` is listed in
  `dv/tb/known_failures.txt`.
- The update target is not measured, since the update engine is not built.
- The fixed latencies are exactly at their limits (12 and 8 cycles), so no
  cycle is left for a later change.
- The priority select unit testbench's `prio_select_backpressure` run fails
  (listed in `dv/unit/known_failures.txt`): with a candidate every cycle and
  `round_ready` held low for about 20 cycles, the round queue overflows. The
  scheduler holds `round_ready` high after reset, so the top level cannot
  reach this.
- Timing is not shown to be met. The synthesis tool's layout estimate meets
  3,125 ps with 6 ps to spare in the large build, on admission's one-cycle
  loop from the shared-pool count through eligibility and the round-robin
  pick to the in-flight counters, but its timing report on the same netlist
  misses by 1,476 ps (large) and 686 ps (small). The worst
  paths run from the admitted context number through a 512-way decode into
  completion's per-context decided flags, and from the admission records
  into its in-flight counters, through nets of high fan-out driven by small
  cells. Place and route (`make pnr`) and equivalence checking of the
  netlists have not been run.
- Formal proofs (SymbiYosys) are not written, and coverage is measured but
  not part of continuous integration yet. Line coverage misses mostly the
  update-engine paths of the units, which nothing drives yet.
- The hash unit's per-slot selection by length takes about 120,000 cells in
  the large build.
