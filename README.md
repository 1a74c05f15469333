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
synthesizes to about 230,000 cells rather than the 40,000 or so aimed at,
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

The figures below were measured on the landed tree, except where a row says
otherwise. The targets are the requirements' figures, with 16 tenants
backlogged (4 in the small build) and a memory latency drawn uniformly from
200 to 400 cycles.

| figure | requirement | measured | make target |
|---|---|---|---|
| request handshake to ARVALID, empty pipeline, budget of at least the candidates | at most 17 cycles together with the next row | 10, both builds | `make test` (`latency`) |
| last R beat to result TVALID | | 7, both builds | `make test` (`latency`) |
| lookups admitted per cycle, no reads | 1 | 1.000, both builds | `make test` (`throughput`) |
| lookups per cycle against the memory bound | at least 90% of the bound | 0.428 at a bound of 0.456, 94% (large); 0.244 at 0.260, 94% (small) | `make test` (`perf_throughput`) |
| read-beat share over weight share, 100,000 cycles, equal, unequal and fault-loaded | 0.95 to 1.05 | 1.000 in every case, both builds | `make test` (`perf_fairness`) |
| block's own time of a lookup of a tenant under its share, worst over 100,000 cycles | at most 24 cycles | 24, both builds, for lookups of eight reads; at most 18 with one or two reads. On seeds 1 to 4: 24, 22, 23 and 24 (large), 24, 24, 24 and 22 (small), run on the lookup path's tree before the update engine's change was merged | `make test` (`perf_latency`), seeds by `make test-one TEST=perf_latency ARGS=+seed=N` |
| lookup rate fall against the memory bound, one update per 64 lookups | at most the update share (5.88% large, 20% small) | 1.60% (large), 1.11% (small); on four further seeds 1.20% to 1.57% and 0.81% to 1.70%, run on the update engine's tree before the lookup path's change was merged | `make test` (`perf_update`), seeds by `make test-one TEST=perf_update ARGS=+seed=N` |
| commands answered against commands offered in the same run | all, within `U` | 2,102 of 2,102 (large); 935 of 936 (small); every further seed within `U` | `make test` (`perf_update`) |
| the same at one update per 32 lookups | none | 3,908 of 4,566 answered, fall 2.33% (large); 1,229 of 1,758, fall 1.45% (small), on the update engine's tree | `make test-one TEST=perf_update_double` |
| line, branch and cover-point coverage, top-level tests, all builds merged | 90% | 99.6% of lines, 98.0% of branches, 6 of 6 cover points | `make coverage-gate` |
| formal proofs | pass | 10 proofs pass, 9 of them unbounded and the update engine's response order bounded at 10 cycles, 2 cover runs reach their targets, and the properties pass in both simulators | `make formal` |
| mutants killed or proved equivalent | 30, at most two waived | 77 drawn, 66 count (11 lines gone): 61 killed, 3 proved equivalent (m03, m50, m65), 2 waived, no survivor | `make mutants` |
| CI in a fresh clone with an empty HOME, both blocks side by side | about 30 minutes each | 51 min (3,056 s) on 8 cores for the landed tree, passing: the flow table's suite ends after 19 min and the LPM engine's after 51, of which its mutant table takes about 20. A first run, under load from layout and equivalence runs, took 60 min and failed three LPM steps on slips fixed before the second (a RAM wrapper mapping the proofs could not read, two moved coverage exclusions, one moved mutant row) | `.ci/run` (`make ci`) |

The latency figure is the block's own time as the interface specification
defines it under "Performance targets": request to the AR of the last
needed read, plus that read's last R beat to TVALID, plus any cycle with
RVALID high and RREADY low. A lookup of ``n`` reads sends its last AR at
least ``n - 1`` cycles after its first, so the fixed path of 10 and 7
cycles leaves a lookup of eight reads exactly at the target. In the same
run the memory's own response time of the last needed read was 310 cycles
on average, 403 at the 99th percentile and 405 at worst (large; 323, 429
and 449 small), the backlogged tenants reached 0.494 lookups per cycle
against a bound of 0.530 (large) and 0.189 against 0.202 (small), and the
ARs asked for at most 247 and 250 beats in any 256 cycles, within the limit
of 256 plus one burst.

### Timing, layout and sign-off

The reduced build is laid out. Its timing figure is the router's worst
slack at both corners. The large and small builds are not laid out, and
their figure is the synthesis tool's own estimate of the layout, with the
unbuffered path-report slack beside it for reference only.

