Design review
=============

The architecture was reviewed before design work began, by reading it with
concrete failing cases: operations that meet on the same state, full queues,
errors and resets in mid-operation, and recomputed budgets. A second reading
of the plan and the requirements added cases 14 to 18. A code review of the
lookup path, once it ran at the top level, added cases 19 to 25, and cases 26
to 30 are counterexamples that the Murphi models of the update ordering found
in the plan before the update engine was written. Case 31 is a fault that
the update throughput test showed once the update engine ran at the top
level.

Cases 32 to 37 come from a review of the closure work: the measures of
the latency and update targets, isolation between tenants, the order of the
isolation checks, the timing figures and the mutation table. Case 38 is a
gap in the architecture's latency budget, listed as a known failure in
release 1.0.

Cases 39 to 43 come from a review of the shared DELETE flips, which worked
concrete cases through the interface specification, the design description
and the Murphi models before the engine was changed.

Cases 44 and 45 come from a review of the DELETE wait limited to nesting
routes and of the spare refusal after a failed command. It worked through
the interface specification and the Murphi models a route replaced by a
covering and by a covered route, a DELETE behind ADDs of both, a DELETE
group with an ADD between its members, a spare after a failed DELETE and an
EPOCH_SWITCH in the middle of a group. Only the spare refusal gave failing
cases. Each of the other cases has a top-level test of its own, listed in
the test plan under Updates.

Cases 46 to 53 come from traffic driven at the ports of release 1.0 against
the requirements' targets and the interface specification, and from a
reading of the constraints and of the latency measure.

