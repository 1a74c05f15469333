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
synthesizes to about 245,000 cells rather than the 40,000 or so aimed at,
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
  beats at 15/16 of the R channel's rate, in which a busy tenant keeps the
  credit it could not spend (up to 32 reads a unit of weight) and the
  tenant with the most credit goes first, and a reserve for tenants back
  from idle, overflow hops charged to their tenant, out-of-order and
  interleaved read returns, decisions that wait for every longer candidate,
  a skipped R beat that frees a decision cycle for a lookup decided without
  a read, per-tenant in-order results with credits, and marked tenants kept
  apart in the result order.
- The update engine: ADD (with next-hop replacement, overflow search and
  spare overflow buckets), DELETE, FILTER_WRITE and EPOCH_SWITCH, up to 32
  ADDs and DELETEs holding update contexts, per-bucket serialization, ordered publishing through
  write strobes, the DELETE fence against lookups in flight, with every
  DELETE of a tenant that has its turn sharing one flip and its drain. A
  DELETE waits only for earlier commands of its tenant whose routes nest
  with its own (and for FILTER_WRITEs and EPOCH_SWITCHes), so route
  replacements keep pace in one tenant. Filter words and spare writes keep
  command order per tenant, responses keep command order, and a spare ADD
  is refused while a failure of its tenant that software could not have
  seen is outstanding. Every error status. Lookups are never paused.
- Tenant isolation in hardware: a tenant is enabled, and a bank made active
  by an epoch switch, only if its filter regions and memory window overlap
  nothing another tenant uses, and the update engine refuses filter words
  in another tenant's regions and ADD or DELETE of a disabled tenant.
  `CHECK_STATUS` tells software which check refused.
- The update ordering, one tenant and two tenants against each other, with
  shared DELETE flips, the nesting waits of a DELETE and the spare refusal,
  was checked in Murphi (`make model`), with a variant without each wait
  that must fail.
- The APB register file with both configuration banks per tenant, the H3
  matrix, configuration and isolation checks, epoch switches with drain
  tracking, 48-bit per-tenant statistics, error causes and the interrupt.
  `sw/swl_lpm_regs.h` gives the register map to software.
- All three builds lint and elaborate. The large and small builds pass every
  unit testbench and every top-level test but the listed known failures
  (see Known issues): `perf_latency` and `fairness_mixed` in both builds,
  and `decision_burst`, `latency_mixed` and `fairness_bursty` in the large
  build. The reduced build
  passes the three top-level tests that CI runs on it.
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
| `make test-sim` | the top-level tests in the second simulator (outside CI) |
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

Every row was measured on this RTL. The rows of `make test`,
`make coverage-gate`, `make formal` and `make mutants` come from one
`.ci/run`, on each test's fixed seed. The figures over seeds 1 to 20 of `perf_latency`
come from `make test-one` runs, and the Murphi row from runs of `make model`
outside CI. The targets are the requirements' figures, with 16 tenants
backlogged (4 in the small build) and a memory latency drawn uniformly from
200 to 400 cycles.