| figure | requirement | measured | make target |
|---|---|---|---|
| reduced build, routed: worst setup and hold slack, slow corner (WC) | no negative slack at 3,125 ps | +522.4 ps setup, +42.4 ps hold | `make pnr` |
| reduced build, routed: worst setup and hold slack, fast corner (BC) | no negative slack | +970.2 ps setup, +6.8 ps hold | `make pnr` |
| reduced build, routing | every net routed, no DRC violation | 353,653 nets routed, 0 violations; 358,338 cells, 53,287 um2 of cells (8,708 um2 of macros) in an 86,200 um2 core, 61.8% | `make pnr` |
| reduced build, synthesis estimate of the same netlist | | met with 619 ps to spare; unbuffered path report +592.5 ps; 230,019 cells | `make synth` |
| large build, synthesis estimate | met at 3,125 ps | met with 12 ps to spare; unbuffered path report -183.9 ps; 700,077 cells, 124,216 registers, 473,629 um2 | `make synth` |
| small build, synthesis estimate | met at 3,125 ps | met with 292 ps to spare; unbuffered path report +247.2 ps; 295,132 cells, 56,941 registers, 95,553 um2 | `make synth` |
| reduced build, synthesized netlist against the RTL | equivalent | equivalent, whole design, macros at their pins, 562 s | `make equivalence` |
| reduced build, routed netlist against the RTL | equivalent | equivalent, whole design, 403 s | `make equivalence` |
| reduced build, synthesized netlist, top-level test `random` on its fixed seed | pass | pass, 63,738 checks | `make gls` |
| reduced build, synthesized netlist started from unknown state | every control output known after reset | 12 control outputs known for 32 cycles after reset | `make gls` |

The equivalence checker runs with its rule on clock and reset glitches
turned off, because it cannot pair the last stage of the reset
synchronizer with the RTL and otherwise gives no answer. A script traces
every clear and preset pin of the netlists back to `rst_ni`, the
synchronizer or a tie cell through buffers and inverters only, and finds
none through logic. `tools/README.rst` gives the details.

The top-level list also ran in the second simulator (`make test-sim`) on
the release 1.0 tree: 101 of 106 runs passed, the three known failures of
that tree failed as in the first simulator, and `perf_fairness` and
`perf_update` of the large build passed once run alone, past the runner's
former limit of 900 s (the second simulator runs the large build about six
times slower, and `make test-sim` now allows an hour a test). The register,
isolation and epoch tests and `completion_bound` pass in both simulators
on the landed register file.

## Known issues

The LPM engine is release 1.0, and its ID register reads 1.0. No data
corruption or hang is known in either block. These targets are missed or
checks are incomplete for the LPM engine:

- A lookup of more than eight reads exceeds the latency target, because the
  AR channel takes one address a cycle: its block time is the fixed path of
  17 cycles plus one for each read after the first, so 48 cycles for 32
  reads in the large build and 36 for 16 reads in the small one (`make
  test`, `latency`). The target holds for lookups of up to eight reads.
- The update engine keeps pace with one update per 64 lookups when the
  updates are spread over the tenants, but not when one tenant's routes are
  replaced, ADD and DELETE in turn. A DELETE behind an ADD of its tenant
  waits for that ADD's filter step, which follows the writes of the DELETE
  ahead of it, so that tenant's DELETEs are served one at a time:
  `perf_update_replace_one_tenant` answers 290 of 2,268 commands (large)
  and 220 of 891 (small), and `perf_update_replace_spread` 824 of 1,008 in
  the small build. At twice the target's rate neither build keeps pace.
  Both tests are listed in `dv/tb/known_failures.txt`.
- An ADD whose spare is an overflow bucket that an earlier DELETE failed to
  unlink (its write answered SLVERR) is not refused. The engine links the
  spare under a second primary and answers OK, where the interface
  specification asks for `UpdErrSpare`. This needs a failed write response
  from the memory, and `update_spare_after_failed_delete` is listed.
- Two DELETEs of one tenant now overlap, and a DELETE waits for an earlier
  one only when that one's route covers its own. The Murphi pipeline models
  leave out that wait, and the models leave out the epoch switch, read
  errors and more than two tenants (see the interface specification,
  "Model checking").
- The reduced layout build synthesizes to about 230,000 cells, not the
  40,000 or so aimed at, because the hash matrix and the 128-bit keys do
  not scale with the build.
- The large and small builds are not laid out. Their timing rests on the
  synthesis estimate, which the large build meets with 12 ps to spare and
  whose unbuffered path report is 184 ps short on a register decode path.
- The fast-corner hold slack of the layout is 6.8 ps, met by the router's
  hold repair with a 12 ps margin. With a 20 ps margin the repair ran out of
  buffers and left -0.3 ps.
- A filter word is refused when it lies in a region of either bank of
  another tenant. A tenant whose shadow bank is pointed at another tenant's
  region can therefore stop that tenant's filter writes there. They fail
  with `UpdErrFilterRegion` and no result is wrong, but the other tenant's
  updates do not land until the regions are moved apart.