Each row gives the failing case, its severity, the fix now in the design, and
the test or run that covers it. A fix that is not in the design yet is marked
"not landed", and one that is in only in part "partly landed". A covering test that still fails is named, with its reason, in
``dv/tb/known_failures.txt`` or ``dv/unit/known_failures.txt``, and the row
calls it a listed known failure.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A context is released while requested reads still wait in the
       scheduler. With a weight-1 tenant and a round of /32 and /24, the /32
       hits and the result leaves before the /24 read issues. The context is
       reused and the /24 read goes out with the new lookup's key.
     - high
     - Every requested read is issued. A context is released only when its
       result was sent and every requested candidate has its final outcome.
     - Top-level test ``arready_hold`` (ARREADY low for over 500 cycles while
       decided lookups have queued reads, then results, read counts and
       context reuse checked). Release checks of the priority select unit
       testbench.
   * - 2
     - Overflow reads wait behind a head that needs a free slot. With four
       slots all holding primaries that return with overflow pointers, the
       head waits for a slot that only the overflow reads can free.
     - high
     - Overflow reads reuse their slot, wait in a per-tenant overflow queue
       served ahead of primaries and never wait for a slot.
     - Top-level test ``slot_exhaustion`` (every bucket linked, the whole
       slot pool in use, cycle watchdog), the scheduler unit testbench's
       ``exhaust`` phase with four slots, and the unbounded proof of the
       DRR, which shows that a hop is granted whenever grants are enabled,
       a hop is ready and no primary can get a tracker slot.
   * - 3
     - Parked overflow slots are unbounded per tenant and cost no beats, so
       one tenant with many false positives and linked buckets takes most of
       the slot pool.
     - high
     - No parking. An overflow read is requested as soon as its primary
       returns, also for a decided lookup, so slots are held only by queued
       or outstanding reads, and every read costs beats.
     - Scheduler unit testbench, ``exhaust`` phase (slots held only by queued
       or outstanding reads). Top-level test ``perf_fairness`` with one
       tenant's filters loaded and its buckets linked, which passes in both
       builds since the fixes of rows 19 and 20.
   * - 4
     - Renumbered lengths test the wrong bank when a switch keeps the filter
       region, and FILTER_WRITE cannot fill a shadow region.
     - high
     - FILTER_WRITE names family, bank and word in either configuration
       bank's region. A switch that keeps the active region while a slot
       changes length is refused.
     - Top-level tests ``update_epoch_renumber`` (a fresh region filled by
       FILTER_WRITE, then a switch that renumbers the lengths with up to 500
       lookups in flight) and ``update_epoch_refused`` (a switch that
       renumbers lengths in the active region is refused).
   * - 5
     - The latency budget leaves no room for arbitration. A tenant under its
       share that lost its deficit waits for the DRR pointer.
     - high
     - Fixed path of 10 + 7 cycles (row 38). A participant returning from idle is
       served first for its current round and may borrow up to ``B_MAX``
       reads of deficit.
     - Top-level test ``latency`` (10 and 7 cycles measured, both builds).
       Scheduler unit testbench, ``latency``, ``sparse`` and ``contention``
       phases. Top-level test ``perf_latency`` with every other tenant
       backlogged misses the target in both builds, a listed known failure.
       Most of the excess is the wait of the tenant's reads for the R
       channel, which the block keeps fully loaded. No fix has landed.
   * - 6
     - An EPOCH_SWITCH holding in-order retirement for its whole drain stops
       every tenant's updates behind a tenant out of credits, and a second
       switch during a drain flips back to a bank still in use.
     - high
     - EPOCH_SWITCH retires at the flip, with a per-tenant drain-busy bit and
       an interrupt cause at its end. A second switch while busy is refused.
     - Top-level tests ``update_epoch_credits`` (a switch of a tenant
       without credits while other tenants' commands and lookups complete,
       then a second switch refused as drain busy), ``update_epoch_refused``
       and ``update_errors`` (a second switch that meets a drain).
   * - 7
     - A read torn between the two 32-byte halves pairs a new valid bit with
       a deleted entry and returns the deleted route.
     - medium
     - A DELETE overwrites the entry's length with the unused code after the
       valid-bit write is acknowledged.
     - Top-level test ``update_torn_slot`` (DELETE X then ADD Y into one
       entry, lookups of X reading the entry half before the header half).
   * - 8
     - Raising a guarantee ignores shared contexts in use, so a tenant whose
       guarantee was raised can admit nothing.
     - medium
     - A raise returns PSLVERR unless the new sum of guarantees plus the
       shared contexts in use is at most ``C`` (see also row 18).
     - Top-level tests ``credit_quota`` and ``registers``.
   * - 9
     - Refilling a tenant's list head from the two-port RAMs leaves idle AR
       cycles per context, and losing the deficit then breaks fairness.
     - high
     - Each tenant's head and next context with their request vectors are
       kept in flops. A deficit is lost only when the tenant has nothing
       queued.
     - Top-level tests ``throughput`` (one read per cycle in the large
       build) and ``perf_throughput`` (the memory bound at 200 to 400
       cycles). Scheduler unit testbench, ``fairness`` phase with weights 1,
       4 and 16. Top-level test ``quota_changes`` (a weight raised under a
       full backlog).
   * - 10
     - One slot-table read port serves both R returns and overflow issues,
       the small build needs two writes per cycle, and free lists receive
       two releases per cycle.
     - medium
     - Tracker arrays split by writer, overflow requests carry their
       pointer, and free lists take two releases per cycle.
     - ``make synth`` of both builds with the RAM mapping. Top-level tests
       ``random`` and ``throughput`` in the small build with interleaved
       beats.
   * - 11
     - Sixteen update contexts cannot hold one update per 64 lookups once an
       ADD takes three round trips.
     - medium
     - ``U`` is 32 in the large build and 16 in the small one, freed at the
       last write response.
     - Top-level test ``perf_update``, which passes in both builds (rows 31
       and 41).
   * - 12
     - The small build cannot reach 90% of a bound stated in reads, since a
       bucket takes two beats.
     - medium
     - The small build's bound is stated in beats.
     - Top-level test ``perf_throughput`` in the small build.
   * - 13
     - An error on a shorter candidate decided ERROR at once, so the result
       depended on return order.
     - medium
     - An error resolves its candidate. The lookup is decided ERROR only
       when every longer candidate missed.
     - Top-level test ``read_errors`` (errors on shorter and longer
       candidates in both return orders). Priority select unit testbench,
       ``errors`` phase.
   * - 14
     - An ADD of 10.1.2.0/24 followed by a DELETE of 10.1.0.0/16 in another
       bucket run in parallel. A lookup filtered before the ADD's filter word
       is written flags only /16, finds the entry already cleared and returns
       DEFAULT, which was never correct.
     - high
     - A DELETE makes its first write only after its turn and after every
       lookup of its tenant admitted before the turn has been decided. The
       turn is the first cycle in which every earlier command of the same
       tenant has passed its filter step (its filter word written, or none
       to write) and admission has left an empty cycle after the last
       filter write. Commands of other tenants do not hold the turn, because
       a lookup tests only its own tenant's filters and buckets.
     - Top-level tests ``update_longer_add`` and ``update_delete_fence``
       (the ADD's write responses held for 300 cycles, lookups of the key
       every cycle).
   * - 15
     - A DELETE that empties overflow bucket O and a later ADD that takes O
       as its spare under another primary run in parallel. The DELETE's
       late writes destroy the new route.
     - high
     - An ADD writes its spare only after every earlier command of its
       tenant has its last write response. A DELETE that can empty the
       spare's bucket is always of the same tenant, since the spare lies in
       the tenant's window.
     - Top-level test ``update_spare_reuse``.
   * - 16
     - Result credits sent in the first cycle after reset reach counters
       still held in reset and are lost, so the tenant hangs.
     - high
     - The credit port has a ready, low during reset, and a credit counts
       only when valid and ready are both high.
     - Top-level test ``reset_first_cycle`` (a credit transfer offered in the
       first cycle after reset waits for ready and then counts).
   * - 17
     - A lightly loaded tenant served early from idle keeps a negative
       deficit while idle, reaches the borrowing limit after 32 lookups and
       then waits for its normal turn, missing the latency target.
     - medium
     - At every wrap of the DRR pointer each idle participant with a
       negative deficit gains its quantum up to zero, and debts clear when
       no participant is backlogged.
     - Scheduler unit testbench, ``sparse`` phase (a one-read lookup every
       2,000 cycles against 15 backlogged tenants, each issued within 4
       cycles).
   * - 18
     - A guarantee lowered while its contexts are in use lets another
       tenant's raise pass the check, although no free context can meet it.
     - medium
     - The check and the shared pool count, per tenant, the larger of the
       guarantee and the contexts still charged to it.
     - Top-level test ``credit_quota`` (a guarantee lowered below
       ``CHARGED``, then another tenant's raise refused).
   * - 19
     - In the small build the scheduler granted a read every cycle, although
       a read takes two R beats. The backlog moved out of the per-tenant
       lists, where the weights apply, into the memory's R queue and the slot
       pool. The pool ran dry, spare grants went to overflow hops, and read
       beat shares ranged from 0.70 to 1.24 of the weight share.
     - high
     - Grants are paced to the R channel: one beat of grant budget a cycle,
       ``beats_per_bucket`` beats a read, so the small build grants at most
       one read every second cycle.
     - Scheduler unit testbench, which checks in every cycle that the AR
       handshakes stay within one beat a cycle, and the full beat rate in
       its ``fairness`` and ``update`` phases. Top-level tests
       ``perf_fairness`` and ``quota_changes`` in the small build.
   * - 20
     - A spare grant of an overflow hop clamped the deficit at the borrowing
       floor, so hops below the floor were free. A tenant whose primaries
       all hop took more than its weight share.
     - high
     - Every grant is charged. A participant below the floor sends only its
       hops until the pointer repays the debt, and an assertion checks that
       the debt stays within ``(B_MAX + R) x beats_per_bucket`` beats.
     - Scheduler unit testbench, ``hops`` phase (shares with one tenant whose
       every primary hops from a pool of 12 slots) and ``debt`` phase (a
       full round borrowed to the floor whose hops take the deficit below
       it, and the largest debt against its bound).
   * - 21
     - A tenant under its share that came back from idle while other
       participants were also served early waited for their whole early
       rounds, because early grants went to the first of them after the DRR
       pointer.
     - high
     - Participants served early take turns, one read each, and spend a
       reserve of ``7 + beats_per_bucket`` beats that normal grants never
       touch (rows 32 and 38), so
       pacing adds no wait. The first read of a round then waits at most
       ``beats_per_bucket`` cycles for each other participant served early.
     - Scheduler unit testbench, ``contention`` phase (every round of an
       idle tenant reaches ARVALID within four cycles plus that bound).
       Top-level test ``perf_latency``, a listed known failure (row 5).
   * - 22
     - ``perf_latency`` compared each lookup with the time from AR to the
       last R beat seen at the ports. A read that waited in the memory's R
       queue behind the block's own reads counted as memory latency, so the
       test passed while the target was missed.
     - high
     - The test compares with the latency the memory drew for the last
       needed read plus one cycle a beat, and prints the R channel wait as a
       part of the excess.
     - Top-level test ``perf_latency``, whose measure rows 32 and 52
       replace.
   * - 23
     - With a candidate every cycle and ``round_ready`` low for about 20
       cycles, the round queue of priority select overflows, because it
       neither holds every pending round nor holds admission. The scheduler
       keeps ``round_ready`` high, so the top level cannot reach it.
     - medium
     - Further rounds wait in a queue with room for one round per context.
       First rounds that meet a stalled round register wait in a 16-entry
       queue, and once eight of them wait priority select holds
       ``hold_req`` high, which stops admission while the lookups still in
       the front pipeline arrive.
     - Priority select unit testbench, ``prio_select_backpressure`` run
       (``round_ready`` stalls of up to 400 cycles at full rate).
   * - 24
     - ``round_ready`` and the scheduler's update read ready were driven from
       ``rst_ni``, so both followed the asynchronous reset net into the
       handshakes of other units.
     - medium
     - Both come from a flop that is set in the first cycle after reset, and
       assertions check that ``round_ready`` stays high and that no round is
       offered while it is low.
     - Scheduler unit testbench (outputs low in reset, ``round_ready`` high
       after it).
   * - 25
     - The timing report of synthesis misses the 3,125 ps clock period at
       the slow corner on paths through decodes of high fan-out: from the
       admitted context number through a 512-way decode into the
       per-context decided flags of completion, and from the admission
       records into the in-flight counters.
     - high
     - Context numbers are decoded into registered rows and
       columns with a copy of the record per row, completion reads its
       readiness and credit flags from flops, priority select stores round
       bounds at arrival, the scheduler picks by prefix OR and the free list
       offers from a short queue. The synthesis estimate meets the clock
       with 57 ps (large) and 18 ps (small) to spare, and the unbuffered
       path report gives +148 ps and +272 ps (row 36). The latest paths by
       the estimate run inside the register file's epoch sequencer (large)
       and from admission into the hash unit (small).
     - ``make pnr`` and ``make synth`` (row 36).
   * - 26
     - The spare bucket was written with its unused entries all zero, which
       reads as a tenant 0 entry of length 0. A later ADD into entry 1 of
       that bucket, with a lookup whose entry half is read before the ADD's
       entry write and whose header half after its valid-bit write, returns
       a /0 route with next hop 0 that never existed.
     - high
     - Every entry of the spare other than the new one is written with the
       unused length code 255.
     - Top-level test ``update_spare_unused``.
   * - 27
     - An ADD took the lowest entry with its valid bit clear. A never-written
       zero entry, or one whose DELETE failed on the length write and still
       holds its key, then pairs a new valid bit with old contents under a
       torn read, and returns next hop 0 or the deleted route.
     - high
     - An entry is free only when its valid bit is clear and its length is
       255. Tables must be filled with 255 before use, so a zero-filled table
       reads as full.
     - Top-level tests ``update_unwritten_entry`` (an all-zero entry is
       refused as full, one with length 255 is taken) and
       ``update_length_write_error``.
   * - 28
     - A command that entered the retirement queue only when its context was
       freed could find the queue full of younger commands, while the oldest
       still held its context and could never retire. With two contexts and
       a queue of two, an ADD still waiting for its read, followed by a
       command without writes and a fast ADD on another bucket, hangs the
       engine.
     - high
     - A command takes its retirement entry in command order when it starts,
       and starts only when an entry is free. The queue has ``2U`` entries.
     - Top-level test ``update_slow_head`` (a read held for 2,000 cycles
       ahead of ``3U`` fast commands).
   * - 29
     - A bucket lock compare registered for timing missed the command
       started in the cycle of the compare. Two commands on one bucket sent
       back to back both held it, and the second read the bucket before the
       first's writes.
     - high
     - The compare also takes in the context being started in that cycle.
     - Top-level test ``update_same_bucket`` (two ADDs of one key in
       consecutive cycles, the second read only after the first's last write
       response).
   * - 30
     - The DELETE fence's set of undecided lookups went wrong in two ways.
       Taken in the cycle after the earlier commands retired, it missed a
       lookup admitted before the Bloom unit had written an earlier ADD's
       filter word, and that lookup returned DEFAULT. Recomputed from the
       pending lookups, or not cleared by a decision in its own cycle, it
       waited for a lookup admitted after the turn, or forever.
     - high
     - At its turn (row 14), which comes only after admission has had an
       empty cycle following the last filter write, the DELETE flips its
       tenant's fence generation. It then waits for the old generation's
       count of undecided lookups, which only falls.
     - Top-level tests ``update_delete_fence`` and ``update_longer_add``
       (never DEFAULT) and ``update_fence_liveness`` (every DELETE answers
       within 2,000 cycles of the last result).
   * - 31
     - With a third of the commands DELETEs at one update per 64 lookups,
       each DELETE waited for every earlier command to retire, then for its
       lookup fence, then made its writes, so DELETEs were served one at a
       time at about 1,500 cycles each and commands backed up far below the
       offered rate.
     - high
     - Each tenant has its own fence, so DELETEs of different tenants fence
       and write at the same time, and a DELETE writes as soon as its fence
       clears, even when it is not the oldest command. Filter words, DELETE
       turns and spare writes follow command order within each tenant only,
       and responses keep the global command order. A command that waits for
       a bucket lock waits in its own context and holds up no later command.
       The per-tenant order rests on tenant isolation (row 34).
     - Top-level tests ``perf_update`` (row 33) and
       ``update_delete_other_tenant`` (a DELETE behind another
       tenant's ADD whose bucket read takes 2,000 cycles writes before that
       read returns). Update engine unit testbench, ``tenant_pass`` phase of
       the ``update_meet`` run.
   * - 32
     - The latency target was measured against the latency the memory model
       drew, so every cycle a read waited in the memory's return queue
       counted against the block. At the throughput target that queue runs
       at 90% to 100% of the R channel, every tenant's reads wait there
       alike, and the block cannot reorder them, so the measure could not
       tell the block's own waits from the memory's. Row 22 had the opposite
       fault, a measure from AR to last R beat that let the block push its
       own backlog into the memory's time.
     - high
     - Normal grants run at 15/16 of the R channel's beats, with a reserve
       of ``7 + beats_per_bucket`` beats for a tenant back from idle, and an
       assertion bounds the beats granted in any 256 cycles. The test adds
       every cycle with RVALID high and RREADY low to the block's time,
       checks the AR beats of every 256-cycle span, and checks in the same
       run that the backlogged tenants reach 90% of their memory bound. The
       memory latency of a lookup is measured as row 52 states.
     - Top-level test ``perf_latency``. Scheduler unit testbench (grant
       rate, back-to-back reads from the reserve).
   * - 33
     - ``perf_update`` showed the lookup rate falling by 8.7% at one update
       per 64 lookups against an update share of 5.9%. Its commands added
       45% new routes and deleted 35%, so the tables and their false
       positives grew during the window with updates. On the same RTL the
       old mix raised the reads per lookup from 1.042 to 1.137, and against
       the memory bound of its own lookups the rate fell by 1.25% only.
     - medium
     - The test keeps the tables steady (a fifth of the commands change next
       hops, the rest alternate DELETE and ADD over routes placed at the
       start) and divides each window's rate by the memory bound of that
       window's lookups. No fault was found in the design: a filter write
       costs one admission slot, an update read is charged its beats, and
       no fence holds admission.
     - Top-level test ``perf_update`` (lookup rate within the update share
       and commands answered within ``U`` in both builds).
   * - 34
     - Filter words, DELETE turns and spare writes are ordered per tenant,
       which is safe only while no two tenants share a filter word or a
       bucket, and nothing checked that. With tenant 1's shadow region on
       tenant 0's active region, a FILTER_WRITE of tenant 0 and a later one
       of tenant 1 land on the same word, tenant 1's word (without tenant
       0's new bit) goes out last, and tenant 0's new route is missing from
       its filter, a false negative.
     - high
     - The register file checks, at the write that enables a tenant and at
       every epoch switch, that the tenant's counting regions overlap no
       region another tenant claims and that its window overlaps no window
       another tenant holds, and within the tenant that the shadow region
       clears the active region of the other family and that the two
       families' tables are apart. The scan visits one tenant a cycle, and
       ``CHECK_STATUS`` records the refusal. The update engine refuses a
       filter word in any counting region of another tenant and ADD or
       DELETE of a disabled tenant. Two-tenant Murphi models check the
       per-tenant order and find a fault when two tenants share a word, a
       spare or a turn.
     - Top-level tests ``isolation_enable``, ``isolation_random``,
       ``isolation_switch``, ``isolation_filter_words`` (the case on the
       left) and ``isolation_neighbours``. ``make model``, two-tenant runs.
   * - 35
     - An enabling write started the isolation scan at once and aborted an
       epoch switch's scan, which started again after the write. Software
       that repeats a refused enabling write back to back held every switch
       off for as long as it kept trying.
     - high
     - Enabling writes and switches take the scan in turn, in the order they
       arrive, so a write waits at most for one switch's check and a switch
       for one write's check.
     - Top-level test ``isolation_enable_retry``.
   * - 36
     - The timing figures quoted for the design (-1,052 ps large, -406 ps
       small) came from the synthesis tool's path report, which times with
       ideal clocks and wires by fan-out alone, before any buffering. Its
       worst path was one unbuffered inverter driving 34 loads with a 2 ns
       edge, which no layout leaves that way, while the same run's estimate
       of the layout called the clock met. Neither is a sign-off figure, so
       the real timing of the design was unknown.
     - medium
     - The reduced build is laid out at both corners and the router's worst
       setup and hold slack is the timing figure: +480.3 ps and +39.8 ps at
       the slow corner, +915.0 ps and +5.2 ps at the fast one. For the large
       and small builds, which are not laid out, ``make synth`` gives the
       estimate with its latest path, and the unbuffered worst slack beside
       it, labelled as such. The hash unit's chunk sums became a tree of
       their own, which the estimate had named as the large build's latest
       path.
     - ``make pnr`` (reduced build), ``make synth`` (all three builds).
   * - 37
     - RTL changes moved or doubled the lines of nine mutant rows (m04, m06,
       m09, m18, m28, m33 to m35, m40), so the Bloom unit, completion, the
       rounds of priority select, the DRR, the register decode, the update
       contexts and the statistics lost their faults, and the new isolation
       checks and grant pacing had none.
     - medium
     - m28 is unique in its file again and counts. Three new draws added 32
       rows (m46 to m77, half in control logic), weighted toward those units
       and the new RTL. The survivors got tests (``isolation_switch``,
       ``isolation_filter_words``, ``update_random``, ``completion_bound``,
       a RAM wrapper unit testbench for the macro branch) or equivalence
       proofs (m50, m65).
     - ``make mutants``: 77 rows drawn, 65 count, 60 killed, 3 proved
       equivalent (m03, m50, m65), 2 waived (m12, m23), no survivor.
   * - 38
     - The architecture's latency budget of 12 cycles from request to AR and
       8 from the last R beat to the result left 4 of the 24 for
       arbitration, but it did not count the spread of a lookup's own reads.
       The AR channel takes one address a cycle, so the last of ``n`` reads
       leaves ``n - 1`` cycles after the first. In ``perf_latency`` a lookup
       of eight reads whose later reads returned last took 26 cycles of the
       block's own time (large) and 28 (small), against 24. In the small
       build the reserve of the grant budget also ran out before the eighth
       read, which then waited for the budget.
     - high
     - The fixed path is 10 and 7 cycles, 17 in all, so eight reads fit with
       a spread of seven. Admission takes a request of a tenant with an
       empty queue straight from the port when it would be the early pick,
       the scheduler grants the first read of a round that finds its tenant
       idle in the cycle the round arrives, and completion moves a head
       picked in the cycle after its decision straight into the output
       register, passing results of other tenants. The reserve holds
       ``7 + beats_per_bucket`` beats and the normal budget banks one beat,
       which keeps the bound on the beats of a 256-cycle window. Lookups of
       more than eight reads are bounded by ``16 + n`` cycles plus the
       listed waits, which the interface specification states.
     - Top-level test ``latency`` (every stage of the fixed path, both
       builds), ``perf_latency`` (lookups of up to eight reads within 24
       cycles, both builds), scheduler unit testbench (first read of a lone
       round at ARVALID in three cycles, eight early reads back to back in
       the small build).
   * - 39
     - Nested pair of one tenant. Y = 10.1.0.0/16 and X = 10.1.2.0/24 are
       in the table on different buckets with their filter bits set. DELETE
       Y starts and its bucket read is slow. DELETE X has its turn at once,
       because no command between them is other than a DELETE, flips alone
       and clears X's valid bit. A lookup of 10.1.2.3 then reads both
       buckets in one round, finds X gone and Y still there, and returns Y,
       which is the table after neither order of the two DELETEs. The rule
       allowed it, and it lasts until Y's header write lands.
     - high
     - A DELETE also waits for every earlier DELETE in flight of its tenant
       and family whose route is shorter and covers its own. The start
       stage compares the command with each live context (prefixes masked
       to the shorter length) and adds the hits to the bucket lock vector,
       so the later DELETE reads after the earlier one's last write response
       and flips on its own. The interface specification is back to the
       property in which a DELETE brings every earlier command of its tenant
       along, and both message models check it with the wait and fail
       without it.
     - Top-level test ``update_delete_nested_pair`` (also fails with the
       wait removed). ``make model``: ``messages``,
       ``tenants_delete_pair``, ``messages_no_cover_wait`` and
       ``tenants_no_cover_wait``.
   * - 40
     - Spare after a failed DELETE. Primary A is full and links overflow X,
       which holds only V, and primary B is full. DELETE V fails its header
       or length write, so X stays linked under A. ADD W on B names X as its
       spare and writes it whole once V's last write response is in, and
       links it under B. X is now in two chains, and ADD Z on A writes X's
       header from its own read, which can clear W's valid bit. W responds
       ``UpdOk`` and is not in the table. This predates the shared flips.
     - medium
     - The interface specification refuses such an ADD with
       ``UpdErrSpare`` at step ``UpdStepSpareWrite``. The rule is now the
       one of cases 44 and 45: an earlier command of its tenant failed,
       whatever its status, and had not responded before the first cycle in
       which the ADD was presented. It first counted only write failures
       and sampled at the handshake. The engine counts, per tenant, the
       commands that failed at the filter pick, and the failed responses,
       sampled in the first cycle of presentation and carried to the
       command's context. A spare ADD whose sample differs from the count at
       its turn is refused.
     - Top-level tests ``update_spare_after_failed_delete``,
       ``update_spare_failed_tenants`` and ``update_spare_failure_responded``,
       the update unit testbench's spare checks.
   * - 41
     - Route replacements at the target rate, one ADD of a new route and
       then a DELETE of an old one. A DELETE behind an ADD of its tenant
       waits for that ADD's filter step, which follows the writes of the
       DELETE ahead of it, so the DELETEs of a tenant that are separated by
       ADDs are served one at a time, at about one drain and two write
       round trips each. With every command in one tenant the engine
       answered 290 of 2,268 commands offered in the window (large) and 220
       of 891 (small). Spread over the tenants the large build kept pace,
       and the small build answered 824 of 1,008 with its retirement queue
       full for most of the window.
     - medium
     - A DELETE now keeps its order only with earlier commands of its tenant
       whose routes nest with its own, besides the FILTER_WRITEs and
       EPOCH_SWITCHes. The retirement queue marks, for each starting DELETE,
       the entries whose filter step its turn needs, and the start stage
       compares it with the live contexts for the lock wait. A replacement
       whose routes do not nest then lets the DELETE take its turn as soon as
       its read is in. The filter words keep their order per tenant and the
       responses their global order.
     - Top-level tests ``perf_update_replace_one_tenant``,
       ``perf_update_replace_spread`` and ``perf_update`` in both builds,
       ``update_replace_covering``, ``update_delete_behind_adds`` and
       ``update_delete_past_add``.
   * - 42
     - A command whose tenant is ``T`` or above between two DELETEs of one
       tenant (small build). The specification did not say whose order such
       a command joins, so it could not say whether the second DELETE waits
       for it.
     - low
     - The interface specification states that such a command fails its
       check, joins no tenant's order and counts in no turn. The retirement
       queue already counted it nowhere.
     - Top-level test ``update_bad_tenant_in_group``.
   * - 43
     - The storage table of the update engine added up to about 17,000
       bits in the small build, while the text gave 16,000.
     - low
     - The table and the text give the engine as built (about 42,000 bits
       in the large build and 20,000 in the small one).
     - None, a document correction.
   * - 44
     - Spare after a DELETE that failed before its writes. Primary A is
       full and links overflow X, which holds only V, and primary B is
       full. DELETE V and then ADD W on B naming X as its spare go in back
       to back. The read of X for the DELETE returns SLVERR, so V fails with
       ``UpdErrReadResp`` and writes nothing. The refusal counts only
       earlier commands that failed a write, so W writes X whole and links
       it under B. V is gone although its DELETE failed, and X sits in two
       chains as in case 40. A DELETE refused at its check (a filter word
       outside the regions, for example) leaves X linked in the same way.
     - medium
     - The interface specification's spare refusal counts every earlier
       command of the tenant that failed, whatever its status or step, and
       had not responded before the ADD was first presented. Every command
       passes the retirement queue's filter pick with its final status, a
       check failure as it is pushed, so the engine's count of failed
       commands at the pick saw every failure but counted only
       ``UpdErrWriteResp``. It and the count of failed responses now count
       every status other than ``UpdOk``, a refused spare ADD among them.
     - Top-level tests ``update_spare_after_failed_read``,
       ``update_spare_after_failed_delete``,
       ``update_spare_failed_tenants`` and ``update_spare_failure_responded``
       in both builds, the update unit testbench's spare checks (any
       status).
   * - 45
     - Spare ADD presented before a failure's response and taken after it.
       DELETE V fails its length write while update responses are held, and
       the engine fills up and drops command TREADY with ADD W, naming the
       bucket X that V was to empty, presented at the port. When responses
       are released, V responds first and W is taken a few cycles later.
       The failure responded before W was accepted, so the rule lets W link
       X under a second primary. Software could not have seen the failure
       when it presented W, and AXI4-Stream does not let it take a transfer
       back.
     - medium
     - The count of failed responses is sampled in the first cycle in which
       the ADD is presented (TVALID high) and held in a register until its
       handshake, and the command enters the skid buffer with the held
       sample. The sample is read from the count register, so a response
       leaving in that first cycle counts as not yet responded, as the
       interface specification states, and the intake lost its path from
       the response handshake.
     - Top-level test ``update_spare_failed_before_accept`` in both builds,
       the update unit testbench's spare checks (first cycle of
       presentation).
   * - 46
     - A lookup decided without a read waits behind later ones. Every filter
       word is zero, tenants 1 to 15 keep their ingress queues full and
       tenant 0 sends one lookup at a time. Pending arrival decisions left
       lowest context first within a group of 32, so a high context waited
       while lower ones kept arriving, up to 75 cycles and once 39,712.
       A pending decision also left only in a cycle without a stage 1
       decision, so when tenants 1 to 15 made one read a lookup it waited
       for whole runs of read outcomes, up to 311 cycles with a memory
       latency of 200 to 400.
     - high
     - Landed. Each group keeps a pointer and the first pending context at
       or after it leaves, and the group register holds its group while the
       two-entry queue is full, so a pending decision is taken within
       ``C + 1`` cycles in which the queue has room. Decisions of stage 1
       keep their priority, and priority select asks the read tracker to
       hold RREADY low for one cycle for a lookup decided at arrival in a
       dense stream of stage 1 decisions, or once its queue stays blocked,
       from a bucket of four requests refilled every four cycles. The
       skipped beat leaves stage 1 empty six cycles after the request, the
       pending decision leaves in that cycle, and the grant budget pays for
       the beat.
     - Top-level test ``decision_run`` in both builds, ``decision_wait``,
       the priority select testbench's overload and outcome flood phases and
       the assertions ``PendingTakenInTime`` and ``SkipsWithinWindow``, with the
       fix of row 53 also ``decision_loaded``.
   * - 47
     - Read-beat shares follow the reads a tenant has queued. With weights
       1 to 4 a tenant whose contexts all waited on memory found its read
       list empty at its turn and lost it (0.947 of its share), and with a
       weight of 250 every tenant sent only what it had queued (0.74 to 1.64
       of the share with weights drawn from 40 to 255). Once rounds kept
       credit, the rotation still made every funded tenant's reads wait
       alike, so a heavy tenant with few reads per lookup could not turn its
       contexts into its share (0.805 with a weight of 226 and 0.94 reads a
       lookup, large build). In the small build a tenant of 1.1 reads a
       lookup got 0.949 with weights 1 to 4 and 0.923 with weights of 250.
     - high
     - A round gives every active participant (one that holds a lookup or
       has one queued) its quantum, and an active participant keeps unspent
       credit up to two quanta or 32 reads per unit of weight, at most 510
       beats. Grants go to the eligible participants whose credit covers a
       read, in the highest credit band first (the top set bit of the
       registered credit) and in rotation within it. The next round starts
       only when none has credit, in the same cycle as its first grant.
     - Top-level tests ``fairness_heavy``, ``fairness_weights`` and
       ``fairness_large_weights`` in both builds, the scheduler testbench's
       ``busy`` and ``heavy`` phases and the deficit round robin proof,
       with ``CreditByBand``.
   * - 48
     - A backlogged tenant whose read list had just run empty was served as
       if back from idle, ahead of an under-share tenant's queued reads. In
       the small build a lookup of two reads took 27 cycles of the block's
       own time.
     - medium
     - Only a participant with no read queued in the scheduler and no
       lookup in its ingress queue is served early or fresh.
     - Top-level test ``sparse_service`` in both builds and the scheduler
       testbench's ``overtake`` phase.
   * - 49
     - Two marked tenants chosen one after the other while unmarked tenants
       are ready (large: M4 M5 M6 M7 with tenants 8 to 15 ready). The round
       robin asked for marked tenants too, and the flag recorded only
       whether the early arbiter had picked. Admission had the same fault.
     - medium
     - In completion and in admission the round robin sees only unmarked
       tenants, and the flag records whether the tenant picked was marked.
     - Top-level test ``result_marks`` in both builds, and the assertions
       ``MarkedPicksApart`` and ``PlainPickUnmarked`` in every test.
   * - 50
     - A reset of the block alone under a requester that is not reset. The
       APB answer and the interrupt were cleared by the asynchronous reset,
       so ``rst_ni`` falling just before an edge changed PREADY and PRDATA
       inside the requester's setup and hold window, on untimed paths.
     - medium
     - The answer and interrupt flops have no asynchronous clear and take
       the internal reset at their data pins, so they change only at clock
       edges, from the first edge in reset on. The flow table is built the
       same way.
     - Top-level test ``apb_reset_edge`` of both blocks in both builds, and
       the assertions ``ResetIdlesAnswer`` and ``ResetClearsIrq``.
   * - 51
     - The constraints gave the ports no drive or load, and an output
       minimum delay of +50 ps with 50 ps of uncertainty asked only for an
       arrival after the edge, so the outputs' hold check could not fail.
     - medium
     - Inputs are driven through a BUFx2 and outputs carry 3 fF, and the
       output minimum delay of -20 ps stands for the partner's hold time.
     - ``make synth`` and ``make pnr`` of both blocks.
   * - 52
     - The latency measure took a read's time from AR to last beat as the
       memory's, so a wait for the R channel counted as memory time, it
       exempted a list of waits, and a lookup of several rounds could not be
       measured.
     - medium
     - Not landed in the design. The interface specification and
       ``perf_latency`` now measure the requirement's quantity, the latency
       the memory drew for each round's last needed read, over every round
       and with no wait exempt, and the target is missed.
     - Top-level test ``perf_latency`` in both builds, a listed known
       failure.
   * - 53
     - A backlogged tenant whose ingress queue had just run empty was marked
       as back from idle in admission and taken early, often right after its
       turn of the round robin. With 15 tenants backlogged on lookups of one
       read and a memory latency of 8 cycles, the marks held a lookup of the
       sixteenth tenant decided without a read for up to 13 cycles before its
       admission, and 22 of 137 such lookups took over 24 cycles, 45 at
       worst. With a latency of 200 to 400 cycles the first lookup of a
       window took 27 and 28 cycles on two seeds.
     - medium
     - A lookup marks its tenant, or bypasses the queue, only when the
       queue is empty and the tenant has no lookup in completion's order
       list or on its way there.
     - Top-level tests ``decision_run`` and ``decision_loaded`` in both
       builds, and the assertions ``EarlyOnlyFromIdle`` and
       ``BypassOnlyFromIdle``.

