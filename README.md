# Swellendam-LPM

Swellendam-LPM is a multi-tenant IPv4 and IPv6 longest-prefix-match
coprocessor in SystemVerilog. Every lookup tests one on-chip Bloom filter per
active prefix length in the same cycle, reads 64-byte hash buckets over AXI4
only for the lengths that the filters flag, longest first, and returns the
next hop of the longest match. Up to 512 lookups are in flight, 16 tenants
are isolated by context quotas, deficit round robin on memory read beats and
per-tenant result credits, and table updates are made while lookups run.

```
 lookup ──► admission ──► hash ──► Bloom ──► priority select ──► probe scheduler ──► AR
                ▲                    ▲         │   ▲                    ▲   ▲
       releases └────────────────────┼─────────┤   │ outcomes           │   │ overflow hops
                                     │         │   │                    │   │
 result ◄── completion ◄── decisions ┼─────────┘  read tracker ◄────────┼───┴────────── R
                                     │ filter      │ bucket data         │ bucket reads
 update ──► update engine ───────────┴─────────────┴─────────────────────┘ ───► AW, W ◄── B
   ◄── responses            │ epoch switches
 APB ──► register file: configuration banks, H3 matrix, quotas, statistics, errors, interrupt
```

## Builds

| | large | small |
|---|---|---|
| tenants | 16 | 4 |
| filter banks, words per bank | 32, 4,096 x 64 | 16, 1,024 x 64 |
| lookup contexts, outstanding reads, update contexts | 512, 512, 32 | 256, 256, 16 |
| AXI data width | 512 (one beat a bucket) | 256 (two beats a bucket) |

The top module `swl_lpm` takes the parameter `Build` (`BuildLarge` or
`BuildSmall`). `doc/interface.rst` specifies the ports and registers,
`doc/design.rst` the microarchitecture, `doc/design_review.rst` the review
cases and `doc/test_plan.rst` the tests.

## What works

- The whole lookup path from request stream to result stream: per-tenant
  ingress queues, guaranteed and shared context quotas, tenant-salted H3
  hashing of every active length in one pass, Bloom banks, probe rounds by
  the tenant's budget, longest-first issue with deficit round robin on read
  beats paced to the R channel, overflow hops charged to their tenant,
  out-of-order and interleaved read returns, decisions that wait for every
  longer candidate, per-tenant in-order results with credits.
- The update engine: ADD (with next-hop replacement, overflow search and
  spare overflow buckets), DELETE, FILTER_WRITE and EPOCH_SWITCH, up to 32
  commands in flight, per-bucket serialization, ordered publishing through
  write strobes, the DELETE fence against lookups in flight, filter words in
  command order per tenant, responses in command order, every error status.
  Lookups are never paused. The ordering rules were checked in Murphi before
  the engine was built (`make model`).
- The APB register file with both configuration banks per tenant, the H3
  matrix, configuration checks, epoch switches with drain tracking, 48-bit
  per-tenant statistics, error causes and the interrupt. `sw/swl_lpm_regs.h`
  gives the register map to software.
- Both builds lint, elaborate, synthesize and pass every top-level test and
  unit testbench apart from the runs listed under known issues.

## Use

The test command, run by continuous integration:

```
make ci          # lint, elab, test, coverage gate, formal and mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis tool's read-in: no latch, combinational loop, undriven or multiply driven net |
| `make test` | model self-test, unit testbenches (priority select, probe scheduler, update engine, statistics), top-level tests of both builds |
| `make test-one TEST=random BUILD=small` | one top-level test |
| `make coverage-gate` | line, branch and cover-point coverage of the last `make test`, against 90% |
| `make formal` | SymbiYosys proofs of the common blocks, the DRR, the read tracker and the update engine's response order, and their properties in both simulators |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make coverage` | the top-level tests again, with annotated coverage |
| `make test-sim` | the top-level tests in the second simulator |
| `make synth` | synthesis and timing of both builds at the ASAP7 slow corner |
| `make model` | the Murphi models of the update ordering (outside CI) |

