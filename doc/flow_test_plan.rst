Flow table test plan
====================

Every top-level test of the flow table drives ``swl_flow`` from the C++
testbench in ``dv/flow/tb/`` and checks each result, response and event
against the reference model in ``dv/flow/model/``. Each test runs on a
fixed seed in both builds, from a random initial state of every register
and RAM, with assertions on. ``make flow-tb-test`` runs the list below in
both builds, and ``make flow-test-one TEST=name BUILD=large`` runs one test
(``ARGS=+seed=N`` picks another seed, ``+cycles=N`` another cycle budget,
and ``+trace=N`` prints every handshake of the first ``N`` cycles).
``make flow-test-sim`` runs the same list in the second simulator.
Every test prints a closing line ``name: N passed, M failed``.

Reference model
---------------

The model holds a dictionary per tenant for lookup results and the four
ways with the package's H3 matrices, so that it can predict each INSERT
exactly: the free candidate of the lowest way, or the breadth-first search
of the interface specification with its chain of moves, or FULL. It
applies commands and sweeper removals in commit sequence order, keeps the
entry counts, QUOTA, statuses, statistics and the registers, and answers
APB reads and writes with the expected data and PSLVERR.

``make flow-model-test`` runs the model's self-test. Besides directed
cases of the hash, the statuses, the registers and chains of one to five
moves, it fills both builds with random matrices and random keys, one
tenant and all tenants, until the first FULL, and fails when a seed stays
below 95% of the slots. These figures decided the search depth:

.. list-table::
   :header-rows: 1

   * - build
     - keys
     - four moves, mean (lowest) over 20 seeds
     - five moves, mean (lowest) over 20 seeds
   * - large
     - one tenant
     - 95.20% (94.20%)
     - 96.59% (96.30%)
   * - large
     - all tenants
     - 95.17% (94.21%)
     - 96.43% (96.15%)
   * - small
     - one tenant
     - 95.76% (94.90%)
     - 96.75% (96.12%)
   * - small
     - all tenants
     - 95.90% (95.09%)
     - 96.88% (96.19%)

With four moves one large table in four stops short of 95%, so the search
goes five moves deep.

How the testbench checks
------------------------

Agents drive the lookup, command and credit streams and the APB port, and
take the result, response and event streams with TREADY drawn at random
per cycle where a test asks for backpressure. Every output stream is
checked to hold TVALID and TDATA until TREADY. Until initialization is
done no port may take a transfer and no valid output may be high, and
initialization must take at least ``D`` cycles. For a reset of the block
alone, the harness can also drop ``rst_ni`` between the two clock edges of
one cycle, after that cycle's outputs were sampled, while the APB requester
is driven by the test and is not reset. A test that runs past its
cycle budget, or waits for a transfer that never comes, stops with a
failure.

Responses and events are matched in commit sequence order. A response is
paired with the oldest command in flight and must carry its tag and tenant.
The model then commits the command and its status, way, index and moves
must match exactly (way and index zero for statuses without an entry). An
event is applied as a removal of its slot, and its key and action must be
those the model holds there. A sequence number seen twice, or a gap left
at the end, fails the test.

A lookup result is checked once the model has caught up with every commit
that could have come before it. The result must be a value the key held
between the lookup's handshake and the first command accepted after the
result left, so a lookup that overlaps a command may see the table from
before or after it, and a key that is present throughout may never miss.
Results of one tenant must come in request order, and a result may only be
offered while its tenant has a credit. When a tenant's configuration
changes while a command is in flight, the command may commit under either
configuration, and the model keeps the one that matches.