| figure | requirement | measured | make target |
|---|---|---|---|
| request handshake to ARVALID, empty pipeline, budget of at least the candidates | at most 17 cycles together with the next row | 10, both builds | `make test` (`latency`) |
| last R beat to result TVALID | | 7, both builds | `make test` (`latency`) |
| lookups admitted per cycle, no reads | 1 | 1.000, both builds | `make test` (`throughput`) |
| lookups per cycle against the memory bound | at least 90% of the bound | 0.429 at a bound of 0.456, 94% (large); 0.244 at 0.261, 93% (small) | `make test` (`perf_throughput`) |
| read-beat share over weight share, 100,000 cycles, equal, unequal and fault-loaded weights of 1 to 16 with equal reads per lookup | 0.95 to 1.05 | 1.000 in every case, both builds | `make test` (`perf_fairness`) |
| the same with reads per lookup of 1.1 to 2.6 by tenant, weights 1 to 4 repeating and equal | 0.95 to 1.05 | 1.000 and 1.000 (large); 0.994 to 1.006 and 0.997 to 1.003 (small) | `make test` (`fairness_weights`) |
| the same with weights of 250, 250 with tenant 0 loaded to 4.6 times its false positives, and 40 to 255 | 0.95 to 1.05 | 1.000 to 1.002, 0.997 to 1.011 and 0.992 to 1.003 (large); 1.000, 0.999 to 1.000 and 1.000 (small) | `make test` (`fairness_large_weights`) |
| the same with weights of 40 to 255, guarantees in proportion, the heaviest tenant making the fewest reads (0.94 to 0.97 a lookup), three draws; small build: one weight of 64 to 255 for all, tenant 0 loaded, six draws | 0.95 to 1.05 | 0.994 to 1.004 (large); 0.998 to 1.002 (small) | `make test` (`fairness_heavy`) |
| block's own time of a lookup of a tenant under its share, up to eight needed reads, against the memory latency as the memory drew it, every round counted | at most 24 cycles | missed, with no bound in the block (see Known issues); worst of a run 65 to 125 cycles over seeds 1 to 20 (large), 87 to 218 (small); fixed seed 74, 50 of 125 lookups over (large), and 105, 99 of 142 over (small) | `make test` (`perf_latency`); `make test-one TEST=perf_latency ARGS=+seed=N` |
| block's own time of such a lookup without the memory's response time (request to the last needed AR, and last beat to TVALID) | at most 24 cycles | 24 at worst, both builds | `make test` (`sparse_service`) |
| result of a lookup with no read among backlogged tenants whose lookups need none | at most 24 cycles | 13 (large) and 12 (small) at worst | `make test` (`decision_wait`) |
| result of a lookup with no read among backlogged tenants whose lookups each need one read, memory latency 8 and 8 to 64 cycles | at most 24 cycles | 22 (large) and 18 (small) at worst | `make test` (`decision_run`) |
| the same with a memory latency of 200 to 400 cycles | at most 24 cycles | 23 (large) and 17 (small) at worst | `make test` (`decision_loaded`) |
| four lookups with no read of four tenants sent in consecutive cycles among tenants whose lookups each need one read, 200 to 400 cycles | at most 24 cycles | missed in the large build, 32 at worst, 20 of 696 over (see Known issues); 19 (small) | `make test` (`decision_burst`) |
| block's own time of a lookup decided by the first of its reads while its previous lookup still holds a context, among backlogged tenants | at most 24 cycles | 18, both builds; deciding AR at most 11 cycles after the request | `make test` (`early_turn_held`) |
| read-beat share and lookup rate with mixed keys (27 to 35% of the lookups without a read), three weight draws | 0.95 to 1.05; at least 90% of the bound | missed (see Known issues): 0.871 to 1.060, 84 to 85% (large); 0.808 to 1.100, 88 to 97% (small) | `make test` (`fairness_mixed`) |
| block's own time of a lookup of a tenant under its share among tenants with mixed keys | at most 24 cycles | missed in the large build, 32 at worst at five to eight reads, 14 of 271 over, lookups without a read 24 at worst; small build 23 at worst up to four reads, the range its fixed path allows, and 25 at eight | `make test` (`latency_mixed`) |
| read-beat shares of three backlogged tenants beside a bursty one, 64 contexts each | 0.95 to 1.05 | missed in the large build, 0.722 to 1.420 with the R channel at 0.45 beats a cycle (see Known issues); 0.959 to 1.023 (small) | `make test` (`fairness_bursty`) |
| lookup rate fall against the memory bound, one update per 64 lookups | at most the update share (5.88% large, 20% small) | 0.65% (large), 1.14% (small) | `make test` (`perf_update`) |
| commands answered against commands offered in the same run | all, within `U` | 1,937 of 1,935 (large); 921 of 922 (small) | `make test` (`perf_update`) |
| route replacements, an ADD and a DELETE in turn, in one tenant, at one update per 64 lookups | pace and fall as above | 2,110 of 2,095 answered, fall 0.43% (large); 878 of 881, 0.97% (small) | `make test` (`perf_update_replace_one_tenant`) |
| the same spread over the tenants | pace and fall as above | 2,222 of 2,216, 0.87% (large); 994 of 997, 1.07% (small) | `make test` (`perf_update_replace_spread`) |
| the three mixes at one update per 32 lookups | none | `perf_update_double` 4,038 of 4,449 answered, fall 1.42% (large), 1,750 of 1,744, 2.00% (small); one tenant's replacements 3,876 of 4,403, 1.47% (large), 1,402 of 1,833, 1.43% (small); spread replacements 3,808 of 4,061, 1.14% (large), 1,822 of 2,248, 2.95% (small) | `make test` (`perf_update_double`, `perf_update_replace_one_tenant_double`, `perf_update_replace_spread_double`) |
| line, branch and cover-point coverage, top-level tests, all builds merged | 90% | 99.66% of lines (1,476 of 1,481), 98.13% of branches (1,470 of 1,498), 6 of 6 cover points | `make coverage-gate` |
| formal proofs | pass | 10 proofs pass, 9 of them unbounded and the update engine's response order bounded at 10 cycles, 2 cover runs reach their targets, and the properties pass in both simulators | `make formal` |
| Murphi models of the update ordering and of the flow table's commit protocol | every normal run passes and every variant without a wait ends in a counterexample, each run within five minutes | update ordering: 58 of 58 runs as expected, the longest 74 s; commit protocol: 12 of 12 with the commit turn that skips a side waiting for its stream, the longest 68 s; on this RTL, one run at a time on a loaded machine | `make model` |
| mutants killed or proved equivalent | 30, at most two waived | 77 drawn, 65 count (12 lines gone, 5 of them with the read arbitration change): 60 killed, 3 proved equivalent (m03, m50, m65), 2 waived (m12, m23), no survivor | `make mutants` |
| CI in a fresh clone with an empty HOME, both blocks side by side | about 30 minutes each, the whole run within 45 minutes | 34 min 3 s (2,043 s) on 8 cores for commit 91cdc3a, passing, with every check of both blocks, with `TERM=dumb` and a two-core layout run of the small build beside it for most of the run; the mutant tables took 1,877 s (LPM engine) and 1,957 s (flow table) of it | `.ci/run` (`make ci`) |