- Writes to a switching tenant's own banks or `TENANT_CTRL` restart its
  epoch switch's checks, so software must not repeat them while that
  switch is pending.
- The registered overlap compare of the isolation checks adds about 6,400
  flops to the large build, mostly in the 32 bank instances.
- Only the reduced build's netlists are proved equivalent and simulated,
  and only the synthesized one is simulated, not the routed one.
- Continuous integration takes about an hour, twice the half-hour aim,
  because the LPM engine's suite now shares the machine with the flow
  table's, and its unit testbench builds and mutant table run longest.
- No counter reaches bit 32 in the top-level tests. The statistics unit
  testbench forces the counters near the carry to check it.
## Flow table

The flow table (`swl_flow`) is the first companion block. It looks up an
exact 320-bit key in one tenant's table and returns the 48-bit action stored
with it. The table is a four-way cuckoo hash in on-chip RAM, read at all four
candidates in one cycle, one lookup a cycle. Commands insert, update and
delete entries. When the four candidates of a new key are taken, the block
searches breadth first for a chain of up to five moves and makes them from
the free end, so no entry is ever missing. An aging sweeper removes entries
that were not hit for a tenant's age limit and reports each removal on an
event stream.

```
 lookup ──► admission ──► hash ──► table (4 way RAMs) ──► completion ──► result
              ▲    ▲                  │      │      ▲
   releases ──┘    │ passes, writes   │      │ hit marks, age operations
                   │                  ▼      ▼
 command ──► command engine ◄── pass results   age unit (age RAMs, sweeper)
   ◄── responses   ▲                              │          │
                   └──────── removals ────────────┘          └──► events
 APB ──► register file: tenants, quotas, weights, matrices, statistics, errors, interrupt
```

| | large | small |
|---|---|---|
| tenants | 16 | 4 |
| ways, slots per way | 4, 4,096 | 4, 1,024 |
| result buffer entries | 256 | 64 |

The top module `swl_flow` takes the parameter `Build` (`FlowLarge` or
`FlowSmall`). `doc/flow_interface.rst` specifies the ports and registers,
`doc/flow_design.rst` the microarchitecture and `doc/flow_test_plan.rst`
the tests. `sw/swl_flow_regs.h` gives the register map to software. The
block reuses the LPM engine's RAM wrappers, FIFOs, skid buffers, arbiters,
free list and reset synchronizer.

### What works

- Lookups: per-tenant ingress queues of four with the ingress space vector,
  guaranteed and shared result buffer quotas, a round-robin pick of one
  lookup a cycle, four tenant-salted H3 hashes in two stages, one read of
  all four ways per lookup with the lowest way on a double hit, DISABLED
  results without a table read, per-tenant result lists in one buffer with
  credits and round-robin output.
- Deficit round robin on pipeline slots between lookups and the command
  engine by their weights, either side taking every slot while the other is
  idle.
- Commands: INSERT, UPDATE and DELETE with every status (EXISTS, NOT_FOUND,
  FULL, QUOTA, DISABLED, BAD_OPCODE), a queue of eight with prefetched
  passes, a write log, in-order commit with replay, a breadth-first search
  of up to five moves in the order the specification states, moves written
  from the free end with their age entries copied, commit sequence numbers
  on every response and event, responses in command order, each handed over
  only once its writes are in the pipeline.
- Aging: age RAMs beside the way RAMs, hit marks through a merging buffer
  that asks admission for an empty slot when it fills, the sweeper with its
  interval, per-tenant age limits and sweep parity, removals checked
  against the writes since the sweeper's read, and the event stream, which
  holds removals while it is full.
- The APB register file: tenant enable, entry limit, age limit, quotas and
  weights, the four matrices with the refused write, 48-bit statistics and
  the search-depth histogram, error causes and the interrupt.
- The commit protocol was checked in Murphi before the command engine was
  written (`make model`), and each counterexample is a top-level test.
- Both builds lint, elaborate and pass every unit testbench and top-level
  test.

### Use

| target | what it runs |
|---|---|
| `make flow-ci` | the flow table's part of `make ci`: the targets below but synthesis, in this order |
| `make flow-lint` | Verilator `-Wall` and slang on both builds |
| `make flow-elab` | the synthesis tool's read-in of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make flow-test` | model self-test with the fill measurement, unit testbenches (admission, completion, hash, table, command engine, age unit, registers), top-level tests of both builds |
| `make flow-test-one TEST=random_traffic BUILD=small` | one top-level test |
| `make flow-coverage-gate` | line, branch and test-plan cover-point coverage of the last `make flow-tb-test`, against 90% |
| `make flow-formal` | SymbiYosys proofs of completion and admission, and their properties in both simulators |
| `make flow-mutants` | the deliberate one-line faults of `dv/flow/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make flow-synth` | synthesis and timing of both builds at the ASAP7 slow corner (also run by `make synth`) |

