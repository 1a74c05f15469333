# Swellendam-LPM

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
  write strobes, the DELETE fence against lookups in flight, filter words,
  DELETE turns and spare writes in command order per tenant, responses in
  command order, every error status. Lookups are never paused.
- Tenant isolation in hardware: a tenant is enabled, and a bank made active
  by an epoch switch, only if its filter regions and memory window overlap
  nothing another tenant uses, and the update engine refuses filter words
  in another tenant's regions and ADD or DELETE of a disabled tenant.
  `CHECK_STATUS` tells software which check refused.
- The update ordering, one tenant and two tenants against each other, was
  checked in Murphi (`make model`).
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
make ci          # lint, elab, test, coverage gate, formal and mutants
```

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
| `make synth` | synthesis and timing of the three builds at the ASAP7 slow corner |
| `make pnr` | layout of the reduced build under OpenROAD-flow-scripts at the slow and fast corners (outside CI) |
| `make equivalence` | the reduced build's synthesized and routed netlists against the RTL (outside CI) |
| `make gls` | the reduced build's synthesized netlist in the second simulator: `random`, and a start from unknown state (outside CI) |
| `make model` | the Murphi models of the update ordering (outside CI) |

Which tool runs each step, and every tool-specific command, is in `tools/`
(see `tools/README.rst`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `swl_lpm.f` |
| `dv/model/` | C++ reference model: a trie per tenant and family, a transaction model of filters and buckets, the registers and the update commands |
| `dv/tb/` | C++ top-level testbench with the AXI memory model |
| `dv/unit/` | unit testbenches |
| `dv/gls/` | memory macro models and the start from unknown state for the netlist |
| `dv/formal/` | proofs, their property modules and the coverage gate |
| `dv/murphi/` | Murphi models of the update ordering |
| `dv/mutants/` | mutation table and scripts |
| `doc/` | interface specification, design document, design review, test plan |
| `syn/` | timing constraints, layout configuration and its report script |
| `sw/` | C register header |
| `tools/` | tool commands and their versions |

@@RESULTS@@