For aging, the testbench keeps for every entry the earliest and latest
time of its last hit, the longest span it may have gone without a hit and
the number of times it was moved or updated since. A removal is wrong when
the entry never went ``AGE_LIMIT - 1`` sweeps without a hit. An entry still
held ``AGE_LIMIT + 1`` sweeps after its last hit, plus one sweep per move
or UPDATE and one sweep and the stall time when the event stream was held,
fails. An
INSERT counts as a hit one sweep early for the lower bound, because a new
entry starts one age step ahead of a hit one. The upper bound also allows
1,024 cycles of pipeline time and 64 cycles for every removal since the
last hit, because the sweeper waits while its removal queue is full.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``cmd_status``
     - every status: BAD_OPCODE, DISABLED (disabled tenant, tenant 15),
       NOT_FOUND for UPDATE and DELETE, OK, EXISTS, FULL (with zero
       matrices every key has index 0 in every way, so a fifth key finds no
       chain), QUOTA after ``ENTRY_LIMIT`` is lowered
   * - ``cmd_full_table``
     - every slot taken by one tenant, with matrices that make each way's
       index a field of the key and the tenant rows zero: QUOTA at
       ``ENTRY_LIMIT`` with four taken candidates and one pass, so no
       search, no ``FULL`` cause and no ``DEPTH_FULL``; EXISTS ahead of
       QUOTA; NOT_FOUND for absent keys and for another tenant's key; FULL
       after the whole search of 484 nodes for another tenant and, with
       ``ENTRY_LIMIT`` raised, for the owner, with ``ERR_STATUS.FULL`` and
       ``ERR_TENANT``; then one free slot that only a chain of five moves
       reaches (OK with five moves, the chain looked up every cycle) and one
       that only a chain of six reaches (FULL, and the slot still free).
       ``PASSES`` rises by exactly the model's count for every command
       without a search, and by at least that for a search
   * - ``cmd_tenant_duplicates``
     - one key inserted, updated, deleted and looked up in four tenants on
       the same four slots (zero matrices): each finds its own entry only,
       and FULL once the four slots are taken. BAD_OPCODE of an enabled
       tenant, DISABLED of a disabled tenant (ahead of EXISTS and
       NOT_FOUND) and of tenant 9 (small build) make no pass, every other
       command one. With the response stream held exactly ten commands are
       taken, and ``STATUS.CMD_IDLE`` is clear while they wait
   * - ``cmd_key_sequence``
     - INSERT, DELETE, INSERT, UPDATE, INSERT (EXISTS), DELETE and UPDATE
       (NOT_FOUND) of four keys in two tenants, each key looked up every
       cycle, with TREADY backpressure on results and responses
   * - ``cmd_update_during_move``, ``cmd_delete_during_move``
     - an UPDATE or DELETE of a key queued 0 to 23 cycles after an INSERT
       that moves it along a chain of four, every key on the chain looked
       up every cycle
   * - ``move_chains``
     - chains of exactly one to five moves, built from single-bit keys
       whose matrix rows lay the path (0,0), (1,1), (2,2), (3,3), (0,4),
       (1,5), each key on the chain looked up every cycle, three times
   * - ``move_chains_random``
     - random matrices at 90% fill: every INSERT that the model predicts to
       move entries runs under lookups of every key on its chain
   * - ``move_zero_slot``
     - a search whose only free candidate is slot (0,0), found by a node at
       level 1 and then by a node at level 2. Ancestor entries beyond a
       node's own chain hold zero, so this is the slot a search would skip
       if it compared one ancestor too many. The INSERT must answer OK with
       one and then two moves into the expected slot
   * - ``random_traffic``
     - random commands of every opcode and lookups of every tenant, one
       tenant disabled, tenants of ``T`` and above in the small build,
       TREADY backpressure on every output and credits given one to three
       at a time
   * - ``f5_random_aging_placement``
     - finding F5: 95.5% full, ``WEIGHTS`` 3 and 3, INSERTs only until the
       first FULL and then random commands and lookups, every tenant with
       ``AGE_LIMIT`` 2 or 3, four sweeps; placement, moves and FULL checked
       exactly against the model in commit sequence order while removals
       interleave
   * - ``commit_removal_race``
     - a removal commits while an INSERT of the same key, its pass made,
       waits behind a stalled response stream; the removal must come first
       and the INSERT answer OK
   * - ``commit_slot_reuse``
     - a DELETE of an entry at its age limit and an INSERT of another key
       into the same slot, issued from 40 cycles before to 37 cycles after
       the sweeper visit that asks for the removal, in 16 slots and two
       rounds; the new key must never be removed
   * - ``commit_after_removal``
     - an INSERT of a key whose removal is under way, at the same offsets,
       with lookups backlogged and ``LOOKUP_WEIGHT`` 255
   * - ``commit_stale_pass``
     - INSERTs with moves at 80% fill next to INSERTs of keys that are aging
       out, so that passes go stale and the write log window is passed
   * - ``commit_search_tail``
     - a search that ends early while passes of later nodes are still in the
       pipeline, followed at once by two more searching INSERTs and an
       UPDATE
   * - ``tenant_entry_limit``
     - QUOTA at ``ENTRY_LIMIT``, a DELETE that makes room, a limit of zero,
       and a second tenant unaffected
   * - ``tenant_no_credits``
     - a tenant without credits while the others look up at full rate: it
       gets no result, the others lose nothing, ``CREDIT_STALL`` counts, and
       five credits let exactly five results out
   * - ``tenant_quota_edge``
     - every ``GUARANTEED`` at 8, one tenant alone and without credits:
       exactly ``8 + (B - 8T)`` lookups enter the pipeline (40 in the small
       build, 136 in the large), ``SHARED_IN_USE`` reads ``B - 8T`` and the
       next lookup waits in its ingress queue until one credit lets one
       result out and that lookup in
   * - ``tenant_shared_quota``
     - every ``GUARANTEED`` at 8 and pool ``P = B - 8T``, three tenants
       without credits: a ``SHARED`` of ``P/2`` stops the first at
       ``8 + P/2``, the second takes its 8 and the rest of the pool, the
       third its 8 from the empty pool, and a tenant with credits gets
       every result, with ``SHARED_IN_USE`` read after each. The ingress
       space bit is set with two lookups queued and clear with three and
       four, and a fifth is held at the port. Credit transfers naming
       tenants of ``T`` and above whose low bits name a starved tenant
       (small build) are ignored. ``QUOTA`` writes are refused once the sum
       of ``max(GUARANTEED, in use)`` would pass ``B``, and a guarantee may
       rise to what its tenant holds, with no lookup let in. One result on
       a guarantee lets exactly one lookup in, and one freed shared entry
       exactly one
   * - ``tenant_disabled``
     - DISABLED lookups and commands, enabling, and disabling again with
       entries kept
   * - ``f3_matrix_write_refused``
     - finding F3: an INSERT queued behind a stalled response stream on an
       empty table, every tenant disabled, matrix writes refused; after the
       INSERT answers DISABLED a write is accepted, a command offered in its
       first access cycle waits a cycle, and a fill with the new matrices
   * - ``f1_hot_key_aging``
     - finding F1: one key hit every cycle while 100 other entries of its
       tenant must age out on time and the key itself stays; lookups per
       cycle at ``SWEEP_INTERVAL`` 4 must reach 0.75
   * - ``f4_moved_idle_aging``
     - finding F4: a disabled tenant's idle entries at 90% fill, moved by
       another tenant's INSERTs, must all age out within the bounds
   * - ``aging_event_stall``
     - the event stream held full for one and a half sweeps: no event, then
       every removal reported exactly once
   * - ``aging_sweep_pause``
     - way 0 holds idle entries of tenant 0 in its first quarter, entries of
       tenant 2 aged two and a half sweeps at ``AGE_LIMIT`` 5 in its second
       and entries of tenant 1 hit all the time in its second half, with no
       removal in those sweeps. Tenant 2 is disabled and its keys looked up
       from then on (DISABLED, no table read and so no hit mark), tenants 0
       and 2 get ``AGE_LIMIT`` 1 and the event stream is held. Once
       ``ENTRIES`` stops falling, with most idle entries left, the sweeper
       stands ahead of tenant 1's entries: ``ENTRIES`` must not fall during
       more than three sweeps' worth of cycles without hits on them, which
       are no sweep for them, so they must all stay. After the release every
       idle entry, aged above its new limit, is removed within the bounds
       and reported once
   * - ``event_hold_commands``
     - 60 idle entries of one tenant at ``AGE_LIMIT`` 1 with the event stream
       held, and 3,000 cycles after a removal is offered another tenant sends
       12 INSERTs: all 12 must be answered within 448 cycles (16 a command and
       256 more) while the stream is still held, and after its release every
       idle entry must be removed within the aging bounds and reported once
   * - ``response_hold_removals``
     - 40 idle entries of one tenant at ``AGE_LIMIT`` 1 while the response
       stream is held with 20 INSERTs of another tenant waiting: every idle
       entry must be removed and reported within two sweeps at
       ``SWEEP_INTERVAL`` 4 (with the harness's 1,024 cycles and 64 a removal)
   * - ``aging_bounds``
     - every tenant with its own ``AGE_LIMIT`` from 0 to 3, some keys hit
       every half sweep, the bounds checked for every entry
   * - ``weights_zero_sweep_floor``
     - ``WEIGHTS`` 0 and ``SWEEP_INTERVAL`` 1 at 90% fill, every tenant
       with ``AGE_LIMIT`` 2 or 3, random commands and lookups for three
       sweeps: a weight of zero must count as one and the sweep must run at
       the floor of four cycles a slot, with every commit, removal and
       removal time checked against the model
   * - ``aging_marks_race``
     - 90% full, ``WEIGHTS`` 1 and 1, ``SWEEP_INTERVAL`` 4, half of the
       entries looked up in turn while DELETE and INSERT pairs on the other
       half stay backlogged, for three sweeps: hits that lose the age RAM
       write port wait as marks, and sweeper visits meet them
   * - ``aging_moved_marked``
     - 90% full, ``AGE_LIMIT`` 2, ``SWEEP_INTERVAL`` 4: for two sweeps,
       INSERTs whose first copy leaves a slot of the way the sweeper is on,
       each while the moved key is looked up in every other slot, so that
       a hit mark that meets a visit's write still waits in the mark buffer
       when the copy arrives; three more sweeps then hold every moved key
       to the aging bounds
   * - ``reg_reset_values``
     - every register of every tenant, the counters and matrix rows after
       reset, unlisted and misaligned addresses
   * - ``reg_access``
     - RW fields with reserved bits, PSLVERR for read-only registers,
       unlisted addresses, PSTRB other than 1111, QUOTA sums above ``B``
       and matrix writes with a tenant enabled, ``CREDIT_OVERFLOW``,
       ``FULL`` and (small build) ``BAD_TENANT`` with ``ERR_TENANT``,
       ``IRQ_MASK``, ``irq_o`` and write-1-to-clear
   * - ``reg_error_timing``
     - no ``CREDIT_OVERFLOW`` at exactly 65,535, a ``CREDIT_OVERFLOW`` that
       arrives in the first access cycle of its clear stays set, and (small
       build) ``BAD_TENANT`` and ``CREDIT_OVERFLOW`` in one cycle record the
       tenant of the lower bit in ``ERR_TENANT``
   * - ``reg_counters``
     - every 48-bit counter against the model after moves of every depth,
       FULL, and phases of random commands and of random lookups (``PASSES`` as a lower bound, since replays
       count), the LO/HI holding register, ``STAT_CLEAR`` and
       ``GLOBAL_STAT_CLEAR``
   * - ``reset_mid_traffic``
     - reset at a random cycle under traffic with aging, three times: the
       registers, counters and table are back to their reset state
   * - ``first_cycle_access``
     - lookups, commands, credits and an APB read offered from the first
       cycle after reset; nothing is taken before initialization is done
   * - ``apb_reset_edge``
     - a read of a written register, a write, and a read that answers
       PSLVERR, each with ``rst_ni`` falling between the edges of the cycle in
       which PREADY is high: PREADY, PSLVERR and PRDATA must keep their values
       until the rising edge and be low, low and zero from it through the
       reset. The requester is not reset, and its next access starts in the
       first cycle after the reset (twice) or inside it (once) and must be
       answered with the reset state once the block is ready

Performance targets
-------------------

Each target is measured in both builds, printed beside its target and
fails its test when missed.

.. list-table::
   :header-rows: 1

   * - test
     - measured
     - target
   * - ``perf_lookup_rate``
     - lookups per cycle over 100,000 cycles, every tenant in turn, all
       hits, with sweeping off and then at ``SWEEP_INTERVAL`` 64
     - 1, and 1 - 1/64
   * - ``perf_latency``
     - request handshake to result TVALID for 200 lookups on an idle block
     - at most 12 cycles
   * - ``f2_fill_one_tenant``, ``f2_fill_all_tenants``
     - finding F2: slots taken before the first FULL with random matrices
       and keys
     - at least 95%
   * - ``perf_insert_rate``
     - cycles per INSERT of new random keys, no lookups, from empty to 80%
       full
     - at most 16
   * - ``perf_lookup_share``
     - fall of the lookup rate over 50,000 cycles when DELETE and INSERT
       commands are kept backlogged, against the same run without commands
     - at most ``CMD_WEIGHT / (LOOKUP_WEIGHT + CMD_WEIGHT)``, 1/16 at reset
   * - ``cmd_weight_share``
     - commands and lookups per cycle, every tenant's lookups and UPDATEs of
       absent keys (one pass each) kept backlogged, over at least 20,000
       cycles and 80 rounds of the weights, at ``WEIGHTS`` 8/8, 16/17, 64/64,
       128/128, 200/200 and 255/255, and the UPDATEs alone
     - commands at ``CMD_WEIGHT / (LOOKUP_WEIGHT + CMD_WEIGHT)``, or at their
       rate alone where that is lower, and lookups at the rest of the slots,
       each within 5%

Cover points
------------

Every run prints a line ``cover:`` with the responses by status, the
INSERTs answered OK by number of moves, the lookup results by status, the
events, the cycles each output stream was held, the lookups of tenants of
``T`` and above, the resets and the commits that straddled a tenant
configuration write. The same counts are written into each test's
coverage data as user points, one per name in ``dv/flow/tb/cover_points.txt``,
and the coverage gate fails when one of them stays at zero over the merged
runs of both builds. The points below must be reached, and the figures are
those of the small build on the fixed seeds.

.. list-table::
   :header-rows: 1

   * - cover point
     - reached by
   * - each of the seven command statuses
     - ``cmd_status`` (all seven), ``random_traffic`` (all but QUOTA),
       ``tenant_entry_limit`` (QUOTA)
   * - INSERTs with 0, 1, 2, 3, 4 and 5 moves, and FULL
     - ``move_chains`` and ``commit_search_tail`` (each depth), ``f2_fill_*``
       (12 and 16 INSERTs with five moves before the first FULL)
   * - FULL, moves and removals in one run
     - ``f5_random_aging_placement`` (6 FULL, 33 five-move INSERTs and 237
       removals)
   * - a removal and a command on one slot, in both orders
     - ``commit_slot_reuse`` (18 removals first, the rest DELETE first),
       ``commit_after_removal`` (19 EXISTS, 39 removals),
       ``commit_removal_race`` (removal ahead of a queued INSERT)
   * - event stream held full
     - ``aging_event_stall`` (24,829 stall cycles, 300 events)
   * - result and response TREADY low, credits given one to three at a time
     - ``random_traffic`` (24,077 and 9,154 stall cycles)
   * - lookups of tenants of ``T`` and above
     - ``random_traffic`` and ``f5_random_aging_placement`` (small build)
   * - reset under traffic and transfers offered in the first cycle after
       reset
     - ``reset_mid_traffic`` (three resets), ``first_cycle_access`` (two)
   * - a command committing across a tenant configuration write
     - ``f3_matrix_write_refused`` (10)
   * - credit counter saturation
     - ``reg_access``

Code coverage
-------------

The harness is built with line and user coverage, and every run of
``make flow-tb-test`` leaves one data file per test and build in
``build/flow/harness/BUILD/cov/``. ``make flow-coverage-gate`` merges them
and counts the lines and branches of ``rtl/flow/*.sv`` and of the common
blocks the flow table instantiates (``swl_reset_sync``, ``swl_rr_arb``,
``swl_fifo``, ``swl_skid``, ``swl_free_list``, ``swl_ram_1rw`` and
``swl_ram_1r1w``). Lines of the testbench top and of the LPM engine are
not counted. The gate fails below 90% of lines or of branches, when an
exclusion matches a point that a test reaches, and when a test plan cover
point is missed. The RTL of the flow table holds no ``SWL_COVER``
properties of its own.

Every exclusion is listed with its reason in
``dv/flow/coverage_exclusions.txt``:

.. list-table::
   :header-rows: 1

   * - line
     - reason
   * - ``flow_cfg`` in ``swl_flow_pkg``
     - constant function, evaluated only at elaboration
   * - ``default`` of the opcode case in ``swl_flow_cmd``
     - OpBad is answered ahead of the case, so only the three named
       opcodes reach it
   * - ``default`` of the stage case in ``swl_flow_age_sweep``
     - the two-bit stage register has four states, each with its own item
   * - ``default`` of the tenant write case in ``swl_flow_regs``
     - only aligned offsets up to 0x14 decode as tenant registers, and the
       two above 0x0C are read-only

With the list above, the merged data of both builds and all 38 tests gives:

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - lines
     - 100.00% (865 of 865)
     - 90%
   * - branches
     - 99.12% (788 of 795)
     - 90%
   * - test plan cover points
     - 23 of 23
     - all

The branches left are not excluded, because the gate excludes by line and
each of them shares its line with a branch that is taken. They fall in
three groups:

* the clamps of a zero weight and of a sweep interval below four in
  ``swl_flow_admission`` and ``swl_flow_age_sweep``, which never see those
  values because the register block clamps them first (``weights_zero_sweep_floor``
  covers the register block's own clamps);
* the simulation-only X of a read that collides with a write, in the
  three ``swl_ram_1r1w`` instances, which no flow table user issues;
* the failing side of ``slots_unique``, which only the ``OneEntryPerSlot``
  assertion uses.

A move that copies a slot whose hit mark is still pending (``AgeCopy``
with a marked source in ``swl_flow_age``) was missed until
``aging_moved_marked`` came. It takes that branch in both builds, and the
merged data shows it taken, so ``swl_flow_age`` has no branch left. The
top-level test checks the outcome only through the aging bounds. The age
unit testbench, whose runs are not part of this gate, checks the entry
written. Its ``copy_marked`` run drives a mark of a slot on the
sweeper's way in the cycle a visit reads, so the mark loses the port to the
visit's write and is buffered, and a copy of that slot in the next cycle.
Every copy that meets a buffered mark must write the mark itself (valid,
tenant, hit, age 0, parity 0), and the run fails below 100 such copies. On
seed 7 it makes 7,492 of them in the small build and 32,263 in the large,
and every unit run now prints its count. The other runs with moves
reach 39 to 461 such copies in the small build, so the unit testbench met
this branch before, uncounted, and the sweeper visits that followed were
checked against its model.
A line coverage build of the unit testbench, made by hand for this check
and not a make target, showed the branch taken 7,492 times in
``copy_marked`` of the small build.

Results
-------

The tests were run on the merged tree with every unit in place (main at
"Flow table microarchitecture document"), with ``make flow-tb-test
FLOW_JOBS=2``: all 66 runs (33 tests in two builds) pass, on the fixed
seeds and again on seeds 1 and 2. Placement, moves, FULL, statuses,
events, lookup results and registers match the model in every run. One
design fault was found and fixed on the way: a command's response was
handed over before its writes had entered the pipeline, so a lookup
accepted after the response could still see the table from before the
command (in ``move_chains`` lookups of a new key accepted up to 24 cycles
after its INSERT's response missed). ``make flow-model-test`` passes all
132 checks.

With ``weights_zero_sweep_floor`` and ``aging_marks_race`` added, all 70
runs (35 tests in two builds) pass on the fixed seeds, and their data gives the coverage figures
above.

.. list-table::
   :header-rows: 1

   * - figure
     - large
     - small
     - target
   * - lookups per cycle, sweeping off (``perf_lookup_rate``)
     - 1.00000
     - 1.00000
     - 1
   * - lookups per cycle, ``SWEEP_INTERVAL`` 64 (``perf_lookup_rate``)
     - 1.00000
     - 1.00000
     - 0.98438
   * - lookups per cycle, one key hit every cycle, ``SWEEP_INTERVAL`` 4
       (``f1_hot_key_aging``)
     - 0.9988
     - 0.9952
     - 0.75
   * - request handshake to result TVALID (``perf_latency``)
     - 10 cycles
     - 10 cycles
     - 12 cycles
   * - fill before the first FULL, one tenant (``f2_fill_one_tenant``)
     - 96.78%
     - 96.53%
     - 95%
   * - fill before the first FULL, all tenants (``f2_fill_all_tenants``)
     - 96.06%
     - 96.44%
     - 95%
   * - cycles per INSERT, 0% to 80% full (``perf_insert_rate``)
     - 2.72
     - 2.78
     - 16
   * - fall of the lookup rate with commands backlogged
       (``perf_lookup_share``)
     - 0.0625
     - 0.0625
     - 0.0625

The lookup rate with commands backlogged falls by exactly the update share,
so that target is met with no margin.

With ``tenant_quota_edge`` and ``move_zero_slot`` added, ``make
flow-tb-test FLOW_JOBS=2`` passes all 74 runs (37 tests in two builds) on
the fixed seeds, and ``make flow-coverage-gate`` on their data gives
100.00% of lines and 98.62% of branches, as before. ``aging_moved_marked``
came after that run. It passes in both builds with ``make flow-test-one``
(521 moves from the sweeper's way in the small build and 2,076 in the
large), and ``make flow-coverage-gate`` over its data and that of the 74
runs gives the figures above.

After the sweeper's removal decision was restructured for timing (commit
7ec997c, see Timing changes in the flow table microarchitecture document),
``make flow-unit-test FLOW_UNIT_BENCHES=age FLOW_JOBS=2`` with the age
unit's 22 runs and ``make flow-tb-test FLOW_JOBS=2`` with all 79 runs (38 in
each product build and three in the reduced build) passed on that commit.
The mark buffer proof, which holds the whole age unit, passed in 29 s on the
same RTL, run alone through its own rule of ``make flow-formal``. The old
and new sweeper were also proved equivalent in Yosys (``equiv_make``,
``equiv_simple`` and ``equiv_induct``) in all three builds, by hand and not
by a make target. The other unit testbenches and proofs were not run again,
since the change is inside the age unit.

On the landed tree, ``.ci/run`` ran every unit testbench and all 79
top-level runs of the flow table, and ``make flow-coverage-gate`` gave
100.00% of lines (885), 98.67% of branches (816 of 827) and 23 of 23 test
plan cover points. The sweeper's default stage moved 16 lines with that
change, so its line exclusion was moved with it.

Second simulator
~~~~~~~~~~~~~~~~

``make flow-test-sim`` builds the same harness in the second simulator and
runs the whole top-level list in the large and small builds, against the
flow table's own known-failure list. The reduced build is not part of the
target. Each harness is built with ``FLOW_JOBS`` jobs and as many tests run
at a time, and we ran it with ``make flow-test-sim FLOW_JOBS=2`` on a
machine shared with other work.

On commit a2d5d69, with the slot split and stream changes of this release
and before the four newest tests, all 84 runs (42 tests in two builds)
passed, none of them as a known failure, in 5 minutes 45 seconds with
harness builds on a loaded machine. The check counts and figures were not
compared with the first simulator's. On commit 5d1936e, which holds the
sweeper change above, all 76 runs (38
tests in two builds) passed, none of them as a known failure, so the
known-failure list stays empty. The target took 3 minutes 39 seconds,
harness builds included. Every figure of the performance tests, of
``f1_hot_key_aging`` and of the two ``f2_fill_*`` tests is the same as the
first simulator's in the table above, in both builds. The check counts of
the two simulators were not compared test by test.

An earlier run on commit b9caa9b, before the sweeper change, also passed
all 76 runs, in 7 minutes 40 seconds on a busier machine. Its check counts
and figures are the same as those of the run on 5d1936e in every test.

The second simulator warns 40 times in each build that a loop index is
wider than the range it selects (in the H3 hash of ``swl_flow_pkg``,
``swl_rr_arb``, ``swl_free_list`` and ``swl_flow_admission``). They mark a
difference between the two simulators that can only show for an index
outside the range. We have not looked into them further, because every
result agrees with the first simulator's.

Formal proofs
-------------

``make flow-formal`` proves properties of completion, admission, the age
unit's hit-mark buffer and the command engine with SymbiYosys at small
sizes, then runs the same properties as concurrent assertions on random
traffic in Verilator and in the second simulator (``dv/flow/formal/sim``,
seed 11, 100,000 cycles). The make fails unless every proof ends in PASS and
both simulations pass. The proofs run completion with two tenants and 32
result entries, and with 8 for its unbounded order proof, admission with two
tenants and 8 entries, the age unit with two tenants, 16 slots per way and
its 16-entry mark buffer, and the command engine with two tenants. The bench
runs completion at that size and in the small build, admission in the small
build, and the age unit and the command engine at the proof sizes.

Completion is checked by tracking one result, chosen freely by the prover,
together with the number of results of its tenant still ahead of it. The
result must be the next of its tenant to leave once that number is zero,
with its tag, status and action, so results of a tenant leave in arrival
order and each leaves exactly once. The other completion properties are
that TVALID and TDATA are held until TREADY, no result is sent with zero
credits, the credit counters follow the rule of the interface
specification, each release pulse is a handshake, and a tenant with a
result, a credit and TREADY high sends within ``2T + 4`` cycles (a refill
round, two cycles for the result RAM, an output round and the skid).

The order properties are also proved unbounded, by k-induction, with 8
result entries. That is small enough for the proof and still lets a tenant's
list hold up to five results behind its full front. At that size the buffer
is full 10 cycles after reset and full again, after a send from a full
buffer, at cycle 12 (the ``fill`` cover of the same model). Two reductions
keep the proof small, and neither hides a fault in order:

* The properties see only the lowest tag bit of each result, which the
  prover chooses freely. Completion moves tag, status and action without
  looking at them, so a result that leaves out of turn shows up when the
  tracked one carries a 1 and the others a 0. The other payload bits are
  checked by the bounded proof at 32 entries.
* The credit check that lets a tenant's front head go out is cut to a free
  input, so any tenant can be let through or held back in any cycle. This
  covers every credit state, and the credit properties have their own
  unbounded proof.

The induction holds with these invariants of the proof harness, each
asserted and so also proved:

.. list-table::
   :header-rows: 1

   * - invariant
     - meaning
   * - ``EntryOnePlace``
     - every result entry is in exactly one place: free in the free list's
       bitmap, in its output queue, or at one position of one tenant's
       list, counted by walking the links from the head
   * - ``ListTail``
     - a list of ``n`` results reaches its tail after ``n - 1`` links
   * - ``FrontShape``
     - each front holds its results from the read pointer on, the write
       pointer follows them, and a refill still landing is the last of them
   * - ``SkidShape``
     - the skid's spare is used only behind a valid output, and both carry
       a tenant in range
   * - ``HeldCounted``
     - a tenant's results inside the unit are those in its list, its front
       and the skid
   * - ``EntryReady``
     - the free list's output queue is empty only after reset, with no
       entry free, or with the one free entry just released by a refill
       whose result is still landing, so an arrival that needs an entry
       finds one
   * - ``TrackedPlace``
     - the tracked result sits at the place that the count of results ahead
       of it gives (skid, front, landing refill or list position), with its
       tag bit

Admission tracks one accepted lookup in the same way, so lookups of a
tenant leave for the pipeline in the order they were accepted. The quota
settings change as the register file allows: one tenant's ``QUOTA`` pair at
a time, refused when the sum over tenants of ``max(G, in_use)`` with the new
``G`` exceeds ``B``, and seen by admission a cycle after that check. The
weights may change in any cycle. Under these settings admission keeps the
buffer total within ``B``, charges a lookup only when the quota rule holds
on the counters and settings of its cycle and fewer than ``B`` entries are
in use, and reports ``shared_in_use`` two cycles after the last change.
Each tenant's limit ``G + S`` and the shared pool are checked while the
quotas have not changed since reset, because a lowered quota leaves a
tenant above its new limit until its results drain. The slot properties
are a command slot within the largest lookup weight since the last command
slot plus one cycle, counted again after each quota change, no write slot
in a drain cycle, and no lookup slot from a drain cycle.

The mark buffer is proved inside the whole age unit. Table requests are
free, except that the request slot seven cycles after a drain request is
empty (one cycle in admission, two in the hash, four in the table), and the
sweeper runs at intervals up to 7 and is turned on and off freely. The
buffer never overflows, holds at most one entry per slot, and lets a mark go
only by a drain write with the mark's slot and tenant, the sweeper's visit,
a copy or a write age operation to its slot. A mark leaves by the 16th
cycle in which its way's write port is free after the last entry of that
way was added, which is the bound the design document derives. An auxiliary
property, that the entries of the same way below the mark and those free
cycles add up to fewer than 16, makes the bound inductive.

The command engine gets its pass results one cycle after admission takes
each pass, in order, with the candidate index of way ``w`` equal to the two
low key bits XOR ``w`` and with free table contents. Keys are cut to three
bits, tags to three and actions to one, and the search RAMs read free data.
Removals are held until taken, name one of the four lowest indices and
carry a ``write_seq`` no later than the writes admission has taken and no
earlier than the last removal's, and the event
FIFO of four entries is filled only by the engine, from a fill level that is
free at reset, so that a full FIFO is reached within the depth. The
properties are:

* one commit at a time, each starting only when every write of the one
  before has entered the skid and the search is idle;
* every commit takes the next sequence number;
* responses leave in command order (one tracked command with the responses
  owed ahead of it), and the responses and the events each leave in rising
  sequence order;
* a response or event leaves only once admission has taken every write up
  to its commit's last, and no write of its commit follows it;
* a command commits only on a pass made after the last write to one of its
  candidates, so a pass that a later write hit is made again;
* a removal does not commit once a write numbered above its ``write_seq``
  has hit its slot, so such a removal is dropped;
* a command or a removal commits in every cycle in which either can, each
  judged by its own output space only, so a full response FIFO never stops
  removals and a full event FIFO never stops commands;
* when both can, the side that went first the last time both could does not
  go first again.

.. list-table::
   :header-rows: 1

   * - proof
     - properties
     - kind
     - time
     - planted faults
   * - ``marks_prove``
     - mark buffer: size, slots, how a mark leaves and its bound
     - unbounded (k-induction, depth 4)
     - 20 s
     - pf01, pf02
   * - ``cmd_bmc``
     - all of the command engine
     - bounded, 10 cycles
     - 56 s
     - pf08, pf09, pf10, pf13, pf17 to pf20
   * - ``completion_credits``
     - stream hold, credits, releases
     - unbounded (PDR)
     - 4 s
     - pf07
   * - ``completion_bmc``
     - all of completion, order and progress included, 32 entries
     - bounded, 11 cycles
     - 67 s
     - pf06
   * - ``completion_order``
     - order, loss and duplication, 8 entries, one tag bit, credits free
     - unbounded (k-induction, depth 2)
     - 25 s
     - pf14, pf15
   * - ``completion_fill``
     - cover of the order model: full buffer, then refilled
     - cover, reached at cycles 10 and 12
     - 2 s
     - none (a cover)
   * - ``admission_slots``
     - slot split and drain cycles, weights up to 3, except that a command
       turn keeps its weight in slots through gaps of the engine's stream
     - unbounded (PDR)
     - 11 s
     - pf04
   * - ``admission_quota``
     - quotas, slot split and drain cycles, any weight, and the command turn
       kept through gaps (``CmdTurnKept``), which PDR did not close in 30
       minutes
     - bounded, 16 cycles
     - 13 s
     - pf03, pf21, pf22
   * - ``admission_order``
     - all of admission, lookup order included, keys of 4 bits
     - bounded, 12 cycles
     - 37 s
     - pf05

The times are from the ``make flow-formal`` of this release's CI run, with
two proofs at a time beside the other checks. The PDR proofs run as
``abc pdr -l``, which takes back the time-driven schedule that SymbiYosys
gives ABC's PDR, because with it one model took from 9 s to more than 15
minutes from run to run. The quota properties with changing quotas are also
proved unbounded by PDR with weights up to 3 (task ``quotapdr`` of the
admission proof), which took 717 s once by hand and is not part of the
target. With the quotas changing, the quota bound fell from 20 to 16 cycles
to keep the target's time.

Several properties remain bounded. At 32 entries, completion's order with
every payload bit and its progress bound are proved to 11 cycles only, which
does not fill the buffer (that takes 34 cycles), and PDR did not finish them
within 10 minutes. The unbounded order proof holds at 8 entries, with one
tag bit and free credit checks. At 16 entries the same induction did not
finish within 15 minutes, run by hand. A fault that corrupts the other
payload bits, or one that needs more than 8 entries, is therefore left to
the bounded proof and the benches, and the stream, release and progress
properties are not proved at 8 entries. Without the invariants, ABC's BMC on
the order model reaches 13 cycles in 158 s (task ``orderbmc``), the
thirteenth alone taking 123 s, and PDR did not finish in 6 minutes, with or
without them. With them, the induction closes with the SMT engine on
Bitwuzla, while Yices did not finish it in 10 minutes. The command engine is
bounded at 10 cycles because each further cycle costs minutes with Boolector
and Yices. Ten cycles carry a command or a removal from its arrival to its
response or event, and a second command whose pass the first one's write
makes stale, as the planted faults below show. A cuckoo search with moves
takes longer, so the search and its commit are not covered by the proof, and
the bench, which keeps no table, ends every search with FULL. Admission
moves a key without looking at it, so the lookup order proof limits keys to
4 bits, which is enough to tell the lookups apart.

Each proof fails on a deliberate test bug. ``make flow-formal-faults``
applies each row of ``dv/flow/formal/faults.tsv`` to a copy of the tree,
never to the product, and expects its proof to fail, with a counterexample
or, for k-induction, with an induction step that no longer holds. Every
row fails its proof. The outcomes and times below are from one run of
``make flow-formal-faults`` with two faults at a time, on the proofs with
PDR as ``abc pdr -l``, which took 6 minutes in all while another full
``make ci`` ran on the same machine. Each time is the elapsed clock time
that SymbiYosys gives for the fault's proof:

.. list-table::
   :header-rows: 1

   * - fault
     - deliberate test bug
     - proof
     - outcome
     - time
   * - pf01
     - a mark of a buffered slot takes a second entry
     - ``marks_prove``
     - induction fails on ``OneEntryPerSlot``, no trace
     - 3 s
   * - pf02
     - way 0 never drains
     - ``marks_prove``
     - induction fails on ``LeavesWithinFree`` and ``LowerWithinFree``, no
       trace
     - 4 s
   * - pf11
     - as pf01
     - ``marks_bmc4``
     - ``OneEntryPerSlot`` fails at cycle 16
     - 10 s
   * - pf12
     - as pf02
     - ``marks_bmc4``
     - ``LeavesWithinFree`` and ``LowerWithinFree`` fail at cycle 28
     - 47 s
   * - pf03
     - no limit on the total, so a charge that races a ``QUOTA`` write
       overfills the buffer
     - ``admission_quota``
     - ``BufferNeverOver`` and ``ChargeWithinRule`` fail at cycle 15
     - 28 s
   * - pf04
     - a write slot goes in a drain cycle
     - ``admission_slots``
     - ``NoWriteInDrain`` fails at cycle 2
     - 5 s
   * - pf05
     - every lookup takes the tag of tenant 0's queue head
     - ``admission_order``
     - ``LookupInOrder`` fails at cycle 5
     - 10 s
   * - pf21
     - a gap in the engine's slot stream ends the command turn
     - ``admission_quota``
     - ``CmdTurnKept`` fails at cycle 7
     - 5 s
   * - pf22
     - a turn ends one slot early
     - ``admission_quota``
     - ``CmdTurnKept`` fails at cycle 6
     - 6 s
   * - pf06
     - an arrival goes straight to the front while its list holds results
     - ``completion_bmc``
     - ``TrackedInOrder`` fails at cycle 10
     - 80 s
   * - pf14
     - the free list takes the bit to hand out from its lowest group
       whatever the group, so it hands out an entry of the upper half twice
     - ``completion_order``
     - induction fails on ``EntryOnePlace``, no trace
     - 3 s
   * - pf15
     - an arrival that meets the refill of its list's only entry does not
       become the head
     - ``completion_order``
     - induction fails on ``EntryOnePlace`` and ``ListTail``, no trace
     - 4 s
   * - pf16
     - as pf15
     - ``completion_orderbmc``
     - ``TrackedInOrder`` fails at cycle 10
     - 11 s
   * - pf07
     - a credit transfer and a send in one cycle keep the credit
     - ``completion_credits``
     - ``CreditsMatch`` fails at cycle 5
     - 7 s
   * - pf08
     - a commit starts while the last one's write waits in the outbox
     - ``cmd_bmc``
     - ``CommitQuiet`` fails at cycle 8
     - 59 s
   * - pf09
     - a response leaves before admission takes its write
     - ``cmd_bmc``
     - ``LeavesAfterWrites`` fails at cycle 8
     - 71 s
   * - pf10
     - a write to a held removal's slot does not drop it
     - ``cmd_bmc``
     - ``RemovalDropped`` fails at cycle 9
     - 96 s
   * - pf13
     - a write to a candidate of a held pass leaves the pass held
     - ``cmd_bmc``
     - ``CommitFresh`` fails at cycle 9
     - 79 s
   * - pf17
     - a removal that waits for its pass or for event space holds the turn
       against commands
     - ``cmd_bmc``
     - ``CommitWhenAble`` fails at cycle 4
     - 40 s
   * - pf18
     - a head command that cannot commit, for want of response space, holds
       the turn against the removal
     - ``cmd_bmc``
     - ``CommitWhenAble`` fails at cycle 7
     - 49 s
   * - pf19
     - the turn never passes to the removal
     - ``cmd_bmc``
     - ``RemovalTurn`` fails at cycle 8
     - 49 s
   * - pf20
     - a removal that has its pass but waits for event space holds the turn
       against commands
     - ``cmd_bmc``
     - ``CommitWhenAble`` fails at cycle 7
     - 36 s

The base case of the mark buffer's k-induction ends before the 16 cycles of
the age RAMs' initialization, so a fault there fails the induction step
without a trace. Task ``bmc4`` of the mark buffer proof runs the age unit
with 4 slots per way for 30 cycles and gives the traces. It passes on the
unchanged design in 33 s and is not part of ``make flow-formal``.

The base case of completion's order proof covers two cycles, so its faults
also fail the induction step without a trace. Task ``orderbmc`` of the
completion proof checks the same model without the invariants to 13 cycles
and gives the trace for pf15 (row pf16). It passes on the unchanged design
in 158 s, run by hand with ``sby completion.sby orderbmc``, and is not part
of ``make flow-formal``. pf14 lies in the upper half of the free list's
bitmap, which the bounded proof at 32 entries cannot reach, because the free
list loads one entry a cycle and 11 cycles use fewer than 16. A bounded run
of the order model by hand found no trace for pf14 within 12 cycles, since
the sixth entry handed out repeats the fifth, and the result it overwrote
must then reach the output.

The proofs found one weakness, which is not a fault against the interface
specification. A ``QUOTA`` change blocks lookups for two cycles and they keep
their turn from the command side. No side sends meanwhile, so the lookup
turn starts afresh with its full weight, and a command slot can wait up to
about twice the lookup weight plus two cycles after each change. Writes
every two cycles would hold back both sides. The slot proofs count the wait
again from the end of each quota block for this reason.

Mutation testing
----------------

``make flow-mutants`` applies each row of ``dv/flow/mutants/mutants.tsv``,
a deliberate one-line fault, to a copy of the tree and runs the top-level
test or unit run named in the row. A row is killed when that test fails,
and a build error or a wall-clock time-out is not a kill. A test that gives
up on its own cycle limit (``timed out after N cycles``) does fail, so it
kills. A row that survives its test and has a proof in
``dv/flow/mutants/proofs`` is then checked with SymbiYosys. The miter runs
the unit against its mutated copy from a common reset, with the flops
without reset equal at the start, and asserts equal outputs in every cycle
together with enough equal state for k-induction to close. Every input of
the unit must be an input of the miter, because an open port is free in
each copy on its own. Each proof runs ``check -assert`` after elaboration,
so an open port stops it with an error. A proof that does not pass leaves
the row a survivor. m01 and m30 are waived in
``dv/flow/mutants/waivers.tsv``, each with its reason, and
``dv/flow/mutants/known.tsv`` lists no survivor.

The table has 31 rows from two draws. The first drew m01 to m30 with seed
20261220. The flow admission's deficit change (commit 349b68b) removed the
slots-left count, so the line of m03 is gone, and m03 is marked ``line
gone`` in the removed column and no longer counts. One row, m31, was then
drawn from ``rtl/flow/*.sv`` with seed 20261222 (``draw.py --append --count
1``), a datapath row because 15 of the 29 counting rows were in control
logic. It names ``apb_reset_edge``, whose accesses start in and right after a
reset. 30 rows count.

The table was last run whole on the RTL of commit a2d5d69, where every
counting row is at its line with the same text. ``make flow-mutants
MUTANTS_JOBS=2`` took 567 s with a load average of 22 to 27 on the eight
cores, because other builds shared the machine. It gave 25 killed, 3 proved
equivalent (m05, m13 and m31) and 2 waived, with no survivor and one row
removed (m03).

An earlier whole run, on the RTL of commit 68dc8ed, left m05 a survivor. Its
proof had passed before the age RAM write timing change, which gave the
sweeper three more input ports for the older write (``older_we_i``,
``older_index_i`` and ``older_data_i``). The miter left them open, so each
copy saw its own free values, and the base case failed at step 3 for that
reason alone. With the ports driven by the miter the proof passes, and it
still fails on a copy with the m06 fault, which the tests catch.

.. list-table::
   :header-rows: 1

   * - row
     - test
     - result
     - run
   * - m01
     - ``reg_counters``
     - waived
     - 2.4 s
   * - m02
     - ``tenant_quota_edge``
     - killed, 41 lookups enter where 40 may
     - 0.7 s
   * - m03
     - ``perf_lookup_share``
     - removed, line gone
     - not run
   * - m04
     - ``f1_hot_key_aging``
     - killed, ``PendingBounded`` of the marks fails
     - 2.5 s
   * - m05
     - ``aging_bounds``
     - proved equivalent, proof ``m05``
     - 4.4 s, proof 1 s
   * - m06
     - ``aging_bounds``
     - killed, an entry hit within the interval is removed
     - 4.1 s
   * - m07
     - ``random_traffic``
     - killed, ``TenantInRange`` of the hash fails
     - 13.0 s
   * - m08
     - ``random_traffic``
     - killed, a response with no command outstanding
     - 11.5 s
   * - m09
     - ``f3_matrix_write_refused``
     - killed, PSLVERR on a write that the test expects to be taken
     - 6.0 s
   * - m10
     - ``move_zero_slot``
     - killed, the level-1 INSERT answers FULL
     - 0.3 s
   * - m11
     - ``move_chains_random``
     - killed, the table never fills within the test's cycle limit
     - 25.0 s
   * - m12
     - ``move_chains_random``
     - killed, ``ResponseRoom`` of the command engine fails
     - 22.1 s
   * - m13
     - ``move_chains_random``
     - proved equivalent, proof ``m13``
     - 3.2 s, proof 27 s
   * - m14
     - ``move_chains_random``
     - killed, the table never fills within the test's cycle limit
     - 30.4 s
   * - m15
     - ``move_chains_random``
     - killed, an INSERT is placed at the wrong way and index
     - 1.2 s
   * - m16
     - ``move_chains_random``
     - killed, a lookup misses a key that is held
     - 2.0 s
   * - m17
     - ``f4_moved_idle_aging``
     - killed, a moved idle entry is not removed
     - 6.5 s
   * - m18
     - ``move_chains_random``
     - killed, an INSERT answers FULL where one move would place it
     - 2.1 s
   * - m19
     - ``tenant_no_credits``
     - killed, a result is offered without a credit
     - 1.0 s
   * - m20
     - completion unit run
     - killed, the overflow tenant differs from the model
     - 1.0 s
   * - m21
     - ``reg_access``
     - killed, PSLVERR on an allowed write
     - 0.2 s
   * - m22
     - ``reg_access``
     - killed, PSLVERR on an allowed write
     - 0.2 s
   * - m23
     - ``reg_access``
     - killed, ``CommitMatchesAnswer`` of the registers fails
     - 0.1 s
   * - m24
     - ``reg_access``
     - killed, ``CommitMatchesAnswer`` of the registers fails
     - 0.2 s
   * - m25
     - ``reg_reset_values``
     - killed, a tenant register reads 0x00000010 after reset, not
       0x00400010
     - 0.2 s
   * - m26
     - ``reg_counters``
     - killed, a counter reads one too high
     - 1.6 s
   * - m27
     - ``reg_counters``
     - killed, a counter's HI half is wrong
     - 1.2 s
   * - m28
     - ``reg_reset_values``
     - killed, a counter's HI word reads 0x0000ffff after reset
     - 0.3 s
   * - m29
     - ``random_traffic``
     - killed, ``MarkOnlyForHit`` of the table fails
     - 4.7 s
   * - m30
     - ``random_traffic``
     - waived
     - 3.3 s
   * - m31
     - ``apb_reset_edge``
     - proved equivalent, proof ``m31``
     - 0.4 s, proof 244 s

The run column gives the wall-clock time of the row's test and, where the
row survived it, of its proof, both on the loaded machine. Every mutant
build took 6 to 35 s, since the runner shares compiled objects through
ccache.

m03 held, while its line was there, because a turn with no slot left and a
turn with one slot left both ended at their next slot, and a cycle without
a slot loaded the quantum, so 0 acted as 1 wherever it was read. Its proof
went with its line. The cancel flag of
m05 is cleared in the data cycle of every visit before the commit can read
it. The group count of
m13 is cleared by every search start and moves only while a search runs,
the only time it is read. In the m13 proof the group RAM, the parent RAM and
the meta FIFO return data that is free but the same in both copies, which is
what two copies with the same contents return for the same inputs, and the
miter asserts that every write, read and push of the two copies agrees.
The write flag of m31 is read only while an access is decoded (the
commit, the answer and the counter read all take the first access cycle),
and the decoded flag is set only by the capture, which loads the write flag
from ``PWRITE`` in the same cycle, so the flag's reset value never reaches
an output, whenever the reset falls, and no test can kill it. The small
build with m31 also passes ``first_cycle_access``, ``reset_mid_traffic``,
the four ``reg_`` tests, ``f3_matrix_write_refused`` and the register
file's unit run, besides ``apb_reset_edge``. Its miter holds the whole register file and
its statistics counters, asserts every flop equal and the write flag equal
while an access is decoded, and closes in one step of k-induction.
Each proof was also run on a copy with a fault that can be seen (a
slots-left reset value of 2, the m06 fault in the sweeper, a search that
starts with a full group count, a decoded flag that leaves reset set), and
each of those fails.

Sign-off
--------

The reduced build is signed off on its layout and netlists. These steps are
outside continuous integration. ``make flow-equivalence`` runs both
equivalence checks and ``make flow-gls`` both simulations.

.. list-table::
   :header-rows: 1

   * - check
     - target
     - passes when
   * - layout (``make flow-pnr``)
     - setup and hold of the routed layout at the WC and BC corners
     - every slack is zero or above, every net is routed and the router's
       DRC finds no violation
   * - synthesized netlist against the RTL (``make flow-equivalence-synth``)
     - whole design, the RAM macros compared at their pins
     - the equivalence checker proves it equivalent within 30 minutes, and
       every clear and preset pin reaches the reset port, a tie cell or the
       reset synchronizer through buffers and inverters alone
   * - routed netlist against the RTL (``make flow-equivalence-routed``)
     - as above, with the routed netlist
     - as above
   * - ``random_traffic`` on the synthesized netlist (``make flow-gls``)
     - the C++ harness and reference model on the netlist, on the test's
       own seed
     - no check fails
   * - start from unknown state (``make flow-gls``)
     - every register and RAM unknown, eight reset cycles with every input
       idle, then 32 cycles sampled mid-cycle
     - the eight control outputs (the TREADY and TVALID of each stream,
       ``credit_ready_o``, ``pready_o`` and ``irq_o``) are never unknown

A time-out or a crash of a step is a failure. The results are:

.. list-table::
   :header-rows: 1

   * - check
     - result
     - measured by
   * - layout of the reduced build, WC corner
     - setup +72.6 ps, hold +61.5 ps
     - ``make flow-pnr`` on 5689b9f
   * - layout of the reduced build, BC corner
     - setup +816.7 ps, hold -0.03 ps, missed at one way RAM macro pin (see
       Layout in the flow table microarchitecture document)
     - ``make flow-pnr`` on 5689b9f
   * - layout of the reduced build, routing
     - every net routed (493,595), no DRC violation
     - ``make flow-pnr`` on 5689b9f
   * - layout of the reduced build with a hold margin of 25 ps and the
       second repair, the third attempt
     - WC setup +485.0 ps, hold +69.8 ps, BC setup +942.1 ps, hold -1.9 ps
       (one macro pin), every net routed (472,516), no DRC violation
     - ``make flow-pnr`` on f35ae10
   * - layout of the reduced build with a hold margin of 35 ps and the
       second repair
     - WC setup +110.4 ps, hold +60.6 ps, BC setup +871.3 ps, hold -0.2 ps
       (one macro pin), every net routed (519,667), no DRC violation
     - ``make flow-pnr`` with ``HOLD_MARGIN_swl_flow`` at 35 ps, on
       5689b9f otherwise
   * - layout of the reduced build with a hold margin of 30 ps and the
       flow's own repairs alone, the first attempt
     - WC setup +136.1 ps, hold +28.1 ps, BC setup +830.3 ps, hold
       -15.6 ps, every net routed (432,383), no DRC violation
     - ``make flow-pnr`` on 7ec997c
   * - layout of the reduced build with a hold margin of 25 ps and the
       flow's own repairs alone, the second attempt
     - WC setup +498.2 ps, hold +23.5 ps, BC setup +940.3 ps, hold -9.8 ps
       (7,754 endpoints short), every net routed (432,391), no DRC
       violation
     - ``make flow-pnr`` on 0b9248c
   * - layout of the small build
     - WC setup -51.2 ps (22 endpoints short), hold +52.4 ps, BC setup
       +798.6 ps, hold -1.8 ps (three endpoints short), every net routed
       (487,708), no DRC violation
     - ``make flow-pnr PNR_BUILD=small`` on f35ae10
   * - layout of the small build with the flow's own repairs alone
     - WC setup +25.3 ps, hold +12.5 ps, BC setup +801.3 ps, hold -19.6 ps
       (4,968 endpoints short), every net routed (448,086), no DRC
       violation
     - ``make flow-pnr PNR_BUILD=small`` on 0b9248c
   * - synthesized netlist against the RTL
     - equivalent, 388 s, 265,126 cells, 72 macros at their pins, clears and
       presets all from the reset port (2), the synchronizer (12,938) or a
       tie cell (12,940)
     - ``make flow-equivalence-synth`` on 7ec997c
   * - routed netlist against the RTL
     - equivalent, 156 s, 485,660 cells without the tap, filler and decap
       cells, clears and presets as above
     - ``make flow-equivalence-routed`` after ``make flow-pnr`` on 5689b9f
   * - routed netlist of the third attempt against the RTL
     - equivalent, 115 s, 464,581 cells without the tap, filler and decap
       cells, clears and presets as above
     - ``make flow-equivalence-routed`` on 2a51064, after ``make flow-pnr``
       on f35ae10
   * - routed netlist of the second attempt against the RTL
     - equivalent, 376 s, 424,456 cells without the tap, filler and decap
       cells, clears and presets as above
     - ``make flow-equivalence-routed`` on 0b9248c, after ``make flow-pnr``
       on the same commit
   * - ``random_traffic`` on the synthesized netlist
     - pass, 144,906 checks, 23 s after a build of 51 s
     - ``make flow-gls`` on 0b9248c
   * - start from unknown state
     - pass, no control output unknown in 32 cycles
     - ``make flow-gls`` on 0b9248c

Hold at the BC corner is the one check that fails in the reduced build,
and it stays open. The third attempt, a second hold repair after global
route with a buffer limit of 50 %, brought it from -9.8 ps at 7,754
endpoints to -1.9 ps at one macro pin, and with the margin raised to 30 ps
the same repair left one path 0.03 ps short, on the write data of the first
RAM macro of way 0. A margin of 35 ps left 0.2 ps on the same macro. In the
small build the second repair (at 25 ps) left hold short by 1.8 ps and made
setup at the WC corner fail on the credit paths. The cause and the runs are
given under Layout in the flow table microarchitecture document.

The routed netlists of the second and third attempts were proved although
their hold is short, because equivalence does not depend on timing. The
synthesized netlist that was proved and the routed netlist of the second
attempt come from the RTL of 7ec997c, and 0b9248c changes only the layout
settings. The layout runs on f35ae10 synthesized the reduced and small
builds again from the RTL of that commit, with the same cell and register
counts, and the routed netlist of the third attempt comes from that
synthesis. Equivalence and the gate-level runs were not done on the small
build.

Known failures
--------------

A failing test stays in the suite and is named, with its reason, in
``dv/flow/tb/known_failures.txt``, and a failing unit run in
``dv/flow/unit/known_failures.txt``. Both lists are empty. The four tests
added with the slot split, stream and APB reset changes (``cmd_weight_share``,
``event_hold_commands``, ``response_hold_removals`` and ``apb_reset_edge``)
failed on the release 1.0 RTL in both builds and pass on this RTL. The
largest, ``cmd_weight_share``, takes about 190,000 cycles and 17 s of
processor time in the large build.

``tenant_quota_edge``, ``move_zero_slot``, ``aging_moved_marked`` and the
``copy_marked`` run found no design fault.