The latency figure is the block's own time as the interface specification
defines it under "Performance targets": from the request handshake to
result TVALID, less the memory latency that the memory drew for the last
needed read of each round, plus one cycle a beat. A wait of a needed read
for the R channel counts as the block's. In the fixed-seed run the lookups'
memory latency was 408 cycles on average over all their rounds (large; 417
small), a needed read waited for the R channel up to 43 cycles past its
memory latency (99 small), the backlogged tenants reached 0.434 lookups per
cycle against a bound of 0.467 (large) and 0.220 against 0.236 (small), and
the ARs asked for at most 248 and 250 beats in any 256 cycles, within the
limit of 256 plus one burst.

### Timing, layout and sign-off

The reduced and small builds are laid out, and their timing figure is the
router's worst slack at both corners. The small build misses hold at the
fast corner. The large build is not laid out on this RTL, and its figure
is the synthesis tool's own estimate of the layout, with the unbuffered
path-report slack beside it for reference only. Every port has a minimum
and a maximum delay, a driving cell on the inputs and a load on the
outputs (`syn/swl_lpm.sdc`).

| figure | requirement | measured | make target |
|---|---|---|---|
| reduced build, routed: worst setup and hold slack, slow corner (WC) | no negative slack at 3,125 ps | +641.2 ps setup, +28.2 ps hold | `make pnr` |
| reduced build, routed: worst setup and hold slack, fast corner (BC) | no negative slack | +984.9 ps setup, +8.3 ps hold | `make pnr` |
| reduced build, routing | every net routed, no DRC violation | 348,943 nets routed, 0 violations; 354,083 cells, 53,879 um2 of cells (8,708 um2 of macros) in a 90,826 um2 core, 59.3% | `make pnr` |
| reduced build, synthesis estimate of the same netlist | | met with 445 ps to spare; unbuffered path report +473.8 ps; 245,807 cells, 52,960 registers | `make synth` |
| large build, synthesis estimate | met at 3,125 ps | met with 75 ps to spare; unbuffered path report +28.9 ps; 739,284 cells, 133,435 registers, 479,543 um2 | `make synth` |
| small build, synthesis estimate | met at 3,125 ps | met with 149 ps to spare; unbuffered path report +383.1 ps; 310,799 cells, 60,454 registers, 97,853 um2 | `make synth` |
| small build, routed | no negative slack | every net routed (525,906), 0 violations; WC +65.7 ps setup, +22.8 ps hold; BC +742.7 ps setup, -10.0 ps hold, missed | `make pnr PNR_BUILD=small` |
| reduced build, synthesized netlist against the RTL | equivalent | equivalent, whole design, macros at their pins, 257 s | `make equivalence` |
| reduced build, routed netlist against the RTL | equivalent | equivalent, whole design, 401 s | `make equivalence` |
| reduced build, synthesized netlist, top-level test `random` on its fixed seed | pass | pass, 63,733 checks | `make gls` |
| reduced build, synthesized netlist started from unknown state | every control output known after reset | 12 control outputs known for 32 cycles after reset | `make gls` |