### Measured results

Measured on the landed tree. The lookup figures hold with every tenant
sending and holding credits.

| figure | requirement | measured | make target |
|---|---|---|---|
| lookups per cycle, no commands, 100,000 cycles | at least 1 - 1 / `SWEEP_INTERVAL`, 1 with sweeping off | 1.000 with sweeping off and 1.000 at an interval of 64 (target 0.984), both builds | `make flow-test` (`perf_lookup_rate`) |
| the same with one key hit every cycle, interval 4 | at least 0.75 | 0.9988 (large), 0.9952 (small) | `make flow-test` (`f1_hot_key_aging`) |
| request handshake to result TVALID, no queueing | at most 12 cycles | 10, both builds | `make flow-test` (`perf_latency`) |
| fill with random keys before the first FULL, one tenant | at least 95% | 96.78% (large), 96.53% (small) | `make flow-test` (`f2_fill_one_tenant`) |
| the same, all tenants | at least 95% | 96.06% (large), 96.44% (small) | `make flow-test` (`f2_fill_all_tenants`) |
| the same in the reference model, 20 seeds each, one tenant and all tenants | at least 95% | at least 96.12%, mean 96.4% to 96.9% | model self-test (seeds 1 to 4 in `make flow-test`) |
| INSERTs of new random keys with no lookups, 0% to 80% full | one per 16 cycles on average | one per 2.72 cycles (large), 2.78 (small) | `make flow-test` (`perf_insert_rate`) |
| lookup rate with commands backlogged | falls by at most the update share, 1/16 at the reset weights | falls by 0.0625, exactly the share, both builds | `make flow-test` (`perf_lookup_share`) |
| aging | the bounds of the specification, every removal reported once | within the bounds for every entry, each removal once, with entries hit every cycle, moved by other tenants' INSERTs and held by a full event stream | `make flow-test` (`aging_bounds`, `f1_hot_key_aging`, `f4_moved_idle_aging`, `aging_event_stall`) |
| line, branch and cover-point coverage, top-level tests of both builds | 90% | 100.00% of lines, 98.62% of branches, 23 of 23 test plan cover points | `make flow-coverage-gate` |
| formal proofs | pass | 5 proofs pass: completion's stream, credits and releases and admission's slot split and drain cycles unbounded, completion's order and progress bounded at 11 cycles, admission's quotas at 20 and its lookup order at 12; the properties pass in both simulators | `make flow-formal` |
| mutants killed or proved equivalent | 30, at most two waived | 30 drawn, half in control logic: 23 killed, 2 waived (m01, m30), 5 listed survivors (m02, m03, m05, m10, m13) | `make flow-mutants` |
| large build, synthesis estimate | met at 3,125 ps | met with 11 ps to spare; unbuffered path report -29.0 ps; 389,791 cells, 90,677 registers, 372,643 um2 | `make flow-synth` |
| small build, synthesis estimate | met at 3,125 ps | met with 30 ps to spare; unbuffered path report +14.2 ps; 250,353 cells, 59,042 registers, 126,223 um2 | `make flow-synth` |

Neither flow table build is laid out. A large build holds 384 RAM macros for
the way RAMs and 128 register-file macros for the age RAMs, and is far
beyond what the router takes whole here.

### Known issues

The flow table is version 0.1, and its ID register reads 0.1.

- Five mutants survive and are listed in `dv/flow/mutants/known.tsv`. m02
  makes the shared result pool one entry larger, and no test fills the pool
  to its edge with one tenant alone. m10 compares one ancestor entry too
  many in the search, and no test builds a chain in which a candidate equals
  that stale entry. m03, m05 and m13 change reset values that look
  overwritten before use, but have no proof.
- The timing of both builds rests on the synthesis estimate, met with 11 ps
  (large) and 30 ps (small) to spare. The large build's latest path runs
  through the search's node-group pointer into its state, and its unbuffered
  path report is 29 ps short. The builds are not laid out.
- Only completion and admission have proofs. The hit-mark buffer and the
  command engine's response order have none, completion's order proof is
  bounded at 11 cycles, which does not fill its result buffer, and the
  admission proofs hold the quota settings steady.
- The Murphi model of the commit protocol covers one tenant, two ways of two
  slots, searches of up to two moves and removals drawn at random, not aging
  itself.
- Branches that no test reaches: the clamps of a zero weight and a short
  sweep interval behind the register file's own clamps, the simulation-only
  unknown of a RAM read that meets a write, and a move that copies a slot
  whose hit mark still waits in the buffer.
- The lookup-rate fall with commands backlogged equals the update share
  exactly, so that target is met with no margin.
