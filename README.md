# Swellendam-LPM

This repository holds two blocks: the Swellendam-LPM engine and its first
companion block, the Swellendam flow table (see Flow table below).

Swellendam-LPM is a multi-tenant IPv4 and IPv6 longest-prefix-match
coprocessor in SystemVerilog. Every lookup tests one on-chip Bloom filter per
active prefix length in the same cycle, reads 64-byte hash buckets over AXI4
only for the lengths that the filters flag, longest first, and returns the
next hop of the longest match. Up to 512 lookups are in flight, 16 tenants
are isolated by context quotas, deficit round robin on memory read beats,
per-tenant result credits and hardware checks that keep their filter regions
and memory windows apart, and table updates are made while lookups run.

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

| | large | small | reduced |
|---|---|---|---|
| tenants | 16 | 4 | 2 |
| filter banks, words per bank | 32, 4,096 x 64 | 16, 1,024 x 64 | 8, 256 x 64 |
| lookup contexts, outstanding reads, update contexts | 512, 512, 32 | 256, 256, 16 | 128, 128, 16 |
| AXI data width | 512 (one beat a bucket) | 256 (two beats a bucket) | 256 (two beats a bucket) |

The top module `swl_lpm` takes the parameter `Build` (`BuildLarge`,
`BuildSmall` or `BuildReduced`). The large and small builds are the
products. The reduced build is the same RTL at sizes that the router takes
whole, for the layout and the netlist checks. It keeps every unit and both
kinds of memory macro (8 RAM and 11 register-file macros), but it
synthesizes to about 204,000 cells rather than the 40,000 or so aimed at,
because much of the block does not scale with the build: the 137 x 64 hash
matrix alone is 8,768 flops, and keys are 128 bits wide everywhere.

`doc/interface.rst` specifies the ports and registers, `doc/design.rst` the
microarchitecture, `doc/design_review.rst` the review cases and
`doc/test_plan.rst` the tests.

## What works

- The whole lookup path from request stream to result stream: per-tenant
  ingress queues, guaranteed and shared context quotas, tenant-salted H3
  hashing of every active length in one pass, Bloom banks, probe rounds by
  the tenant's budget, longest-first issue with deficit round robin on read
  beats at 15/16 of the R channel's rate and a reserve for tenants back
  from idle, overflow hops charged to their tenant, out-of-order and
  interleaved read returns, decisions that wait for every longer candidate,
  per-tenant in-order results with credits.
- The update engine: ADD (with next-hop replacement, overflow search and
  spare overflow buckets), DELETE, FILTER_WRITE and EPOCH_SWITCH, up to 32
  commands in flight, per-bucket serialization, ordered publishing through
  write strobes, the DELETE fence against lookups in flight, with every
  DELETE of a tenant that has its turn sharing one flip and its drain, a
  DELETE waiting for an earlier DELETE of a covering route, filter words and
  spare writes in command order per tenant, responses in command order,
  every error status. Lookups are never paused.
- Tenant isolation in hardware: a tenant is enabled, and a bank made active
  by an epoch switch, only if its filter regions and memory window overlap
  nothing another tenant uses, and the update engine refuses filter words
  in another tenant's regions and ADD or DELETE of a disabled tenant.
  `CHECK_STATUS` tells software which check refused.
- The update ordering, one tenant and two tenants against each other, with
  shared DELETE flips, was checked in Murphi (`make model`).
- The APB register file with both configuration banks per tenant, the H3
  matrix, configuration and isolation checks, epoch switches with drain
  tracking, 48-bit per-tenant statistics, error causes and the interrupt.
  `sw/swl_lpm_regs.h` gives the register map to software.
- All three builds lint and elaborate. The large and small builds pass every
  top-level test and unit testbench apart from the runs listed under known
  issues, and the reduced build passes the three top-level tests that CI
  runs on it.
- The reduced build is laid out at both ASAP7 corners with every net
  routed, no DRC violation and positive slack, its synthesized and routed
  netlists are proved equal to the RTL, and its synthesized netlist passes
  a top-level test and leaves reset with every control output known.

## Use

The test command, run by continuous integration:

```
make ci          # both blocks side by side: lint, elab, test, coverage gate, formal and mutants
```