The equivalence checker runs with its rule on clock and reset glitches
turned off, because it cannot pair the last stage of the reset
synchronizer with the RTL and otherwise gives no answer. A script traces
every clear and preset pin of the netlists back to `rst_ni`, the
synchronizer or a tie cell through buffers and inverters only, and finds
none through logic. `tools/README.rst` gives the details.

The top-level list last ran in the second simulator (`make test-sim`) on
the RTL before the skipped R beats, the credit bands and the admission
mark (commit a2d5d69): 173 of 177 runs passed, and the other four were the
listed known failures of that RTL. It has not run on this RTL.

## Known issues

The LPM engine is release 1.0, and its ID register reads 1.0. No data
corruption or hang is known in either block. These targets are missed or
checks are incomplete for the LPM engine:

- The latency target is missed when the other tenants are backlogged.
  Measured as the requirements state it, with the latency that the memory
  drew for each round's last needed read as the memory's share and every
  other cycle the block's, lookups of up to eight needed reads of a tenant
  under its share take more than 24 cycles of the block's own
  (`perf_latency`, a listed known failure). Most of the excess is the wait
  of a needed read for the R channel behind the other tenants' reads once
  the memory has it ready. The grant budget keeps the channel loaded at
  15/16 for the throughput target, and the order in which the memory
  returns its ready reads sets how long a read waits, so the block puts no
  bound on that wait. As examples, over seeds 1 to 20 of `perf_latency`
  (`make test-one TEST=perf_latency BUILD=large ARGS=+seed=N`, and the same
  with `BUILD=small`) the worst lookup of a run took 65 to 125 cycles of the
  block's own in the large build and 87 to 218 in the small one, lookups
  with one read up to 63 and 135, and a needed read waited up to 105 and
  189 cycles for the R channel. A lookup of several rounds also spends
  about 9 cycles of its own between a round's last beat and the next
  round's AR.
- A lookup decided without a read (no candidate, or a disabled tenant) can
  take one R channel cycle, in which RREADY is held low so that its
  decision finds a free cycle among the decisions of the reads. The
  decision path takes one decision a cycle for both kinds. The large build
  asks for that cycle on arrival where the reads decided a lookup in at
  least 12 of the last 16 cycles, and otherwise after the decision was
  blocked four cycles in a row (the small build after two). The grant
  budget pays for every beat so held, so the reads granted never outrun
  the R channel, but the cycle is charged to no tenant's deficit. A tenant
  that floods such lookups while the others read can take up to a quarter
  of the R channel's cycles from all of them. With mixed keys, where 27 to
  35% of the lookups find no candidate, RREADY is low in about a tenth of
  the cycles in the large build, and the lookup rate reaches 84 to 85% of
  the memory bound against 90% (`fairness_mixed`, a listed known failure;
  the small build reaches 97%, 88% and 93% on its three weight draws).
  Four such lookups of different tenants sent in consecutive cycles while
  the reads decide a lookup in most cycles, but in fewer than 12 of 16,
  take up to 32 cycles in the large build (`decision_burst`, 20 of 696
  over 24 on the fixed seed, a listed known failure; the small build
  passes at 19). Lookups of five to eight needed reads of a tenant under
  its share among tenants with mixed keys take up to 32 cycles of the
  block's own in the large build (`latency_mixed`, 14 of 271 over 24, a
  listed known failure; the small build passes, 23 at worst up to four
  reads). Its cause has not been traced. A second decision path into
  completion for lookups without reads would need no skipped beats, and
  is not built.
