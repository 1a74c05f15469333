Design review
=============

The architecture was reviewed before design work began, by reading it with
concrete failing cases: operations that meet on the same state, full queues,
errors and resets in mid-operation, and recomputed budgets. A second reading
of the plan and the requirements added cases 14 to 18. Each row gives the
failing case, its severity, the fix now in the design, and the test or run
that covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A context is released while requested reads still wait in the
       scheduler. With a weight-1 tenant and a round of /32 and /24, the /32
       hits and the result leaves before the /24 read issues; the context is
       reused and the /24 read goes out with the new lookup's key.
     - high
     - Every requested read is issued. A context is released only when its
       result was sent and every requested candidate has its final outcome.
     - Top-level test ``arready_hold`` (ARREADY low for over 500 cycles while
       decided lookups have queued reads, then results, read counts and
       context reuse checked); release checks of the priority select unit
       testbench.
   * - 2
     - Overflow reads wait behind a head that needs a free slot. With four
       slots all holding primaries that return with overflow pointers, the
       head waits for a slot that only the overflow reads can free.
     - high
     - Overflow reads reuse their slot, wait in a per-tenant overflow queue
       served ahead of primaries and never wait for a slot.
     - Top-level test ``slot_exhaustion`` (every bucket linked, the whole
       slot pool in use, cycle watchdog); the scheduler unit testbench's
       ``exhaust`` phase with four slots. The formal progress property is not
       written yet.
   * - 3
     - Parked overflow slots are unbounded per tenant and cost no beats, so
       one tenant with many false positives and linked buckets takes most of
       the slot pool.
     - high
     - No parking. An overflow read is requested as soon as its primary
       returns, also for a decided lookup, so slots are held only by queued
       or outstanding reads, and every read costs beats.
     - Scheduler unit testbench, ``exhaust`` phase (slots held only by queued
       or outstanding reads); top-level test ``perf_fairness`` with one
       tenant's filters loaded and its buckets linked, which passes in the
       large build and fails in the small one (a listed known failure).
   * - 4
     - Renumbered lengths test the wrong bank when a switch keeps the filter
       region, and FILTER_WRITE cannot fill a shadow region.
     - high
     - FILTER_WRITE names family, bank and word in either configuration
       bank's region. A switch that keeps the active region while a slot
       changes length is refused.
     - not built yet: the update engine and its epoch-switch tests come
       with the update change
   * - 5
     - The latency budget leaves no room for arbitration. A tenant under its
       share that lost its deficit waits for the DRR pointer.
     - high
     - Fixed path of 12 + 8 cycles. A participant returning from idle is
       served first for its current round and may borrow up to ``B_MAX``
       reads of deficit.
     - Top-level test ``latency`` (12 and 8 cycles measured, both builds);
       scheduler unit testbench, ``latency`` and ``sparse`` phases;
       top-level test ``perf_latency`` with 15 tenants backlogged, which
       misses the target by 1 cycle (large) and 6 cycles (small), a listed
       known failure.
   * - 6
     - An EPOCH_SWITCH holding in-order retirement for its whole drain stops
       every tenant's updates behind a tenant out of credits, and a second
       switch during a drain flips back to a bank still in use.
     - high
     - EPOCH_SWITCH retires at the flip, with a per-tenant drain-busy bit and
       an interrupt cause at its end. A second switch while busy is refused.
     - not built yet: update change
   * - 7
     - A read torn between the two 32-byte halves pairs a new valid bit with
       a deleted entry and returns the deleted route.
     - medium
     - A DELETE overwrites the entry's length with the unused code after the
       valid-bit write is acknowledged.
     - not built yet: update change. The memory model already serves the
       two halves of a read at different times.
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
     - Top-level tests ``throughput`` (one AR per cycle) and
       ``perf_throughput`` (the memory bound at 200 to 400 cycles);
       scheduler unit testbench, ``fairness`` phase with weights 1, 4 and
       16.
   * - 10
     - One slot-table read port serves both R returns and overflow issues,
       the small build needs two writes per cycle, and free lists receive
       two releases per cycle.
     - medium
     - Tracker arrays split by writer, overflow requests carry their
       pointer, and free lists take two releases per cycle.
     - ``make synth`` of both builds with the RAM mapping; top-level tests
       ``random`` and ``throughput`` in the small build with interleaved
       beats.
   * - 11
     - Sixteen update contexts cannot hold one update per 64 lookups once an
       ADD takes three round trips.
     - medium
     - ``U`` is 32 in the large build and 16 in the small one, freed at the
       last write response.
     - not built yet: update change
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
     - An error resolves its candidate; the lookup is decided ERROR only
       when every longer candidate missed.
     - Top-level test ``read_errors`` (errors on shorter and longer
       candidates in both return orders); priority select unit testbench,
       ``errors`` phase.
   * - 14
     - An ADD of 10.1.2.0/24 followed by a DELETE of 10.1.0.0/16 in another
       bucket run in parallel. A lookup filtered before the ADD's filter word
       is written flags only /16, finds the entry already cleared and returns
       DEFAULT, which was never correct.
     - high
     - A DELETE clears its entry only after its retirement turn and after
       every lookup of the tenant admitted before that turn is decided.
     - not built yet: rule in the interface specification, test planned for
       the update change in the test plan
   * - 15
     - A DELETE that empties overflow bucket O and a later ADD that takes O
       as its spare under another primary run in parallel; the DELETE's
       late writes destroy the new route.
     - high
     - An ADD writes its spare only after every earlier command has its last
       write response.
     - not built yet: rule in the interface specification, test planned for
       the update change in the test plan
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