Flow table
----------

The flow table's architecture was reviewed in the same way before its design
began, looking at ordinary operation, limits, errors, mode changes and the
budgets (rows F1 to F5). Row F6 comes from the reference model's fill
measurement, which was made before the search was written. Rows F7 and F8 are
counterexamples that the Murphi model of the commit protocol and the
top-level tests found, and rows F9 and F10 come from the age unit's
testbench and from synthesis. Rows F11 to F14 come from the work toward
release 1.0: the admission proofs, synthesis, layout and the mutation run.
Rows F15 to F17 come from traffic driven at the ports of release 1.0 against
the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The sweeper starves at the age RAM's write port. One flow in way 0
       is looked up every cycle, so a hit mark is written to way 0 every
       cycle. With hit marks ahead of the sweeper, its visit write never
       goes, no entry ages out and the table fills.
     - high
     - Write age operations go first, the sweeper second and hit marks
       last. A losing mark waits in a merging buffer of 16, and admission
       leaves a lookup slot empty while the buffer asks for it, at most one
       per sweeper visit.
     - Top-level test ``f1_hot_key_aging`` (one key hit every cycle while
       other entries must age out on time), ``perf_lookup_rate`` with
       sweeping on, and the age unit testbench's hot-key run.
   * - F2
     - A fill of 95% is out of reach with a three-move search. At 95% about
       2.2% of the slots are candidates of no key, and a three-move search
       examines 156 slots, so the first FULL comes near 91% (large) and 93%
       (small).
     - high
     - The search goes deeper, with the keys of pending nodes in a search
       RAM and loops checked against a node's own ancestors only. Row F6
       took it from four moves to five.
     - Top-level tests ``f2_fill_one_tenant`` and ``f2_fill_all_tenants``
       in both builds, and the fill check of the model self-test.
   * - F3
     - A matrix write strands queued commands. An INSERT's pass is made with
       the old matrix while the response stream is stalled, software
       disables every tenant, sees the table empty and writes the matrix,
       and the INSERT then commits at its old-matrix slot. Later lookups
       miss it and a second INSERT duplicates the key.
     - high
     - A matrix write returns PSLVERR unless every tenant is disabled, the
       table is empty and the command engine holds no command, and the
       command intake takes nothing in the cycle of an accepted write.
     - Top-level test ``f3_matrix_write_refused`` (the refused write with a
       command queued behind a stalled response stream, then the accepted
       one and a fill with the new matrix).
   * - F4
     - A move resets aging. A moved entry was written with a hit mark, so an
       idle entry that other tenants' INSERTs keep moving is never removed,
       and a disabled tenant cannot be emptied while others insert.
     - high
     - A move copies the source's age entry, read ahead of the sweeper, and
       a visit adds to the age at most once per sweep, by the sweep parity.
       The bound allows one sweep of delay per move.
     - Top-level test ``f4_moved_idle_aging`` (idle entries moved by another
       tenant's INSERTs at high fill, checked against the bounds) and the age
       unit testbench's ``moves`` run.
   * - F5
     - The model cannot predict placement while aging runs. A removal of a
       slot that an INSERT would take and the INSERT itself may commit in
       either order, and responses and events have no common order.
     - medium
     - Every commit carries a commit sequence number in its response or
       event, and the model applies them in that order.
     - Top-level test ``f5_random_aging_placement`` (aging and INSERTs on a
       nearly full table, placement and moves checked exactly).
   * - F6
     - Four moves still miss the fill target. The reference model, with
       random matrices and keys over 20 seeds, filled 95.2% of the large
       build's slots on average before the first FULL, and 94.2% at worst.
       About one table in four stopped short of 95%.
     - high
     - The search goes five moves deep (at most 485 passes). The model then
       fills at least 96.1% in every case.
     - Top-level fill tests and the model self-test, both builds.
   * - F7
     - Passes of a finished search reach the next one. A search that ends at
       a free candidate still has passes of later nodes in the pipeline, and
       their results arrive while the next INSERT searches.
     - high
     - Every search pass carries an epoch bit that flips at the end of the
       search, and results of an earlier epoch are dropped.
     - Murphi model of the commit protocol, top-level test
       ``commit_search_tail``.
   * - F8
     - A response leaves before its command's writes reach the table. With
       lookups backlogged, a command's writes get one slot in 16, and the
       response was handed over when the commit decided. Lookups accepted
       after the response still missed the new key (40 results in
       ``move_chains``).
     - high
     - A response or event leaves only once admission has taken every write
       of its commit.
     - Top-level tests ``move_chains``, ``move_chains_random``,
       ``cmd_key_sequence`` and ``random_traffic``, and the command engine
       testbench's order check.
   * - F9
     - A move behind the sweeper costs an idle entry two sweeps. An entry not
       yet visited in this sweep moves into a slot already visited. A plain
       copy keeps the old parity, so the entry misses this sweep's increment
       and, because the one-bit parity matches again after the flip, the next
       one too.
     - medium
     - A copy into a slot already visited in this sweep writes the current
       parity, otherwise the source's.
     - Age unit testbench ``moves`` run, top-level test
       ``f4_moved_idle_aging``.
   * - F10
     - The command engine's queue kept the occupants of every entry's
       candidates in an unpacked array of 10,368 bits, which synthesis reads
       as a memory above its limit and refuses.
     - medium
     - The array is packed, the search RAMs have 256 words and their selects
       are guarded.
     - ``make flow-synth``.
   * - F11
     - A command slot waits too long across quota changes. With lookups and
       commands backlogged, a QUOTA write holds lookups back for two cycles
       while the lookup side keeps its turn. No one sends in those cycles,
       so the idle branch reloaded the lookup turn with the full weight, and
       a waiting command slot could wait about twice the lookup weight plus
       two cycles for each QUOTA write. The admission proof with quotas
       changing as the register file allows found it.
     - low
     - A cycle in which the lookup whose turn it is is held by a quota
       change leaves the turn and its count as they were, as a drain cycle
       does.
     - Admission unit testbench ``quota_wait`` run, proof
       ``admission_quota``.
   * - F12
     - Four paths of the large build were short in the unbuffered path
       report or close to the clock in the estimate: the search's node
       count and state behind the child count of a pass result (29 ps
       short), completion's credit flags behind the credit counter's adder,
       the age unit's write port select driving all 32 macro rows of a way,
       and the sweeper's removal decision behind the bypass match from the
       age write flops (18.3 ps short).
     - medium
     - Each result is formed ahead of the late select: the search and the
       credit flags avoid the adders, the age RAMs write from flops, and
       the removal is decided for both bypass candidates before the match
       selects. No port latency changed.
     - ``make flow-synth`` of every build, the unit testbenches of the
       search, completion and the age unit, and the top-level tests.
   * - F13
     - Hold at the fast corner of the reduced layout. The 50 ps clock
       uncertainty applies to hold as well, a flop's clock-to-output delay
       at that corner is only about 45 ps, and the flow's hold repair stops
       at its limit of 20 % of the instances with about 7,800 endpoints
       still short (-9.8 ps).
     - medium
     - A second hold repair after global route with a limit of 50 % and a
       margin of 30 ps meets hold at every register, with 8.7 ps to spare
       at the fast corner.
     - ``make flow-pnr``.
   * - F14
     - Two gaps in the mutation run itself. Six rows of the table (m05,
       m12 to m15 and m18) had texts that occur more than once in their
       files, so after the RTL moved the runner could not place them and
       skipped them as gone. The m05 miter left three sweeper inputs added
       later open, so each copy saw its own free values and the proof
       failed for that reason alone.
     - low
     - Every row names the line it was drawn from in the current RTL, and
       every mutant proof runs ``check -assert`` after elaboration, so an
       open port stops it with an error.
     - ``make flow-mutants``: every row runs, 25 killed, 3 proved
       equivalent (m05, m13 and m31, drawn after m03's line went), 2
       waived.
   * - F15
     - ``CMD_WEIGHT`` above about eight had no effect. With both sides
       backlogged the commands got 0.111 slots a cycle at 64/64 and 0.031
       at 255/255, because a lookup slot taken in a gap of the engine's
       stream started a fresh lookup turn and ended the command turn.
     - medium
     - Every slot is charged to the side that sent it, the lookup side may
       run into debt, and a turn moves only when its side's deficit is spent
       or its side is idle.
     - Top-level test ``cmd_weight_share`` in both builds, the admission
       testbench's share phase, ``CmdTurnKept`` in the admission proof and
       planted faults pf21 and pf22.
   * - F16
     - A held event stream held commands, and a held response stream held
       removals. With ``m_event_tready`` low one of 12 INSERTs was answered
       and ``s_cmd_tready`` stayed low, and with three responses waiting no
       idle entry was removed.
     - high
     - A side that waits for its own output space does not hold the commit
       turn. A removal waiting for event space is kept while commands commit
       past it.
     - Top-level tests ``event_hold_commands`` and
       ``response_hold_removals`` in both builds, the command engine
       testbench's runs with either stream held, ``CommitWhenAble`` in the
       command engine proof, planted faults pf17 to pf20 and the commit
       model's held-stream runs.
   * - F17
     - The flow table's APB answer and interrupt were cleared by the
       asynchronous reset, as in row 50.
     - medium
     - As in row 50.
     - Top-level test ``apb_reset_edge`` in both builds.