Which tool runs each step, and every tool-specific command, is in `tools/`
(see `tools/README.rst`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `swl_lpm.f` |
| `dv/model/` | C++ reference model: a trie per tenant and family, a transaction model of filters and buckets, and the update commands |
| `dv/tb/` | C++ top-level testbench with the AXI memory model |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | proofs, their property modules and the coverage gate |
| `dv/murphi/` | Murphi models of the update ordering |
| `dv/mutants/` | mutation table and scripts |
| `doc/` | interface specification, design document, design review, test plan |
| `syn/` | timing constraints and macro port views |
| `sw/` | C register header |
| `tools/` | tool commands and their versions |

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| request handshake to ARVALID, empty pipeline, budget of at least the candidates | at most 12 cycles | 12, both builds | `make test` (`latency`) |
| last R beat to result TVALID | at most 8 cycles | 8, both builds | `make test` (`latency`) |
| lookups admitted and results sent per cycle, no reads | 1 | 1.000, both builds | `make test` (`throughput`) |
| lookups per cycle, 16 tenants backlogged, memory 200 to 400 cycles | 90% of the memory bound | 0.455 at a bound of 0.455 (large), 0.262 at 0.262 (small) | `make test` (`perf_throughput`) |
| read-beat share over weight share, 100,000 cycles, equal, unequal and fault-loaded | 0.95 to 1.05 | 0.998 to 1.000 (large), 1.000 (small) | `make test` (`perf_fairness`) |
| lookup of a tenant under its share, cycles past the memory latency the model drew | at most 24 | worst 174, median 34 (large); worst 203, median 54 (small) | `make test` (`perf_latency`) |
| lookup rate fall at one update per 64 lookups | at most the update share | 8.7% against 5.9% (large); within 20% (small) | `make test` (`perf_update`) |
| line, branch and cover-point coverage, top-level tests, both builds merged | 90% | 99.8% of lines, 98.5% of branches, 4 of 4 cover points | `make coverage-gate` |
| formal proofs | pass | 10 proofs pass, 9 of them unbounded and the update engine's response order bounded at 10 cycles, and 2 cover runs reach their targets | `make formal` |
| mutants killed or proved equivalent | 30, at most two waived | 36 live of 45 drawn: 33 killed, 1 proved equivalent, 2 waived | `make mutants` |
| timing at 3,125 ps, slow corner, timing report | met | worst slack -1,052 ps (large), -406 ps (small) | `make synth` |
| cells, registers, area (large) | | 616,171 cells, 108,876 registers, 449,201 um2, with 512 RAM and 60 register-file macros | `make synth` |
| cells, registers, area (small) | | 251,136 cells, 50,660 registers, 85,630 um2, with 64 RAM and 28 register-file macros | `make synth` |

## Known issues

- The latency target is missed in both builds. A sparse tenant's read waits
  in the memory's R channel behind the block's own reads, which keep the R
  channel fully loaded at the throughput target, for up to 154 (large) and
  174 (small) cycles. Meeting 24 cycles would need the R channel well below
  full load, which the 90% throughput target does not leave. Pacing the
  grants to 15/16 of the beat rate was tried and still missed by far.
  `perf_latency` is listed in `dv/tb/known_failures.txt`.
- The update target is missed in the large build: at one update per 64
  lookups the lookup rate falls by 8.7% against an update share of 5.9%, on
  the fixed seed (other seeds measured 1.4% to 5.2%). The cause of the fall
  beyond the update reads and filter-write bubbles is not found.
  `perf_update:large` is listed.
- Timing is not met. The synthesis timing report at the slow corner gives a
  worst slack of -1,052 ps in the large build, from the read tracker's
  outcome register into priority select's fresh flags (a context number that
  addresses the candidate RAM macros and the flag read), and -406 ps in the
  small build, from the scheduler's deficits through the read tracker's free
  list queue. Other failing groups are the scheduler's DRR pointer fan-out
  into its lists, the update engine's filter register, and the register
  file's bank registers from its address decode. Three rounds of RTL changes
  so far brought the figures from -1,476 and -686 ps.
- The per-tenant relaxations of the update ordering (filter words, DELETE
  turns and spare writes ordered per tenant) rest on tenant isolation and
  are not model-checked; the Murphi models check the rules with one tenant.
  They assume that software keeps the filter regions and memory windows of
  different tenants apart, which the configuration checks do not test.
- Place and route (`make pnr`) and equivalence checking of the netlists have
  not been run, and a netlist simulation has not been made.
- No counter reaches bit 32 in the top-level tests; the statistics unit
  testbench forces the counters near the carry to check it.