`make ci` runs `make lpm-ci` (the targets below) and `make flow-ci` (the
flow table's, under Flow table) at the same time, and prints each block's
output when it ends.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three builds |
| `make elab` | the synthesis tool's read-in of the three builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | model self-test, unit testbenches (priority select, probe scheduler, update engine, statistics), top-level tests of the large and small builds, and `random`, `latency` and `registers` of the reduced build |
| `make test-one TEST=random BUILD=small` | one top-level test |
| `make coverage-gate` | line, branch and cover-point coverage of the last `make test`, against 90% |
| `make formal` | SymbiYosys proofs of the common blocks, the DRR, the read tracker and the update engine's response order, and their properties in both simulators |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make coverage` | the top-level tests again, with annotated coverage |
| `make test-sim` | the top-level tests in the second simulator |
| `make synth` | synthesis and timing of the three builds at the ASAP7 slow corner, then `make flow-synth` |
| `make pnr` | layout of the reduced build under OpenROAD-flow-scripts at the slow and fast corners (outside CI) |
| `make equivalence` | the reduced build's synthesized and routed netlists against the RTL (outside CI) |
| `make gls` | the reduced build's synthesized netlist in the second simulator: `random`, and a start from unknown state (outside CI) |
| `make model` | the Murphi models of the update ordering and of the flow table's commit protocol (outside CI) |

Which tool runs each step, and every tool-specific command, is in `tools/`
(see `tools/README.rst`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file: `common/` shared by both blocks, `units/` and `top/` of the LPM engine, `flow/` of the flow table, and the file lists `swl_lpm.f` and `swl_flow.f` |
| `dv/model/` | C++ reference model: a trie per tenant and family, a transaction model of filters and buckets, the registers and the update commands |
| `dv/tb/` | C++ top-level testbench with the AXI memory model |
| `dv/unit/` | unit testbenches |
| `dv/gls/` | memory macro models and the start from unknown state for the netlist |
| `dv/formal/` | proofs, their property modules and the coverage gate |
| `dv/murphi/` | Murphi models of the update ordering |
| `dv/mutants/` | mutation table and scripts |
| `dv/flow/` | the flow table's reference model, top-level harness, unit testbenches, proofs, coverage exclusions and mutation table |
| `doc/` | interface specification, design document, design review and test plan of each block |
| `syn/` | timing constraints, layout configuration and its report script |
| `sw/` | C register headers |
| `tools/` | tool commands and their versions |

## Measured results

The figures below were measured on the released tree, except where a row says otherwise. The targets are the
requirements' figures, with 16 tenants backlogged (4 in the small build) and
a memory latency drawn uniformly from 200 to 400 cycles.

| figure | requirement | measured | make target |
|---|---|---|---|
| request handshake to ARVALID, empty pipeline, budget of at least the candidates | at most 12 cycles | 12, both builds | `make test` (`latency`) |
| last R beat to result TVALID | at most 8 cycles | 8, both builds | `make test` (`latency`) |
| lookups admitted per cycle, no reads | 1 | 1.000, both builds | `make test` (`throughput`) |
| lookups per cycle against the memory bound | at least 90% of the bound | 0.427 at a bound of 0.455, 94% (large); 0.244 at 0.260, 94% (small) | `make test` (`perf_throughput`) |
| read-beat share over weight share, 100,000 cycles, equal, unequal and fault-loaded | 0.95 to 1.05 | 1.000 in every case, both builds | `make test` (`perf_fairness`) |
| block's own time of a lookup of a tenant under its share, worst over 100,000 cycles | at most 24 cycles | 26 (large) and 28 (small), only for lookups of eight reads; at most 21 with up to five reads, 20 with one | `make test` (`perf_latency`) |
| lookup rate fall against the memory bound, one update per 64 lookups | at most the update share (5.88% large, 20% small) | 1.51% (large), 1.08% (small); on four further seeds 1.08% to 1.50% and 0.97% to 2.64%, run on the tree before the isolation checks were merged | `make test` (`perf_update`), seeds by `make test-one TEST=perf_update ARGS=+seed=N` |
| commands answered against commands offered in the same run | all, within `U` | 2,084 of 2,098 (large); 874 of 924 (small) | `make test` (`perf_update`) |
| line, branch and cover-point coverage, top-level tests, all builds merged | 90% | 99.7% of lines, 98.0% of branches, 6 of 6 cover points | `make coverage-gate` |
| formal proofs | pass | 10 proofs pass, 9 of them unbounded and the update engine's response order bounded at 10 cycles, 2 cover runs reach their targets, and the properties pass in both simulators | `make formal` |
| mutants killed or proved equivalent | 30, at most two waived | 69 live of 77 drawn: 62 killed, 2 proved equivalent, 2 waived, 3 listed survivors | `make mutants` |
| CI in a fresh clone with an empty HOME | about 30 minutes | 33 min 36 s on 8 cores, of which the mutant table took 13.5 min | `.ci/run` (`make ci`) |

The latency figure is the block's own time as the interface specification
defines it under "Performance targets": request to the AR of the last
needed read, plus that read's last R beat to TVALID, plus any cycle with
RVALID high and RREADY low. In the same run the memory's own response time
of the last needed read was 313 cycles on average, 404 at the 99th
percentile and 409 at worst (large; 320, 442 and 472 small), and the
lookups finished up to 57 (large) and 96 (small) cycles past the latency
the memory drew. The backlogged tenants reached 0.493 lookups per cycle
against a bound of 0.529 (large) and 0.188 against 0.202 (small), and the
ARs asked for at most 243 and 250 beats in any 256 cycles.

### Timing, layout and sign-off

The reduced build is laid out. Its timing figure is the router's worst
slack at both corners. The large and small builds are not laid out, and
their figure is the synthesis tool's own estimate of the layout, with the
unbuffered path-report slack beside it for reference only.

| figure | requirement | measured | make target |
|---|---|---|---|
| reduced build, routed: worst setup and hold slack, slow corner (WC) | no negative slack at 3,125 ps | +852.6 ps setup, +38.8 ps hold | `make pnr` |
| reduced build, routed: worst setup and hold slack, fast corner (BC) | no negative slack | +1,153.3 ps setup, +6.8 ps hold | `make pnr` |
| reduced build, routing | every net routed, no DRC violation | 330,883 nets routed, 0 violations; 334,491 cells, 49,957 um2 of cells (8,708 um2 of macros) in a 79,472 um2 core, 62.9% | `make pnr` |
| reduced build, synthesis estimate of the same netlist | | met with 256 ps to spare, so the estimate was 597 ps pessimistic against the routed slow-corner slack (322 ps on an earlier netlist); unbuffered path report +645 ps | `make synth` |
| large build, synthesis estimate | met at 3,125 ps | met with 189 ps to spare; unbuffered path report +9.8 ps; 652,515 cells, 109,305 registers, 464,570 um2 | `make synth` |
| small build, synthesis estimate | met at 3,125 ps | met with 12 ps to spare; unbuffered path report +480.8 ps; 273,372 cells, 50,930 registers, 91,971 um2 | `make synth` |
| reduced build, synthesized netlist against the RTL | equivalent | equivalent, whole design, macros at their pins, 188 s | `make equivalence` |
| reduced build, routed netlist against the RTL | equivalent | equivalent, whole design, 160 s | `make equivalence` |
| reduced build, synthesized netlist, top-level test `random` on its fixed seed | pass | pass, 63,805 checks | `make gls` |
| reduced build, synthesized netlist started from unknown state | every control output known after reset | 12 control outputs known for 32 cycles after reset | `make gls` |

The equivalence checker runs with its rule on clock and reset glitches
turned off, because it cannot pair the last stage of the reset
synchronizer with the RTL and otherwise gives no answer. A script traces
every clear and preset pin of the netlists back to `rst_ni`, the
synchronizer or a tie cell through buffers and inverters only, and finds
none through logic. `tools/README.rst` gives the details.

## Known issues

This is release 1.0, and the ID register reads 1.0. No data corruption or
hang is known. These targets are missed or checks are incomplete:

- The latency target is missed for lookups of eight reads: 26 (large) and
  28 (small) cycles of the block's own time against 24. The AR channel
  carries one address a cycle, so the eighth read leaves at least seven
  cycles after the first, and the fixed path of 12 cycles to AR and 8 from
  the last beat leaves no room when that read returns last. Meeting it
  needs three cycles off the fixed path, which was not attempted.
  `perf_latency` is listed in `dv/tb/known_failures.txt`.
- The update engine does not keep pace with one command per 64 lookups in
  the small build: 874 of 924 commands are answered in the window. DELETEs
  of one tenant run one after another, each waiting for the tenant's
  earlier commands and a fence of about one lookup time, and responses
  leave in command order, so the retirement queue fills. The lookup-rate
  target itself is met. `perf_update:small` is listed.
- The reduced layout build synthesizes to about 204,000 cells, not the
  40,000 or so aimed at, because the hash matrix and the 128-bit keys do
  not scale with the build.
- The large and small builds are not laid out. Their timing rests on the
  synthesis estimate, which was pessimistic against the reduced layout, but
  the small build meets it with only 12 ps to spare.
- The fast-corner hold slack of the layout is 6.8 ps, met by the router's
  hold repair with a 20 ps margin.
- A filter word is refused when it lies in a region of either bank of
  another tenant. A tenant whose shadow bank is pointed at another tenant's
  region can therefore stop that tenant's filter writes there. They fail
  with `UpdErrFilterRegion` and no result is wrong, but the other tenant's
  updates do not land until the regions are moved apart.
- Writes to a switching tenant's own banks or `TENANT_CTRL` restart its
  epoch switch's checks, so software must not repeat them while that
  switch is pending.
- Three mutants survive and are listed in `dv/mutants/known.tsv`. m47 moves
  completion's round-robin pointer on early picks as well, which no test
  catches because no test measures the bound of 2T - 1 choices for an
  unmarked tenant. m50 and m65 look equivalent, but have no proof.
- The Murphi models leave out the epoch switch, read errors and more than
  two tenants, and the two-tenant pipeline model runs three-command
  scripts only (see the interface specification, "Model checking").
- Only the reduced build's netlists are proved equivalent and simulated,
  and only the synthesized one is simulated, not the routed one.
- No counter reaches bit 32 in the top-level tests. The statistics unit
  testbench forces the counters near the carry to check it.