- The read shares of `perf_fairness`, `fairness_weights`,
  `fairness_large_weights` and `fairness_heavy` are within 0.95 to 1.05 in
  every case on the fixed seeds of both builds, and on seeds 1 to 5 of
  each in both builds (`make test-one TEST=... ARGS=+seed=N`, 0.984 to
  1.023) but seed 3 of `fairness_heavy` in the small build, where tenant 3
  gets 0.934 of its share. The following trace of that case was taken on
  the RTL before the grant budget paid for skipped beats, which gave 0.928.
  There, with one weight of 91 for all four tenants
  and tenant 0 loaded, tenant 3 (0.945 reads a lookup, all 64 of its
  contexts in use) gets 0.928 of its share. The scheduler does not hold it
  back. Its credit stays near the cap (440 beats on average), and its reads
  wait 13 cycles on average for the grant, which is the pace's rate through
  bursts of its own reads. Its contexts are held for about 555 cycles, and
  about 200 of them are spent waiting for earlier results in the tenant's
  order. About 3% of its lookups read an overflow bucket after the primary
  one, so they take two memory latencies (about 660 cycles to the decision,
  against 310 for the rest), and the results behind them wait. Its 64
  contexts then carry 0.217 beats a cycle against a share of 0.234. On that RTL, seeds 7 of `fairness_heavy` (0.947)
  and 10 of `fairness_large_weights` (0.949) the small build falls short
  the same way, on the tenant of fewest reads a lookup with every context
  in use. The scheduler only hands on the beats that a tenant leaves, so a
  tenant whose contexts bound its reads falls short wherever the others
  can take more. With mixed keys (`fairness_mixed`) that gives 0.871 to
  1.060 in the large build and 0.808 to 1.100 in the small one, on tenants
  with many lookups that need no read or two memory latencies. With four
  tenants of 64 contexts, one of them bursty (`fairness_bursty`), the small
  build passes on the fixed seed (0.959 to 1.023), and the large build's R
  channel carries only 0.45 beats a cycle, so every tenant's beats follow
  its reads a lookup (1.420, 0.858 and 0.722 of an equal share at 1.26,
  0.72 and 0.76 reads a lookup, a listed known failure). Since the kept
  credit follows the weight, a participant of weight 16 or more can save
  up to 510 beats and send them in one burst.
- A lookup of several reads can miss the latency target even with an
  empty pipeline, because the AR channel takes one address a cycle and, in
  the small build, the R channel takes two beats a read. With every read of
  the same latency and returned in order, its block time by the interface
  specification's measure is `16 + n` cycles for `n` reads in the large
  build (24 at eight reads, 48 at 32) and `15 + 2n` in the small one (31 at
  eight, 47 at sixteen), so in the small build lookups of five to sixteen
  reads miss 24 cycles. The `latency` test measures from each read's AR to
  its last beat as the memory's time, which leaves out the wait of the
  beats for the R channel, and gave 48 (32 reads, large) and 36 (16 reads,
  small) by that measure (`make test`).
- At twice the target's update rate the replacement mixes trail by several
  hundred commands in both builds (no target is set for that rate).
- A spare ADD is refused after any failure of its tenant that had not
  responded when the ADD was first presented, whatever that failure was,
  because the engine cannot tell which bucket a failed command left
  linked. A refused spare ADD is itself such a failure, so one failed
  command can refuse a run of spare ADDs that software presented behind it.
- The Murphi models know the routes of one lookup key and at most two
  tenants, and leave out the epoch switch. Only the one-tenant message model
  has read errors (see the interface specification, "Model checking").
- The reduced layout build synthesizes to about 245,000 cells, not the
  40,000 or so aimed at, because the hash matrix and the 128-bit keys do
  not scale with the build.
- The large build is not laid out on this RTL, so its timing rests on the
  synthesis estimate, met with 75 ps on a path within admission. That
  margin moves by tens to a hundred picoseconds between runs after changes
  elsewhere in the block.
- The small build's layout routes whole but misses hold at the fast
  corner: by 10.0 ps on this RTL, and by 5.9 ps (about 20 endpoints) on an
  earlier RTL with the earlier port constraints, because the hold repair
  reaches its buffer limit. The 50 ps clock uncertainty applies to hold as
  well, so the repair buffers most register-to-register paths. The reduced
  build meets hold at the fast corner with 8.3 ps to spare.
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
- The top-level list has not run in the second simulator on this RTL.
- `sparse_service` measures from the AR of the read that returned last,
  not to the drawn latency of the read that would end last as the
  interface specification's measure does. By its own measure it passes on
  this RTL on seeds 1 to 5 of both builds and on seeds 8 to 10 of the large
  build (23 or 24 cycles). By the specification's measure, on the RTL
  before admission's early turns looked at completion's order list, a
  lookup of seven or eight reads of its sparse tenant took 25 to 27 cycles
  on large seeds 1, 3 and 9, with its first AR 11 to 13 cycles after the
  request handshake instead of 10. The test has not been changed to that
  measure, so this RTL has no figure by it, and the cause of those misses
  has not been looked into.
- The RREADY check of the update tests counts a lookup that overlaps an
  update command of its own tenant as one that may need no read, because
  it can see the tables from before or after the command. RREADY low beside
  such a lookup is therefore not checked against its read count.
- Mutant m20 fires assertions that do not stop the simulation, and its log
  grows to millions of lines.
- On seeds other than the fixed ones, `update_delete_past_add` fails on
  large seed 4. Its setup finds no route apart from the others in four
  rounds and reports it as a failure, and in the first of them its DELETE
  wrote 7 cycles after the read of the ADD it should not wait for had
  returned. The fixed seeds of both builds pass. Whether that first round
  shows a design fault or only the setup's fallback route has not been
  looked into.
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

| | large | small | reduced |
|---|---|---|---|
| tenants | 16 | 4 | 2 |
| ways, slots per way | 4, 4,096 | 4, 1,024 | 4, 256 |
| result buffer entries | 256 | 64 | 32 |

The top module `swl_flow` takes the parameter `Build` (`FlowLarge`,
`FlowSmall` or `FlowReduced`). The large and small builds are the products.
The reduced build is the same RTL at sizes for the layout and the netlist
checks. `doc/flow_interface.rst` specifies the ports and registers,
`doc/flow_design.rst` the microarchitecture and `doc/flow_test_plan.rst`
the tests. `sw/swl_flow_regs.h` gives the register map to software. The
block shares the LPM engine's RAM wrappers, FIFOs, skid buffers, arbiters,
free list, reset synchronizer and per-tenant ingress queues
(`rtl/common/swl_ingress_queues.sv`).

### Release 1.0

The flow table is release 1.0, and its ID register reads 1.0. Since 0.1:

- Admission's per-tenant ingress queues are the module that the LPM
  engine's admission uses, and a command slot's turn now carries across a
  quota change (unit test `quota_wait`).
- Timing: the search's node count, completion's credit flags, the age RAM
  writes and the sweeper's removal decision were restructured, so the large
  and small builds meet 3,125 ps in the synthesis estimate and in the
  unbuffered path report. No port latency changed.
- A reduced build (`FlowReduced`) for the layout and the netlist checks,
  with `make flow-pnr`, `make flow-equivalence` and `make flow-gls`.
- Proofs of the hit-mark buffer (unbounded) and of the command engine
  (bounded), completion's order proof unbounded at 8 result entries,
  admission proofs with quotas that change as the register file allows, and
  22 planted proof faults, each caught (`make flow-formal-faults`).
- Tests that kill the former survivors m02 (`tenant_quota_edge`) and m10
  (`move_zero_slot`), miter proofs of m05, m13 and m31, and the age test
  of a move that copies a slot whose hit mark still waits in the buffer
  (`aging_moved_marked` and the age unit's `copy_marked` run).
- The whole top-level list in the second simulator (`make flow-test-sim`).

### What works

- Lookups: per-tenant ingress queues of four with the ingress space vector,
  guaranteed and shared result buffer quotas, a round-robin pick of one
  lookup a cycle, four tenant-salted H3 hashes in two stages, one read of
  all four ways per lookup with the lowest way on a double hit, DISABLED
  results without a table read, per-tenant result lists in one buffer with
  credits and round-robin output.
- Deficit round robin on pipeline slots between lookups and the command
  engine by their weights, either side taking every slot while the other is
  idle. Every slot is charged to the side that sent it, so gaps in the
  command engine's stream do not end its turn.
- Commands: INSERT, UPDATE and DELETE with every status (EXISTS, NOT_FOUND,
  FULL, QUOTA, DISABLED, BAD_OPCODE), a queue of eight with prefetched
  passes, a write log, in-order commit with replay, a breadth-first search
  of up to five moves in the order the specification states, moves written
  from the free end with their age entries copied, commit sequence numbers
  on every response and event, responses in command order, each handed over
  only once its writes are in the pipeline. A command or removal that waits
  for room in its own output stream does not hold the commit turn, so a
  held event stream does not stop commands and a held response stream does
  not stop removals.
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
- Every build lints and elaborates. The large and small builds pass every
  unit testbench and top-level test, and the reduced build passes the three
  top-level tests that CI runs on it.
- The reduced build is laid out at both ASAP7 corners with every net routed,
  no DRC violation and positive slack, its synthesized and routed netlists
  are proved equal to the RTL, and its synthesized netlist passes the
  harness's random test and leaves reset with every control output known.

### Use

| target | what it runs |
|---|---|
| `make flow-ci` | the flow table's part of `make ci`: lint, elab, test, coverage gate, formal and mutants |
| `make flow-lint` | Verilator `-Wall` and slang on every build |
| `make flow-elab` | the synthesis tool's read-in of every build: no latch, combinational loop, undriven or multiply driven net |
| `make flow-test` | model self-test with the fill measurement, unit testbenches (admission, completion, hash, table, command engine, age unit, registers), top-level tests of the large and small builds and three of the reduced build |
| `make flow-test-one TEST=random_traffic BUILD=small` | one top-level test |
| `make flow-coverage-gate` | line, branch and test-plan cover-point coverage of the last `make flow-tb-test`, against 90% |
| `make flow-formal` | SymbiYosys proofs of completion, admission, the hit-mark buffer and the command engine, and their properties in both simulators |
| `make flow-formal-faults` | each proof on copies with planted faults, which must fail (outside CI) |
| `make flow-mutants` | the deliberate one-line faults of `dv/flow/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make flow-test-sim` | the top-level tests in the second simulator (outside CI) |
| `make flow-synth` | synthesis and timing of the three builds at the ASAP7 slow corner (also run by `make synth`) |
| `make flow-pnr` | layout of the reduced build at both ASAP7 corners (`PNR_BUILD=small` for the small build; outside CI) |
| `make flow-equivalence` | the reduced build's synthesized and routed netlists against the RTL (outside CI) |
| `make flow-gls` | the reduced build's synthesized netlist: `random_traffic`, and a start from unknown state (outside CI) |

### Measured results

The lookup figures hold with every tenant sending and holding credits.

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
| commands per cycle with lookups backlogged, commands alone at 0.667 | the command weight's share of the slots | 0.500 at `WEIGHTS` 8/8, 64/64, 128/128, 200/200 and 255/255 (0.499 at 64/64), 0.515 at 16/17, both builds | `make flow-test` (`cmd_weight_share`) |
| commands with the event stream held, and removals with the response stream held | neither stream holds the other's traffic | 12 of 12 INSERTs answered in 37 cycles; 40 of 40 idle entries removed, both builds | `make flow-test` (`event_hold_commands`, `response_hold_removals`) |
| aging | the bounds of the specification, every removal reported once | within the bounds for every entry, each removal once, with entries hit every cycle, moved by other tenants' INSERTs and held by a full event stream | `make flow-test` (`aging_bounds`, `f1_hot_key_aging`, `f4_moved_idle_aging`, `aging_event_stall`, `aging_moved_marked`) |
| line, branch and cover-point coverage, top-level tests of both builds | 90% | 100.00% of lines (885), 98.67% of branches (816 of 827), 23 of 23 test plan cover points | `make flow-coverage-gate` |
| formal proofs | pass | 9 proofs pass, the longest in 67 s (`completion_bmc`): completion's order (8 entries), stream, credits and releases, admission's slot split and drain cycles, and the hit-mark buffer unbounded; completion's order and progress at 32 entries bounded at 11 cycles, the command engine at 10 (commits whenever either side can), admission's quotas and the command turn kept through gaps at 16 and its lookup order at 12; a cover run fills and refills the 8-entry buffer; the properties pass in both simulators | `make flow-formal` |
| planted proof faults | each fails its proof | 22 of 22 fail their proofs on this RTL, in 6 minutes with two at a time on a loaded machine | `make flow-formal-faults` |
| mutants killed or proved equivalent | 30, at most two waived | 31 drawn, 30 count (m03's line is gone, m31 drawn in its place): 25 killed, 3 proved equivalent (m05, m13, m31), 2 waived (m01, m30), no survivor | `make flow-mutants` |
| top-level tests in the second simulator | pass | 84 of 84 runs (42 tests, large and small builds) on this RTL, in 5 minutes 45 seconds with two at a time on a loaded machine; the four tests added last (`cmd_full_table`, `cmd_tenant_duplicates`, `tenant_shared_quota`, `aging_sweep_pause`) were not in that run | `make flow-test-sim` |
| large build, synthesis estimate | met at 3,125 ps | met with 131 ps to spare; unbuffered path report +193.2 ps; 398,783 cells, 90,786 registers | `make flow-synth` |
| small build, synthesis estimate | met at 3,125 ps | met with 146 ps to spare; unbuffered path report +181.9 ps; 249,587 cells, 59,142 registers | `make flow-synth` |
| reduced build, synthesis estimate | met at 3,125 ps | met with 101 ps to spare; unbuffered path report +441.6 ps; 264,830 cells, 65,037 registers | `make flow-synth` |
| reduced build, routed: worst setup and hold slack, slow corner (WC) | no negative slack at 3,125 ps | +446.2 ps setup, +56.9 ps hold | `make flow-pnr` |
| reduced build, routed: worst setup and hold slack, fast corner (BC) | no negative slack | +986.0 ps setup, +8.7 ps hold | `make flow-pnr` |
| reduced build, routing | every net routed, no DRC violation | 500,102 nets routed, 0 violations; 508,509 cells, 90,005 um2 of cells (30,337 um2 of macros) in a 139,496 um2 core, 64.5% | `make flow-pnr` |
| small build, routed, tried twice on the RTL and constraints before this release's port constraints, not run since | no negative slack | every net routed (487,708), 0 violations; WC -51.2 ps setup, +52.4 ps hold; BC +798.6 ps setup, -1.8 ps hold, missed | `make flow-pnr PNR_BUILD=small` |
| reduced build, routed netlist against the RTL | equivalent | equivalent, whole design, macros at their pins, 188 s | `make flow-equivalence` |
| reduced build, synthesized netlist against the RTL | equivalent | equivalent, whole design, macros at their pins, 199 s | `make flow-equivalence` |
| reduced build, synthesized netlist, `random_traffic` on its own seed | pass | pass, 144,879 checks | `make flow-gls` |
| reduced build, synthesized netlist started from unknown state | every control output known after reset | the 8 control outputs known for 32 cycles after reset | `make flow-gls` |

The reduced build keeps every unit at two tenants, 256 slots per way and a
result buffer of 32 entries, with 24 RAM macros for the ways and 48
register-file macros for the search RAMs. It synthesizes to more cells than
the small build, because its age and result RAMs fall under the layout
flow's 4,096-bit limit for macros and are flops, and because keys are 320 bits
wide and the search RAMs are the same in every build. The large build,
with 384 way RAM macros and 128 for the age RAMs, is far beyond what the
router takes whole here.

### Known issues

No data corruption or hang is known. These targets are missed or checks are
incomplete:

- The small build's layout was tried twice, on the RTL before this
  release's changes and with the earlier port constraints, and not run
  since. It routed whole but missed hold at the fast corner by 1.8 ps (three
  endpoints) and, with the second hold repair, setup at the slow corner by
  51.2 ps on the credit counters fed from the credit port. The large build
  is not laid out. The reduced build meets hold at the fast corner with
  8.7 ps to spare, with the flow's hold repair and a second one after global
  route (`syn/flow_hold_repair.tcl`).
- Only the reduced build's netlists are proved equivalent and simulated,
  and only the synthesized one is simulated, not the routed one.
- Completion's order and progress at 32 result entries are proved only to
  11 cycles, which does not fill the buffer. The unbounded order proof runs
  at 8 entries with the tag cut to one bit and the credit check free, and
  its induction at 16 entries did not end in 15 minutes. The command engine
  proof is bounded at 10 cycles and does not reach a cuckoo search, admission's
  quota proof is bounded at 16 cycles (a PDR run with weights up to 3 passed
  once by hand in 717 s), the command turn kept through gaps of the engine's
  stream (`CmdTurnKept`) is checked only by that bounded proof, because PDR
  did not close it in 30 minutes, and the order of results across streams
  is not checked by a proof.
- The slot split change removed m03's line, so the mutant table counts 30
  of its 31 rows, with m31 drawn in its place. The miters
  start both copies with equal flops where there is no reset, and the m05
  proof runs on the small build only.
- `shared_in_use` follows a quota change two cycles late, by design.
- The ID register's bit 16, once the small-build flag, is now bits 17:16,
  the build number.
- The Murphi model of the commit protocol covers one tenant, two ways of two
  slots, searches of up to two moves and removals drawn at random, not aging
  itself.
- Branches that no test reaches: the clamps of a zero weight and a short
  sweep interval behind the register file's own clamps, and the
  simulation-only unknown of a RAM read that meets a write.
- The lookup-rate fall with commands backlogged equals the update share
  exactly, so that target is met with no margin. While the command engine
  waits for the response or event stream, lookups take every slot and run
  up to 256 slots into debt, which the command side takes back first when
  it resumes, so for a while afterwards the lookups fall by more than the
  share.
- The second simulator ran the top-level list on this RTL before the four
  newest tests were added (84 of 84 runs), and has not run those four. It
  warns 40 times a build that a loop index is wider than the range it
  selects.
