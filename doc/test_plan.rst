Test plan
=========

Every top-level test drives ``swl_lpm`` from the C++ testbench in
``dv/tb/`` against the AXI memory model and checks each result, and the
reads it caused, against the reference model in ``dv/model/``. Each test
runs on a fixed seed in both builds with assertions on. ``make test`` runs
the list below, ``make test-one TEST=name BUILD=large`` runs one test, and
``make test-sim`` runs the list in the second simulator.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``random``
     - random tables and traffic with random latency, reordering, split
       32-byte halves, interleaved beats (small build) and backpressure on
       every port, ``WEIGHT`` and ``SHARED_MAX`` rewritten under traffic,
       per-tenant read totals and statistics
   * - ``false_positive``
     - every candidate a false positive, so lookups fall to the default
       route, and the false-positive read counters
   * - ``prefix_lengths``
     - /0, /32 and /128 prefixes
   * - ``zero_candidates``, ``disabled_tenant``
     - lookups decided without reads
   * - ``read_errors``
     - read errors on shorter and longer candidates in both return orders
   * - ``overflow_window``
     - overflow pointers outside the tenant's window
   * - ``serial_reads``
     - the exact read list of each lookup, one lookup in flight
   * - ``budget_rounds``
     - budgets smaller than the candidate count
   * - ``latency``
     - every stage of the fixed path with an empty pipeline: 10 cycles from
       request to AR and 7 from the last R beat to the result, and lookups
       that read every bank of a family within ``16 + n`` cycles of the
       block's own (one more per read beyond eight in the small build). A
       cycle in which a beat of the lookup waits on RREADY low is added to
       the return side
   * - ``throughput``
     - one lookup and one result per cycle without reads, and with one read
       per lookup at least 90% of one result every ``beats_per_bucket``
       cycles, the rate of the R channel
   * - ``arready_hold``
     - ARREADY held low while decided lookups have queued reads
   * - ``slot_exhaustion``
     - every bucket linked with the read slot pool used up
   * - ``credit_backpressure``
     - a tenant without credits, first with one result and then with its
       whole quota, while the other tenants' results keep leaving
   * - ``credit_quota``
     - a tenant without credits holding its whole quota admits nothing more
       while 400 lookups of the other tenants are admitted and answered,
       guarantee checks, a credit counter brought to 65,535 exactly, a
       transfer in the cycle of a result handshake, a transfer one cycle
       before the handshake that saturates the counter (then exactly 65,534
       results leave), and saturation with ``CREDIT_OVERFLOW``, whose
       ``ERR_TENANT`` is read once ``irq_o`` is seen
   * - ``completion_bound``
     - the result choice for tenants that are not marked: tenants 0 and 1
       keep a dozen lookups in the block, the others send their next lookup
       only once their last result has left, so every one of theirs is
       marked, and results are taken in about one cycle of fifty. At most
       ``2T - 1`` results of other tenants may leave between two results of
       tenant 0, or of tenant 1.
   * - ``decision_wait``
     - every filter word zero, so every lookup is decided at admission
       without a read. Tenant 0 sends one lookup at a time, 50 to 350 cycles
       after its last result, while the other tenants keep their ingress
       queues full for 40,000 cycles (four configurations of 40,000 cycles
       in the small build), and each of its results must be valid within 24
       cycles of the request handshake. Then every tenant is backlogged and
       all but one are disabled, and each lookup of the enabled one must
       have its result within 24 cycles of the later of its request
       handshake and its tenant's previous result. Last, TREADY is high one
       cycle in two, so the enabled tenant fills its contexts, and whenever
       it has eight lookups or more unanswered at most ``2T - 1`` results of
       other tenants may leave before its next one
   * - ``decision_run``
     - the last tenant sends one lookup at a time that needs no read, 50 to
       350 cycles after its previous result and offered ahead of the other
       tenants' requests, while every other tenant is backlogged with
       lookups that each need exactly one primary read, whose bucket decides
       them (four slots a family, of /16 to /32 and /40 to /128). The memory
       draws a latency of 8 cycles, then of 8 to 64 with reads returned in
       any order, ARREADY and TREADY are high and credits to spare, so read
       outcomes decide lookups as often as the grant pacing lets them. Four
       windows of 30,000 cycles: DEFAULT with the tenant's filter words zero,
       then ERROR with the tenant disabled, at each latency. Each result must
       be valid within 24 cycles of the request handshake, and the other
       tenants must reach 90% of their memory bound with at most 256 AR beats
       plus one burst in any 256 cycles
   * - ``decision_loaded``
     - tenant 0 sends one IPv4 lookup at a time, 50 to 350 cycles after its
       previous result, while every other tenant keeps its ingress queue
       full for 40,000 cycles. Every tenant has one IPv4 slot (/24),
       ``BUDGET`` 1, a table of 16 empty buckets, a filter region of one
       word, ``GUARANTEE`` 32 and ``SHARED_MAX`` 0. The word is all ones for
       the other tenants, so each of their lookups makes one read that
       misses and decides it DEFAULT, and zero for tenant 0, whose lookups
       are decided DEFAULT at arrival. The memory draws a latency of 200 to
       400 cycles for every read and returns due reads in any order, one
       beat a cycle, with TREADY high and credits to spare. The latency
       target of a tenant under its share allows the memory latency plus 24
       cycles, and a lookup of tenant 0 has no memory latency, so its result
       must be valid within 24 cycles of the request handshake
   * - ``decision_burst``
     - the tables, memory and busy tenants of ``decision_loaded``, with
       tenants 0 to 3 idle and their filter words zero (tenants 0 to 2 in
       the small build, which has four tenants, so that one stays busy).
       Every 50 to 350 cycles after the last result of the previous burst,
       each idle tenant sends one IPv4 lookup, in consecutive cycles and
       ahead of the busy tenants' requests, for 40,000 cycles. Each of
       these lookups is decided DEFAULT at arrival, so its result must be
       valid within 24 cycles of its own request handshake
   * - ``early_turn_held``
     - the busy tenants of ``decision_loaded`` on tenants 1 and up, and
       tenant 0 with ``GUARANTEE`` 32, two or three IPv4 slots of /16 to
       /32, ``BUDGET`` = ``B_MAX``, every bit of its filter words set and 30
       to 40 routes at its longest slot length, none in an overflow bucket.
       Each key lies under one of those routes, so a lookup reads every
       candidate's bucket in one round and is decided by the hit of its
       longest one, while the shorter candidates' reads can still be at the
       memory and keep the context. Tenant 0 sends its next lookup 1 to 40
       cycles after each result, for 40,000 cycles. The block's own time of
       each lookup, from the request handshake to the AR of the deciding
       read plus from that read's last R beat to result TVALID (and any
       cycle in which its beat waits on RREADY low), must be at most 24
       cycles. The test also reports the longest wait for the deciding AR
       and how many lookups were sent while a read of the previous one was
       outstanding
   * - ``result_marks``
     - marked tenants among ready unmarked ones. Tenants ``T/2`` to ``T - 1``
       each queue 16 lookups behind TREADY and have two results taken, then
       tenants 0 to ``T/2 - 1``, idle until then, send one lookup each and
       TREADY stays high. No two marked results may leave one after the
       other while an unmarked tenant has a result left, and the bounds of
       Result credits hold. Three more passes split the tenants at random
   * - ``quota_changes``
     - ``SHARED_MAX`` and ``GUARANTEE`` raised and lowered under traffic
       against the contexts a tenant without credits holds, then ``WEIGHT``
       and ``GUARANTEE`` rewritten under a full backlog against the
       tenant's share of the read beats
   * - ``reset_first_cycle``
     - a lookup, a credit, an APB access and an update command offered at
       the release of ``rst_ni`` and in the first open cycle, and lookups
       that read memory from the first cycles after reset until long after
       any free-list initialization
   * - ``reset_mid_traffic``
     - four resets under traffic with reads outstanding, the memory model
       and the stream partners reset with the block, every port used in its
       first possible cycle afterwards
   * - ``apb_reset_edge``
     - ``rst_ni`` falls between two edges in the cycle in which an APB read,
       a refused write and a write show PREADY, with a requester that is not
       reset. PREADY, PSLVERR and PRDATA must keep their values until the
       rising edge and be low and zero from it through the reset. After the
       reset the requester either holds an access across its end, which must
       complete at the fourth or fifth edge after ``rst_ni`` rises with the
       write taking effect, or sets one up in the first open cycle, which
       must complete at the fifth
   * - ``random_init``
     - random traffic from a random start state
   * - ``registers``
     - programming from reset, every register, the statistics space and
       every PSLVERR case, with ``CHECK_STATUS`` read after each group
   * - ``error_status``
     - every ``ERR_STATUS`` cause alone (``BAD_TENANT`` in the small build
       only), with its tenant in ``ERR_TENANT`` and ``irq_o`` against
       ``IRQ_MASK``. A read, a write of zero and a write of ones to every
       other bit, reserved bits included, leave the cause, and its own clear
       removes it without changing ``ERR_TENANT``. A command's read error
       raises ``UPDATE`` alone, and a refused command of an absent tenant
       records that tenant. Then every cause at once, cleared one bit at a
       time in a random order. Last, ``UPDATE`` cleared with a saturating
       credit transfer 12 cycles before to 12 cycles after the clear's
       first access cycle, and ``CREDIT_OVERFLOW`` cleared with a refused
       command answered 35 cycles before to 28 cycles after it. The other
       cause must be set every time
   * - ``statistics``
     - the per-tenant counters from a random start state, listed below
   * - ``statistics_scope``
     - a tenant whose result waits for a credit gets none from transfers
       naming each other tenant number from 0 to 15 and keeps one credit
       stall every cycle. Requests of the tenants from ``T`` to 15 (small
       build) change no counter, ``CHARGED`` or ``SHARED_IN_USE``. ADD,
       next-hop change, DELETE, FILTER_WRITE, refused commands, a DELETE
       with a read error and an EPOCH_SWITCH of every tenant leave all five
       counters of every tenant at zero. Then 12 serial lookups per tenant
       between serial commands, the last tenant disabled, give exactly the
       model's lookups, reads and false-positive reads and no stall. Last,
       60 lookups per tenant beside one command per four lookups: every
       lookup count is exact, and every read count equals the ARs in the
       tenant's window less the reads of its commands' plans
   * - ``perf_throughput``
     - lookups per cycle against the memory bound, listed below
   * - ``perf_fairness``
     - read-beat shares against the weights, listed below
   * - ``perf_latency``
     - a tenant under its share against the memory latency, listed below
   * - ``fairness_weights``, ``fairness_large_weights``, ``fairness_heavy``
     - read-beat shares against the weights when the tenants' lookups make
       different numbers of reads, listed below
   * - ``sparse_service``
     - a tenant under its share against the AR channel's rate, listed below
   * - ``fairness_mixed``, ``latency_mixed``, ``fairness_bursty``
     - read-beat shares, lookup rate and latency when many lookups find no
       candidate or a tenant arrives in bursts, listed below

Every test also checks RREADY at the memory model. After reset RREADY may
be low in at most ``4 + ceil(n / 4)`` of any ``n`` consecutive cycles,
checked for every window that starts at one of the last 256 low cycles,
and only while a lookup that the reference model predicts to need no read
is between its request handshake and its result TVALID. A beat presented while RREADY is low must keep
RVALID, RID, RDATA, RRESP and RLAST until it is taken. The closing note of
every test gives the number of cycles with RREADY low. The update tests
take each lookup's read count from the update model at its acceptance (from
the bench's tables before the model holds them). A low cycle with only
lookups of unknown read count open cannot be checked, so it fails the test.
A lookup whose window overlaps an update command of its own tenant, from
the command's handshake to its response, can see the tables before or after
the command, so it counts as a lookup that may need no read.

Statistics
----------

After the traffic of ``random``, ``false_positive`` and ``statistics`` has
drained, the testbench reads every tenant's lookup, read and false-positive
read counters and compares them with the reference model, which counts
each admitted lookup's predicted reads and the reads of its candidates that
resolved as MISS. The ``statistics`` test adds these checks:

* every counter reads zero after reset, after a clear and after a reset in
  mid-traffic, and a clear written with 0 changes nothing;
* a tenant that is never given a credit has no credit stall before its
  first result is decided and one every cycle after it, and once its quota
  is held with lookups queued, one admission stall every cycle. Two reads
  of a counter 1,000 cycles apart must differ by exactly the cycles between
  them;
* tenants that always hold credits and never run out of contexts have no
  stall of either kind;
* LO and HI words are read back to back under traffic, with the other
  counter's LO read between a LO read and its HI read. Every lookup count
  must lie between the results already sent and the lookups accepted,
  every read count between the ARs seen eight cycles before the read and
  those seen after it, and neither may fall.

Note that no counter can reach bit 32 in simulation, so the HI word under
traffic is only shown to return the zero that its LO read captured. The
carry into the HI word is tested by the statistics unit testbench instead
(see below).

Performance targets
-------------------

Each target is measured in both builds, printed beside its target, and
fails its test when missed. Every tenant that is backlogged keeps two
requests waiting at the source, has credits to spare, and holds a
guarantee in proportion to its weight with nothing shared. The memory draws
each read's latency uniformly from 200 to 400 cycles and serves the reads
that are due in random order, one beat a cycle. The small build has four
tenants, so its runs keep four backlogged where the targets name 16. CI
runs each test on its fixed seed, and ``ARGS=+seed=N`` runs another.

.. list-table::
   :header-rows: 1

   * - test
     - measured
     - target
   * - ``perf_throughput``
     - results per cycle over 50,000 cycles, all tenants backlogged
     - 90% of the memory bound: 1 / (mean reads per lookup), capped at 1
       (large), and 1 / (2 x mean reads per lookup), capped at 0.5 (small),
       with the mean taken from the model's prediction of every lookup
       admitted in the window
   * - ``perf_fairness``
     - each tenant's share of the read beats over 100,000 cycles, with equal
       weights, with weights 16, 4 and 1 and 2 for the rest, and with equal
       weights and one tenant whose every bucket is linked and which draws
       eight times the others' share of keys that are false at every length
     - between 0.95 and 1.05 of its weight share. The loaded tenant must
       show at least four times the others' false positives per lookup
   * - ``perf_latency``
     - the last tenant sends one lookup at a time, 100 to 300 cycles after
       its previous result, each with at least one read and no overflow
       read, while every other tenant is backlogged. Its IPv6 family has a
       slot in every filter bank. Of its keys 54% are candidates at 2 to 8
       lengths and 6% at more than eight, all without a matching route. It runs the first
       half of 100,000 cycles on a bank whose budget covers every candidate
       and the second half on a bank with a budget of 3. The block's own
       time of each lookup, defined below
     - at most 24 cycles for lookups of up to eight needed reads, with
       lookups of more reported apart. In the same run the backlogged
       tenants reach 90% of their memory bound, and the ARs ask for at most
       256 beats plus one burst in any 256 cycles
   * - ``fairness_weights``
     - each tenant's share of the read beats over 100,000 cycles after 4,000
       cycles of warm-up, with the read mix below, first with weights 1, 2,
       3 and 4 repeating and then with equal weights
     - between 0.95 and 1.05 of its weight share
   * - ``fairness_large_weights``
     - the same with a weight of 250 for every tenant, then again with
       tenant 0's filters loaded until it makes four times its own
       false-positive reads per lookup, then with weights drawn from 40 to
       255
     - as above. The loaded tenant must show at least four times the
       false-positive reads per lookup that its sample showed before the load
   * - ``fairness_heavy``
     - the same with the read means spread from 0.94 to 2.45 reads per
       lookup, ``UPDATE_WEIGHT`` of 0 or 255 and no update command. The
       large build runs three draws of weights from 40 to 255, and the
       largest goes to the tenant whose routes' own filter bits give the
       fewest reads, which then takes the low end of the spread. The small
       build runs six draws of one weight from 64 to 255 for all four
       tenants, with tenant 0 loaded as in ``fairness_large_weights``. Each
       draw starts from its own seed, so a design change leaves the later
       draws' weights and tables as they were
     - as above
   * - ``sparse_service``
     - the other tenants backlogged with weight 1 and the read mix below, the
       last tenant sending one lookup at a time 100 to 300 cycles after its
       previous result, with ``BUDGET`` = ``B_MAX``, eight slots a family, no
       overflow bucket and about six candidates per lookup. For each lookup
       with up to eight needed reads, the cycles from the request handshake
       to the AR of the last needed read plus those from that read's last R
       beat to result TVALID, plus the cycles between that AR and that beat
       in which a beat of a needed read was presented with RREADY low
     - at most 24 cycles, the fixed path of 10 and 7 cycles and one cycle
       for each needed read after the first
   * - ``fairness_mixed``
     - each tenant's share of the read beats over 100,000 cycles after 4,000
       cycles of warm-up, with every tenant backlogged under the mixed keys
       below, first with equal weights, then with weights 1 to 4 repeating,
       then with weights drawn from 40 to 255. ``GUARANTEE`` is ``C`` x
       weight / (sum of weights), at least 1, and no update command is sent.
       The lookups per cycle of the same window, and the cycles with RREADY
       low and with RVALID high and RREADY low, are printed beside them
     - between 0.95 and 1.05 of its weight share, and at least 90% of the
       memory bound of ``perf_throughput`` for the lookups of the window
   * - ``latency_mixed``
     - tenants 1 and up backlogged with weight 1 under the mixed keys, and
       tenant 0 sending one lookup at a time, 1 to 40 cycles after its
       previous result, over 100,000 cycles. Tenant 0 has eight slots a
       family at lengths of at least 8 (IPv4) and 16 (IPv6), ``BUDGET`` =
       ``B_MAX``, regions of 8 words and no overflow bucket. Its keys are
       drawn so that every count from 0 to 8 needed reads is equally
       likely, using four keys made false at each count of its lengths for
       the long ones. The block's own time is measured as in
       ``sparse_service``
     - at most 24 cycles for lookups of up to eight needed reads (large) or
       up to four (small, whose fixed path is ``15 + 2n``, so longer ones
       are only printed). A lookup with no read has result TVALID within 24
       cycles of its request handshake in both builds
   * - ``fairness_bursty``
     - four tenants enabled with weight 1, ``GUARANTEE`` 64 and
       ``SHARED_MAX`` 0 under the mixed keys, tenant 0 with a filter density
       of 0.45. Tenants 1 to 3 are backlogged. Tenant 0 sends 68 lookups at
       once whenever it has had nothing outstanding for 150 to 600 cycles.
       The shares are taken over 100,000 cycles after 4,000 of warm-up
     - each of tenants 1 to 3 between 0.95 and 1.05 of an equal third of
       the read beats that tenant 0 left
   * - ``perf_update``
     - every tenant backlogged, a quarter of the buckets linked, results per
       cycle over their memory bound in 150,000 cycles without updates and
       then in 150,000 cycles with one command per 64 accepted lookups
     - the ratio falls by at most ``UPDATE_WEIGHT / (UPDATE_WEIGHT + sum of
       the tenant weights)``, which is 1/17 with 16 tenants of weight 1
       (1/5 in the small build). The commands answered in the window trail
       those offered by at most ``U``

Read mix
~~~~~~~~

In ``perf_fairness`` every tenant has the same slot counts, table size and
mix of keys, so every tenant makes about the same number of reads per
lookup, and an arbitration whose shares depend on that number still gives
every tenant its weight share there. The fairness tests and
``sparse_service`` therefore give each backlogged tenant a read mix of its
own, with ``BUDGET`` 4:

* 4 to 8 valid slots per family, tables of 64 to 256 buckets and filter
  regions of 4 or 8 words;
* 30 to 60 routes, and up to half of the primary buckets linked to empty
  overflow buckets in the upper half of the window;
* lookups of which 90% fall under a route and the rest are random keys;
* filter bits set at random beyond the routes' own. The density of each
  tenant is found by bisection on 1,500 sample lookups and the reference
  model's prediction of their reads, so that the tenants' means are spread
  evenly from 1.1 to 2.6 reads per lookup in a random order.

The loaded tenant of ``fairness_large_weights`` has eight slots per family
and is first fitted to 0.5 false-positive reads per lookup, then loaded to
4.5 times that on its sample. Each test prints every tenant's weight,
guarantee, reads and false-positive reads per lookup, beats and ratio. It
also prints the mean cycles from request to result, the lookups open on
average (those cycles summed over the window's results, divided by the
window) and the mean cycles from AR to last R beat, which tell whether a
tenant below its share was held by its contexts, by the read grant or by
the memory.

Mixed keys
~~~~~~~~~~

``fairness_mixed``, ``latency_mixed`` and ``fairness_bursty`` keep the
table shapes of the read mix above but do not fit a density. Apart from
tenant 0 of ``latency_mixed``, every tenant has ``BUDGET`` 4, 4 to 8 valid
slots per family, tables of 64 to 256 buckets, up to half of them linked to
overflow buckets, filter regions of 1 to 8 words and 30 to 60 routes. Each
filter bit that no route sets is set with a chance of 0.25. A request's
family is drawn at random, and its key falls under one of the tenant's
routes of that family with a chance of 0.6 and is random otherwise. A probe
needs three filter bits, so most random keys find no candidate, and about a
quarter of the lookups (22 to 35% by run) need no read while the rest need
one to several. Each test prints that fraction.

A tenant's contexts are not visible at the ports, so ``fairness_bursty``
prints the lookups between request handshake and result instead, on
average and as the fraction of cycles with 64 or more. That count includes
lookups still waiting in the ingress queue, so it is an upper bound on the
contexts held.

Latency measure
~~~~~~~~~~~~~~~

The memory model records at each AR handshake the latency it drew for the
read, as the cycles to the first cycle in which the read's data may be sent.
That latency plus one cycle for each beat after the first is the read's
memory latency, the time from AR to last beat that the read would take with
the R channel to itself. A lookup's memory latency is the sum, over its
rounds, of the memory latency of the needed read of that round that would
end last. The needed reads are the primaries of every candidate up to the
one that decides the lookup, and they are matched to the light tenant's ARs
by bucket address. The rest of the time from the request handshake to
result TVALID is the block's own, including every cycle in which a needed
beat is presented while RREADY is low. ``perf_latency`` subtracts only the
drawn latencies, and ``decision_run`` and ``decision_loaded`` measure lookups
without reads, so these tests count such cycles as the block's by
construction.

For example, a lookup accepted in cycle 1,000 makes three reads in its first
round, with ARs in cycles 1,010 to 1,012 and memory latencies of 250, 390
and 300 cycles, and one in its second round, with its AR in cycle 1,408 and
a memory latency of 210. The second read of the first round would end last,
in cycle 1,401, so the lookup's memory latency is 390 + 210 = 600 cycles. A
result valid in cycle 1,625 leaves 25 cycles to the block, one over the
target, however late the beats actually came.

A read's wait for the R channel past its memory latency is therefore the
block's, as the requirements count it. At the throughput target the memory's
return queue is loaded at 90 to 100%, mostly by the backlogged tenants' own
reads. The block could shorten that wait by throttling them, and it could
lengthen it for everybody by granting faster than the R channel returns, so
the test also checks both:

* The memory model counts the beats that the ARs ask for (``ARLEN`` + 1
  each) over every span of 256 cycles of the run, and the test allows 256
  plus one burst (``beats_per_bucket``). The burst is allowed because a
  pacer at the full beat rate grants a whole read once its first beat is
  covered, so a span that starts at a grant can hold one read more than its
  cycles pay for.
* The backlogged tenants must reach 90% of the memory bound of
  ``perf_throughput`` in the same run.

The 24-cycle check applies to lookups of up to eight needed reads. A lookup
of more needs at least ``16 + n`` cycles in one round, because the AR
channel takes one address a cycle, so these lookups are measured apart and
only reported. The test prints the distribution of the block's own time and
of its parts (request to the first AR, last needed R beat to TVALID, the
needed reads' wait for the R channel past their memory latency, stall
cycles with RVALID high and RREADY low), the worst case by needed reads, by
rounds and by bank, and beside the target the lookup's memory latency and
the time from AR to last beat of the needed read that returned last, each
as mean, 99th percentile and worst.

Every performance test also prints the reads outstanding between AR and
last R beat, which is the occupancy of the read slot pool seen at the
ports, and the reads that are due and wait for the R channel, each as mean
and maximum.

The memory model keeps every read whose drawn latency has passed, and whose
two halves have been taken from the memory image, in one pool of due reads.
Each cycle it presents one beat of a read picked at random from that pool.
In the small build the two beats of a read are picked separately, so beats
of different reads interleave. Random order is legal AXI, because reads of
different IDs may return in any order, and it exercises the read tracker's
reordering. As a model of how long a read waits it is harsh, because a due
read's wait has a long tail and no bound, where a real memory returns
finished reads about in the order in which they finish. The latency
measure charges that wait to the block, so ``perf_latency`` is harder to
meet against this model than against such a memory.

Update measure
~~~~~~~~~~~~~~

``perf_update`` compares each window's lookup rate with the memory bound of
that window's own lookups, because a lookup's read count depends on the
tables that the commands change. The bound is the one of
``perf_throughput``, with every lookup's read count predicted by the update
model at its acceptance. The ratio without updates is the reference, and
the fall of the ratio with updates is checked against the update share.
The commands also keep the tables steady. A fifth of them change the next
hop of a starting route. The rest alternate between deleting a churn route
and adding a new one. The tables start with four churn routes per tenant,
on random tenants, so the route count never moves by more than one.
Every ADD and DELETE carries the filter word that software computes from
its counting filter, so a DELETE clears the bits whose count drops to zero.
Every tenant is enabled, and the filter regions and windows of the tenants
are disjoint. Writes answer after 200 to 400 cycles.

Both parts matter. Tables that grow during the window raise the reads per
lookup, and the lookup rate then falls for that reason alone while its ratio
to the memory bound hardly moves.

The engine must keep pace with the commands offered. Over the window the
commands answered may trail those offered by at most ``U``, the commands in
flight. The test prints the commands waiting at the source, the commands
between acceptance and response, and for ADD and DELETE the mean time to
the first write, to the last write response and to the response. Each
write is matched to its command by AWID and bucket.

Five more runs use the same windows. ``perf_update_double`` offers one
command per 32 lookups, twice the target's rate, and only reports its
figures. ``perf_update_replace_one_tenant`` and
``perf_update_replace_spread`` replace routes at the target's rate: each
ADD of a new route is followed by a DELETE of the oldest churn route of the
same tenant, all in tenant 0 in the first run and with the tenants in turn
in the second. They are held to the same two checks as ``perf_update``.
``perf_update_replace_one_tenant_double`` and
``perf_update_replace_spread_double`` offer the same mixes at twice the
rate and, like ``perf_update_double``, only report their figures. The
replaced and the new route rarely nest, so a DELETE that waits only for
earlier commands of nesting routes can share a flip with the DELETE ahead
of the ADD between them. A DELETE that waits for every earlier ADD of its
tenant cannot, and then one tenant's DELETEs are served one at a time.

Figures
~~~~~~~

The figures below come from the first simulator, for the fixed seed of
each test and for other seeds, each run with ``make test-one TEST=<test>
BUILD=<build> ARGS=+seed=N``. The ``perf_latency`` rows were measured with
the latency measure above on the fixed seed and on seeds 1 to 20. The
memory's return order sets how long a needed read waits for the R channel,
so these are examples, not bounds. The update rows' figures for seeds 1 to
4 and the most commands held were measured on an earlier RTL (commit
01bc340) and have not been run again. The fall is that of the lookup rate
over its memory bound, and the pace is the commands answered over those
offered in the window.

.. list-table::
   :header-rows: 1

   * - figure
     - build
     - fixed seed
     - seeds 1 to 4
   * - ``perf_latency`` block's own time at worst, up to eight needed reads (target 24)
     - large
     - 92
     - 70 to 135 (seeds 1 to 20)
   * - ``perf_latency`` block's own time at worst, up to eight needed reads (target 24)
     - small
     - 130
     - 85 to 180 (seeds 1 to 20)
   * - ``perf_latency`` block's own time at worst, more than eight needed reads
     - large
     - 264
     - 47 to 221 (seeds 1 to 20)
   * - ``perf_latency`` block's own time at worst, more than eight needed reads
     - small
     - 138
     - 61 to 179 (seeds 1 to 20)
   * - ``perf_update`` fall (target 5.88%)
     - large
     - 1.51%
     - 1.39%, 1.29%, 1.56%, 1.72%
   * - ``perf_update`` fall (target 20%)
     - small
     - 1.12%
     - 1.46%, 0.64%, 0.89%, 1.51%
   * - ``perf_update`` pace
     - large
     - 2,091 of 2,090
     - 2,306 of 2,308, 2,292 of 2,308, 2,111 of 2,112, 2,201 of 2,196
   * - ``perf_update`` pace
     - small
     - 922 of 926
     - 1,200 of 1,210, 878 of 878, 770 of 768, 1,053 of 1,047
   * - ``perf_update`` most commands held (queue of 128)
     - large
     - 49
     - 40, 48, 56, 48
   * - ``perf_update`` most commands held (queue of 64)
     - small
     - 25
     - 29, 31, 20, 34
   * - ``perf_update_double`` pace and fall, no target
     - large
     - 4,278 of 4,553, 2.81%
     -
   * - ``perf_update_double`` pace and fall, no target
     - small
     - 1,715 of 1,754, 1.99%
     -
   * - ``perf_update_replace_one_tenant`` pace and fall
     - large
     - 2,228 of 2,229, 1.36%
     -
   * - ``perf_update_replace_one_tenant`` pace and fall
     - small
     - 884 of 885, 0.96%
     -
   * - ``perf_update_replace_spread`` pace and fall
     - large
     - 2,312 of 2,308, 1.52%
     -
   * - ``perf_update_replace_spread`` pace and fall
     - small
     - 1,004 of 1,006, 1.22%
     -
   * - ``perf_update_replace_one_tenant_double`` pace and fall, no target
     - large
     - 3,804 of 4,569, 2.45%
     -
   * - ``perf_update_replace_one_tenant_double`` pace and fall, no target
     - small
     - 1,338 of 1,844, 1.51%
     -
   * - ``perf_update_replace_spread_double`` pace and fall, no target
     - large
     - 3,938 of 4,424, 2.46%
     -
   * - ``perf_update_replace_spread_double`` pace and fall, no target
     - small
     - 1,864 of 2,295, 1.97%
     -

The latency target is missed in both builds. On the fixed seed 53 of 124
lookups of up to eight needed reads spent more than 24 cycles in the block
(large) and 79 of 137 (small). Lookups with one read took up to 60 cycles
(large) and 80 (small), and the needed reads of a lookup waited up to 43
cycles (large) and 99 (small) for the R channel past their memory latency,
a wait that the memory's return order sets. In the same runs the backlogged tenants reached
93% of their memory bound in both builds, and the ARs asked for at most 248
beats in 256 cycles (250 in the small build), within the limit of 256 plus
one burst.
Both builds keep pace in ``perf_update`` and in the two replacement runs
at the target's rate. The commands held are those between acceptance and
response, so they include the skid buffer, the start stage and the response
queue besides the retirement queue. At twice the rate ``perf_update_double``
trails by 275 commands in the large build and 39 in the small one, and the
replacement mixes trail by 431 to 765 commands in both builds.

``perf_throughput`` reaches 0.428 lookups per cycle against a bound of 0.456
in the large build (94%) and 0.244 against 0.261 in the small one (93%), and
``perf_fairness`` passes in both builds. Its loaded tenant draws eight times
the others' share of false keys, because five times the share gives fewer
than four times their false positives per lookup in the large build.

Known failures
--------------

A failing top-level test stays in the suite and is named, with its reason,
in ``dv/tb/known_failures.txt``, and a failing unit testbench run in
``dv/unit/known_failures.txt``. The top-level list names ``perf_latency``
in both builds, and the unit list names none.

``fairness_heavy`` passes in both builds on its fixed seed (0.995 to 1.005),
and on seeds 1 to 5 in the large build (0.980 to 1.016). In the small build
it passes on seeds 1, 2, 4 and 5 (0.990 to 1.004) and fails on seed 3, where
tenant 3, of the fewest reads (0.945 a lookup) with one weight of 91 for
all four tenants, gets 0.928 of its share. On seeds 1 to 5,
``fairness_weights`` gives 0.998 to 1.002 (large) and 0.961 to 1.020
(small), ``fairness_large_weights`` 0.993 to 1.011 and 0.987 to 1.007, and
``perf_fairness`` 1.000 in both builds. A large run takes about 57 s and a
small run about 45 s.

``update_spare_after_failed_read``, ``update_spare_failed_before_accept``
and ``update_spare_after_failed_check`` pass in both builds (design review
cases 44 and 45). ``update_random`` sees 27 ADDs (large) and 76 (small)
refused at the spare write behind failures that wrote nothing, and the
scoreboard expects each of them.

Second simulator
~~~~~~~~~~~~~~~~

``make test-sim`` builds the same harness in the second simulator and runs
the whole top-level list against ``dv/tb/known_failures.txt``, in the large
and small builds and with the reduced build's three tests. Its model of the
large build runs slower than the first simulator's, so each run may take
an hour (``TB_SIM_TIMEOUT``) instead of the 900 s of ``make test``.

The list last ran on commit a2d5d69, the RTL before the skipped R beats,
the credit bands and the admission mark, as ``make test-sim TB_JOBS=2`` in
51 minutes 41 seconds on a machine shared with other work. 173 of the 177 runs passed, and
the other four were the listed known failures of that RTL. The list has not
run in the second simulator on the current RTL.

No mutant survives as a known issue. Every counting row is killed, proved
equivalent or waived, as described under Coverage and mutants.

Updates
-------

The update tests drive the command stream with the update agents of
``dv/tb/tb_agents.cpp`` beside the lookup traffic. The memory model takes
AW, W and B with random ready, random latency and B responses reordered
across AWIDs, and checks the AW attributes and that an AWID has one write
outstanding at most. WSTRB is applied byte by byte, and
each 32-byte half of a write reaches the memory at its own cycle between the
last W beat and BVALID. Each half of a read is taken from the memory at its
own cycle between AR and the data, so a read can be torn between halves
around a write. A test can pick those cycles for one bucket (upper half at
the AR, header half last), and it can answer any chosen write with SLVERR,
which then changes nothing.

The update harness fails and stops a test when commands are outstanding
and no update response has arrived for 100,000 cycles, not counting the
cycles in which the test holds a port or a tenant's credits. The longest
wait over the update tests on their fixed seeds and on seeds 1 to 4 was
13,582 cycles (``update_random`` in the large build, a DELETE waiting for
its tenant's drain).

The update model (``dv/model/swl_model_update.cpp``) applies each command
when its response arrives, in command order, to its own memory image, the
filter words, the trie and the active bank. It gives the expected status
and step of every command. An ADD's spare is refused when a command of its
tenant that failed, with any status, had not responded before the first
cycle in which the testbench presented the ADD. After a test the memory
must match the model in every header bit and every valid entry. An entry
with length 255 must match byte for byte, so a spare's free entries are
zero apart from that length.

A lookup *overlaps* a command when it is accepted before the command's
response and its result leaves after the command was accepted. A lookup
that overlaps nothing must give exactly the transaction model's result and
read count. Otherwise the result must be the longest match over some set of
the overlapping commands that cover its key, where a DELETE in the set
brings every earlier command of its tenant with it. Every command in the
set covers the key, so its route nests with the DELETE's, and a DELETE
writes only after the earlier ADDs of nesting routes have passed their
filter step and the tenant's lookups admitted before then have been
decided. When an EPOCH_SWITCH of the tenant
overlaps, either bank is allowed, unless the test has seen the lookup take
a context before the switch. Read counts of
overlapping lookups cannot be exact, so each tenant's reads are checked
against a range: exact for the lookups that overlap nothing and for the
commands' own bucket reads, and for each overlapping lookup between the
smaller and the larger prediction from the tables at its acceptance and at
its result, widened by three reads for every overlapping command of its
tenant. The update tests use budgets of ``B_MAX``, so one round covers every
candidate and the widening holds.

Every counterexample of the update ordering models has a top-level test
that drives the same case through the block's ports. The test is named
beside each run under Model runs.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``update_random``
     - ADD, next-hop change and DELETE streams beside random lookups, with
       backpressure and random latency on every port
   * - ``update_bucket_race``
     - commands on the buckets that a steady stream of lookups is reading
   * - ``update_torn_slot``
     - DELETE X then ADD Y into the same entry, lookups of X with the entry
       half read before the header half; X is never found once the DELETE
       has answered
   * - ``update_overflow``
     - full bucket with and without a spare, spare linked, overflow inserts,
       full overflow, next hop in the overflow bucket (also with a free
       entry in the primary), overflow emptied and unlinked, relinked
   * - ``update_longer_add``, ``update_delete_fence``
     - ADD of a longer prefix and DELETE of the shorter one back to back,
       for two tenants at once in the first and with the ADD's write
       responses held for 300 cycles in the second; no lookup under the key
       falls to the default route
   * - ``update_delete_group``
     - ADD of a /24 and DELETEs of the /16 and /8 routes above it back to
       back, with write responses held for 300 cycles, so that the two
       DELETEs can share a flip; no lookup under the /24 gets the /8 route,
       the default route or a miss
   * - ``update_delete_burst``
     - eight DELETEs of one tenant on different buckets under lookups of
       their routes, with reads of 300 cycles; the first writes come in at
       most two clusters, one per shared flip
   * - ``update_delete_readd``
     - DELETE B and DELETE C sharing a flip, an ADD into C's bucket behind
       C's lock, then DELETE A and a new ADD of A behind A's lock, under
       lookups of all four routes
   * - ``update_delete_group_epoch``
     - two DELETEs, an EPOCH_SWITCH of their tenant and two more DELETEs;
       the switch waits for the first pair, and the second pair for the
       switch
   * - ``update_delete_group_tenants``
     - the replacement of ``update_delete_group`` in two tenants at once,
       with the commands interleaved; no lookup under either /24 gets the
       shortest route, the default route or a miss
   * - ``update_delete_nested_pair``
     - DELETE of a /16 and then of the /24 under it, with every read of the
       /16 bucket held for 2,000 cycles and lookups under the /24; no lookup
       gets the /16 route. In the reverse order the /16 route is allowed and
       counted
   * - ``update_bad_tenant_in_group``
     - commands of tenants 6 and 15 between two DELETEs of tenant 2 (small
       build, where they are above ``T``); every command retires with the
       model's status and the DELETEs are not held
   * - ``update_spare_reuse``
     - a DELETE that empties and unlinks an overflow bucket, then an ADD
       that takes it as its spare under another primary; the spare is
       written after the unlink's write response and the route survives
   * - ``update_spare_unused``
     - the free entries of a new spare carry length 255, and a /0 route
       added there is never seen with next hop 0 by torn reads
   * - ``update_unwritten_entry``
     - an all-zero entry is not free (``UpdErrFull``, nothing written), one
       with length 255 is
   * - ``update_length_write_error``
     - a DELETE whose length write fails leaves an entry that is not free,
       and the deleted key is never found
   * - ``update_same_bucket``
     - two ADDs of one key in consecutive cycles; the second reads the
       bucket only after the first's last write response
   * - ``update_slow_head``
     - a bucket read held for 2,000 cycles ahead of 5 ``U`` fast commands;
       command TREADY drops, nothing hangs, responses stay in order
   * - ``update_fence_liveness``
     - ADD and DELETE pairs while the tenant's lookups stop at random; every
       command answers within 2,000 cycles of the last result
   * - ``update_replace_covering``
     - ADD of a /16 and DELETE of the /24 under it, the covered route
       replaced by the covering one, with the ADD's filter step held behind
       a slow ADD of a route that nests with neither in half the rounds; no
       lookup under the /24 gets the default route or a miss
   * - ``update_delete_behind_adds``
     - ADD of a /24 and of a /8 and DELETE of the /16 between them, with and
       without a slow ADD ahead; no lookup under the /16 gets the default
       route or a miss, and the scoreboard allows the /8 only outside the
       /24
   * - ``update_delete_past_add``
     - a DELETE behind an ADD of its tenant whose route does not nest with
       its own and whose bucket read takes 2,000 cycles writes before that
       read returns
   * - ``update_delete_group_split``
     - DELETE P, ADD Q and DELETE R on routes that do not nest, with Q's read
       taking 2,000 cycles: P and R write in one flip before Q's read
       returns. Then a slow DELETE P, ADD X (/24) and DELETE R (/16 above
       it): R writes after X's last write response, and no lookup under X
       gets the /8 route, the default route or a miss
   * - ``update_delete_behind_filter_write``
     - Y (/16) in the table, then ADD X (/24 under it) without its filter
       word, a slow ADD Q that nests with neither, the FILTER_WRITE that
       sets X's bit and DELETE Y, all behind a slow ADD of tenant 1 that
       holds the responses back. Y writes only after Q's read has returned,
       and no lookup under X gets the default route or a miss
   * - ``update_delete_freed_add``
     - a slow ADD Q, ADD X (/24), ``U`` - 1 next-hop changes of tenant 1 and
       DELETE Y (/16 above X), so that Y starts after X has freed its
       context while X's filter word waits behind Q. Y writes only after Q's
       read has returned, and no lookup under X gets the default route or a
       miss
   * - ``update_delete_nested_consecutive``
     - DELETE of a /16 (or /48) and of the /24 (or /64) under it, taken in
       consecutive cycles with the /16 bucket's reads held for 2,000
       cycles. The second DELETE reads its bucket only after the first's
       last write response, and no lookup under the /24 gets the /16 route
   * - ``update_epoch_mid_group``
     - DELETE P, a slow ADD Q, an EPOCH_SWITCH and DELETE R, none nesting;
       R writes only after Q has responded
   * - ``update_spare_after_failed_delete``
     - a DELETE of the last route of an overflow bucket that fails its
       header write (first run) or its length write (second run), then an
       ADD naming that bucket as its spare. The ADD is refused at the spare
       write, and the bucket stays linked under its first primary only
   * - ``update_spare_failed_tenants``
     - failed DELETEs of tenants 1 and 2 in flight together: an ADD of
       tenant 3 needing a spare succeeds, ADDs of tenants 1 and 2 needing a
       spare are refused at the spare write
   * - ``update_spare_failure_responded``
     - a failed DELETE that has responded before the ADD is sent: the ADD
       takes a fresh spare and succeeds
   * - ``update_spare_after_failed_read``
     - a DELETE that fails its overflow read, then an ADD naming that
       overflow bucket as its spare; the ADD is refused and the route stays
   * - ``update_spare_failed_before_accept``
     - an ADD naming the bucket of a failing DELETE, presented while
       responses are held and the engine is full, and taken after the
       DELETE's response; the ADD is refused
   * - ``update_spare_after_failed_check``
     - a DELETE refused at its check for a filter word outside the regions,
       and a DELETE of an absent route, each followed at once by an ADD that
       needs its spare. Both ADDs are refused at the spare write, and the
       overflow bucket stays linked under its first primary only
   * - ``update_held_one_tenant``
     - update responses held while every command is of one tenant, more
       of them than the retirement queue holds; every command answers with
       the model's status once responses are released, and no assertion of
       the design fails
   * - ``update_delete_other_tenant``
     - a DELETE behind another tenant's ADD whose bucket read takes 2,000
       cycles writes before that read returns; responses stay in order
   * - ``update_reset``
     - reset with commands, writes and lookups in flight, then fresh tables
       and traffic
   * - ``update_epoch_renumber``
     - fresh region and buckets for a new length, then a switch with up to
       500 lookups in flight (``C`` - 8 in the small build); lookups keep
       the bank they were admitted with
   * - ``update_epoch_credits``
     - a switch of a tenant without credits while other tenants' commands
       and lookups complete, a second switch refused as drain busy, a
       switch after the drain
   * - ``update_epoch_refused``
     - a switch during a drain, a switch that renumbers lengths in the
       active region, a switch to a bank failing its checks
   * - ``update_epoch_random``
     - switches of random tenants between banks with different default
       routes beside ADD and DELETE streams and lookups that often miss; a
       switch may meet the previous drain
   * - ``update_errors``
     - every refusal: opcode, tenant, bucket and overflow pointer outside
       the window, spare outside the window or in a table, filter word
       outside the regions, length, full buckets, entry not found, drain
       busy, configuration check, read error responses
   * - ``update_check_rows``
     - the checks at a command's start with several rows failing at once,
       where the first decides (length before window, window before spare
       and filter word, spare before filter word, opcode before all), and
       fields that a row does not name for the operation: a DELETE with a
       spare outside the window or in a table, FILTER_WRITE and
       EPOCH_SWITCH with every route field wrong, ADD and DELETE with a
       filter word outside the regions and ``filter_valid`` clear. Spares one
       bucket below and in the last bucket of the window, in the shadow
       bank's IPv4 table (refused) and in a table of a family without slots
       (taken). A word that an ADD without ``filter_valid`` or a switch
       carries is not written, and one of a FILTER_WRITE without
       ``filter_valid`` is, each shown by a lookup of a key probing it
   * - ``update_write_errors``
     - SLVERR on every write of ADD, spare and DELETE: status, step, later
       writes and the filter word skipped, then a retry
   * - ``update_rsp_backpressure``
     - update response TREADY held low: no response, commands stop being
       taken, lookups keep completing
   * - ``perf_update``
     - the update target, under Performance targets

Model runs
~~~~~~~~~~

``make model`` runs the Murphi models of the update ordering (see the
interface specification, "Model checking") outside continuous integration,
together with the flow table's commit model. Each run takes one model with
its constants set by ``dv/murphi/run_models.sh``, generates the checker
with rumur, compiles it with ``-O2 -mcx16`` and explores every state with
two threads, within 300 seconds. A pass run must finish without an error.
A variant run removes one wait or rule and must end in a counterexample,
which shows that the wait is needed. A run that cannot be built, crashes,
reads an undefined value or reaches the limit fails whatever it was
expected to do. ``make model MURPHI_JOBS=2`` runs two models at a time.

The figures below come from one run of ``make model MURPHI_JOBS=2`` on
commit 68998be, which took 20 minutes. The machine was shared with
other jobs (load average about 10 to 18 on 8 cores), so the times are
wall-clock times under that load and longer than on an idle machine. A
variant run stops at its first counterexample, so its states are those
explored up to it.

.. list-table::
   :header-rows: 1

   * - run
     - what it checks
     - expected
     - states
     - seconds
     - top-level test
   * - ``messages``
     - all 17 scripts of the one-tenant message model with the waits of
       the rule
     - pass
     - 67,226
     - 3
     -
   * - ``messages_symmetric_compare``
     - the same with the start compare also holding a DELETE for an
       earlier DELETE of a longer route and for an earlier ADD of a
       nesting route, as the engine may
     - pass
     - 60,850
     - 3
     -
   * - ``messages_pipelined_fence``
     - filter words in command order ahead of the responses, a DELETE's
       own word before its bucket writes (not used by the engine)
     - pass
     - 38,492
     - 2
     -
   * - ``pipeline``
     - one-tenant pipeline, every script of four commands, every route of
       the key
     - pass
     - 336,998
     - 41
     -
   * - ``pipeline_other_routes``
     - one-tenant pipeline, every script of three commands, each route of
       the key or nesting with none
     - pass
     - 243,545
     - 29
     -
   * - ``tenants_replacement``
     - two-tenant message model, interleaved replacements by longer
       routes (script 1)
     - pass
     - 3,527,105
     - 99
     -
   * - ``tenants_spare``
     - overflow buckets emptied and reused as spares in both tenants
       (script 2)
     - pass
     - 1,440,410
     - 40
     -
   * - ``tenants_one_word``
     - ADD, DELETE and ADD of one key on one word beside an ADD of the
       other tenant (script 3)
     - pass
     - 1,416,666
     - 42
     -
   * - ``tenants_delete_pair``
     - nested DELETE pair of one tenant around a replacement of the other
       (script 4)
     - pass
     - 2,759,589
     - 85
     -
   * - ``tenants_short_replacement``
     - replacement by a shorter route in one tenant and by a longer one
       in the other (script 5)
     - pass
     - 3,471,706
     - 121
     -
   * - ``tenants_other_route``
     - a DELETE that overtakes an ADD of a route that does not nest,
       beside a replacement of the other tenant (script 6)
     - pass
     - 1,220,779
     - 46
     -
   * - ``tenants_pipeline_aab_one_bucket``
     - two-tenant pipeline, tenant order AAB, A's commands on one bucket
     - pass
     - 100,927
     - 53
     -
   * - ``tenants_pipeline_aab_nested``
     - order AAB, A's commands on two buckets with nesting routes
     - pass
     - 115,797
     - 86
     -
   * - ``tenants_pipeline_aab_apart``
     - order AAB, A's commands on two buckets with routes that do not
       nest
     - pass
     - 138,658
     - 81
     -
   * - ``tenants_pipeline_aba_one_bucket``
     - order ABA, A's commands on one bucket
     - pass
     - 130,071
     - 71
     -
   * - ``tenants_pipeline_aba_nested``
     - order ABA, nesting routes
     - pass
     - 138,319
     - 84
     -
   * - ``tenants_pipeline_aba_apart``
     - order ABA, routes that do not nest
     - pass
     - 147,413
     - 94
     -
   * - ``tenants_pipeline_abb_one_bucket``
     - order ABB, B's commands on one bucket
     - pass
     - 105,007
     - 48
     -
   * - ``tenants_pipeline_abb_nested``
     - order ABB, nesting routes
     - pass
     - 117,828
     - 61
     -
   * - ``tenants_pipeline_abb_apart``
     - order ABB, routes that do not nest
     - pass
     - 133,973
     - 64
     -
   * - ``messages_no_bucket_lock``
     - without the bucket lock (script 3)
     - counterexample
     - 189
     - 0
     - ``update_same_bucket``, ``update_delete_readd``
   * - ``messages_no_fence``
     - without the DELETE fence (script 1)
     - counterexample
     - 251
     - 0
     - ``update_delete_fence``
   * - ``messages_turn_no_longer_add``
     - turn without the wait for an earlier ADD of a longer route under
       the DELETE's (script 1)
     - counterexample
     - 339
     - 0
     - ``update_delete_fence``, ``update_delete_behind_adds``
   * - ``messages_turn_no_shorter_add``
     - turn without the wait for an earlier ADD of a shorter route above
       the DELETE's (script 10)
     - counterexample
     - 198
     - 0
     - ``update_replace_covering``
   * - ``messages_turn_no_filter_write``
     - turn without the wait for an earlier FILTER_WRITE (script 13)
     - counterexample
     - 419
     - 0
     - ``update_delete_behind_filter_write``
   * - ``messages_turn_live_adds``
     - turn that counts a nesting ADD only while it holds a context
       (script 8)
     - counterexample
     - 2,547
     - 0
     - ``update_delete_freed_add``
   * - ``messages_no_cover_wait``
     - without the start wait for an earlier covering DELETE (script 9)
     - counterexample
     - 893
     - 0
     - ``update_delete_nested_pair``
   * - ``messages_no_spare_wait``
     - spare written without waiting for earlier write responses (script
       5)
     - counterexample
     - 460
     - 0
     - ``update_spare_reuse``
   * - ``messages_no_spare_refusal``
     - spare used after an earlier failed write (script 14)
     - counterexample
     - 1,022
     - 0
     - ``update_spare_after_failed_delete``
   * - ``messages_spare_write_failures_only``
     - spare refusal that counts only failed writes, after a DELETE whose
       overflow read fails (script 15)
     - counterexample
     - 1,803
     - 0
     - ``update_spare_after_failed_read``
   * - ``messages_spare_sample_at_handshake``
     - spare refusal sampled at the ADD's handshake instead of its first
       presented cycle, with the ADD taken after the failed DELETE's
       response (script 17)
     - counterexample
     - 435
     - 0
     - ``update_spare_failed_before_accept``
   * - ``messages_spare_rest_zero``
     - spare written with its unused entries zero (script 5)
     - counterexample
     - 13,008
     - 0
     - ``update_spare_unused``
   * - ``messages_free_any_length``
     - any entry with a clear valid bit taken as free (script 7)
     - counterexample
     - 1,634
     - 0
     - ``update_length_write_error``
   * - ``messages_table_zero``
     - a new table filled with zeros (script 6)
     - counterexample
     - 96
     - 0
     - ``update_unwritten_entry``
   * - ``messages_pipelined_no_fence``
     - the pipelined variant without the fence (script 8)
     - counterexample
     - 2,752
     - 0
     - ``update_delete_fence`` (the fence alone)
   * - ``pipeline_queue_at_free``
     - retirement queue entry taken when the context is freed
     - counterexample
     - 355,446
     - 44
     - ``update_slow_head``
   * - ``pipeline_no_lock_bypass``
     - registered lock compare that misses the command started in its
       cycle
     - counterexample
     - 4,255
     - 1
     - ``update_same_bucket``
   * - ``pipeline_fence_drops_decision``
     - fence snapshot that keeps a lookup decided in the snapshot cycle
     - counterexample
     - 17,519
     - 1
     - ``update_fence_liveness``
   * - ``pipeline_no_cover_wait``
     - without the start wait for an earlier covering DELETE
     - counterexample
     - 7,367
     - 1
     - ``update_delete_nested_pair``
   * - ``pipeline_cover_no_bypass``
     - covering compare that misses the DELETE started in its cycle
     - counterexample
     - 8,264
     - 0
     - ``update_delete_nested_consecutive``
   * - ``pipeline_turn_no_nested_add``
     - turn without the wait for earlier ADDs of nesting routes
     - counterexample
     - 49,478
     - 2
     - ``update_delete_fence``, ``update_replace_covering``
   * - ``pipeline_turn_no_write_less``
     - turn without the wait for earlier commands without writes
     - counterexample
     - 62,342
     - 2
     - ``update_delete_behind_filter_write``, ``update_epoch_mid_group``
   * - ``pipeline_turn_live_adds``
     - turn that counts a nesting ADD only while it holds a context
     - counterexample
     - 144,830
     - 6
     - ``update_delete_freed_add``
   * - ``tenants_shared_word``
     - the tenants' bits of one length in one filter word (script 1)
     - counterexample
     - 141,645
     - 1
     - ``isolation_filter_words`` (refused)
   * - ``tenants_shared_spare``
     - each tenant's spare the other tenant's overflow bucket (script 2)
     - counterexample
     - 55,671
     - 1
     - ``update_errors`` (refused)
   * - ``tenants_turn_other``
     - turn waiting for the other tenant's ADDs instead of its own
       (script 1)
     - counterexample
     - 46,608
     - 1
     - ``update_delete_other_tenant``, ``update_delete_group_tenants``
   * - ``tenants_fence_other``
     - fence waiting for the other tenant's lookup instead of its own
       (script 1)
     - counterexample
     - 33,881
     - 1
     - ``update_delete_fence``, ``update_delete_group_tenants``
   * - ``tenants_spare_other``
     - spare waiting for the other tenant's write responses (script 2)
     - counterexample
     - 33,160
     - 1
     - ``update_spare_reuse``
   * - ``tenants_filter_other``
     - filter step ordered by the other tenant's commands (script 3)
     - counterexample
     - 35,152
     - 1
     - ``update_delete_readd``
   * - ``tenants_no_cover_wait``
     - without the start wait for an earlier covering DELETE (script 4)
     - counterexample
     - 81,038
     - 1
     - ``update_delete_nested_pair``
   * - ``tenants_pipeline_turn_any``
     - turn compare that ignores the tenant's order (AAB)
     - counterexample
     - 10,822
     - 1
     - ``update_delete_fence``, ``update_spare_reuse``
   * - ``tenants_pipeline_filter_any``
     - filter pick that ignores the tenant's order (AAB)
     - counterexample
     - 3,671
     - 0
     - ``update_delete_readd``
   * - ``tenants_pipeline_flip_in_drain``
     - flip during the tenant's previous drain (AAB, routes that do not
       nest)
     - counterexample
     - 15,229
     - 1
     - ``update_delete_burst``, ``update_delete_group_split``
   * - ``tenants_pipeline_not_landed``
     - turn without the empty admission cycle after the last filter write
       (AAB)
     - counterexample
     - 23,830
     - 3
     - ``update_delete_fence``, ``update_delete_group``
   * - ``tenants_pipeline_other_fence``
     - fence counting the other tenant's lookups (ABA)
     - counterexample
     - 18,805
     - 1
     - ``update_delete_group_tenants``, ``update_longer_add``
   * - ``tenants_pipeline_no_lock_bypass``
     - lock compare that misses the command started in its cycle (AAB)
     - counterexample
     - 522
     - 0
     - ``update_same_bucket``
   * - ``tenants_pipeline_no_cover_wait``
     - without the covering DELETE wait (AAB)
     - counterexample
     - 954
     - 0
     - ``update_delete_nested_pair``
   * - ``tenants_pipeline_cover_no_bypass``
     - covering compare that misses the DELETE started in its cycle (AAB)
     - counterexample
     - 920
     - 0
     - ``update_delete_nested_consecutive``

Every run ended as expected. The longest, ``tenants_short_replacement``,
took 121 seconds. A busier machine can push a run past the limit, which
then fails it. The flow table's eight runs, which the
same target makes, are described in the flow table's interface
specification under "Model checking", and in this run they also ended as
expected, the longest in 92 seconds.

The last column names the top-level test that reaches the case of each
counterexample. The runs that came with the narrowed DELETE turn are
covered as follows. A shorter route replacing a longer one
(``messages_turn_no_shorter_add``) is the even round of
``update_replace_covering``. Three tests were written for the other cases:

* ``update_delete_behind_filter_write`` sets a route's bit with a
  FILTER_WRITE that waits behind a slow ADD, ahead of a DELETE of the route
  above it (script 13). The ADD of the route itself carries no word and
  passes its filter step at once, and the slow ADD nests with neither, so
  only the wait for the FILTER_WRITE holds the DELETE back. The scoreboard
  takes a route in the table to be found whatever its filter bit, so a
  slow ADD of another tenant holds the ADD's response back until the
  FILTER_WRITE has set the bit.
* ``update_delete_freed_add`` starts the DELETE after its nesting ADD has
  freed its context, while the ADD's filter word waits behind a slow
  command (script 8). Next-hop changes of another tenant hold every other
  context, and the test checks at the ports that the last of them reads
  only after the ADD's last write response. In ``update_replace_covering``
  the DELETE starts while the ADD still holds its context.
* ``update_delete_nested_consecutive`` has the two nested DELETEs taken in
  consecutive cycles, checks that the handshakes are one cycle apart, and
  times the longer route's bucket read against the shorter one's last write
  response. ``update_delete_nested_pair`` sends the pair back to back as
  well but checks neither.

The spare refusal is checked in scripts 14 to 17 of the message model. In
each, DELETE V empties an overflow bucket and a later ADD names that
bucket as its spare, and V fails its header write (14), its overflow read
(15), its check (16) or its length write (17). The ADD is presented on the
command port at any time before V has responded, because software would
name another spare once it had seen the failure, and it is taken at any
time after that. In script 17 the port holds it until V has responded, as
when the engine is full. The other commands count as accepted at the start
of the script. Script 16 has no variant of its own, and its case is
``update_spare_after_failed_check``.

Two variants remove isolation, which the block enforces by refusing the
command or the configuration, so their tests show the refusal. The
pipelined fence of ``messages_pipelined_no_fence`` is not used by the
engine, and its test is the one of the fence. A named test drives the
case, but only ``update_delete_nested_pair`` was also run on RTL with the
wait removed (see the design review, row 39).

Isolation
---------

The register model (``dv/model/swl_model_regs.cpp``) runs the isolation
checks of an enabling ``TENANT_CTRL`` write against the other tenants'
enables, and against the drains and commands in flight that a test sets in
its status, and keeps ``CHECK_STATUS`` as the last refusal leaves it. The
update model runs the checks of an ``EPOCH_SWITCH`` against the other
tenants' enables and any drains that the test names for the command, and
records the refusal in the same way. The testbench lets an enabling write
take PREADY in any access cycle from 2 to ``T + 4``, or to ``2T + 8`` when its
first access cycle falls between an epoch switch's command handshake and its
response, and prints the longest wait.

Each test below states its intent beside the model, so a case that the
model itself judged wrongly fails as well. The layouts leave a free gap of
one region after every region (and a free window after every window in
``isolation_enable``), so that each overlap has a disjoint neighbour that
must be accepted.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``isolation_enable``
     - tenant 1 enabled with a one-word region on the first and the last
       word of each family's region of tenants 0 and 2 (tenant 2 on bank 1),
       from either family and in either of its own banks, then on the free
       words next to them; a region over tenant 0's regions and its own; the
       IPv6 table on the first and last bucket of the IPv4 table and next to
       it; the IPv6 region on the last IPv4 word and next to it; a one-bucket
       window on the first and last bucket of three other windows and next
       to them; a disabled tenant's window, and that tenant refused once
       tenant 1 holds it; a region under another tenant's family without
       slots. ``CHECK_STATUS`` is read after every refusal
   * - ``isolation_random``
     - at least 3,000 (small) or 4,000 (large) random steps over every
       tenant, and up to twice as many until both refusal floors below are
       reached:
       regions in the first 512 words, windows of 1 to 16 MiB in the first
       512 MiB with the tables inside, families with and without slots,
       bank changes, disables and enabling writes, a few values out of
       range. PSLVERR of every write and ``CHECK_STATUS`` after every
       enabling step follow the register model. At least 20 refusals must
       name another tenant's window and 20 another tenant's region
   * - ``isolation_switch``
     - switches of tenant 1 whose shadow region sits on the first or last
       word of its active region of the other family, in both directions,
       or of a region of tenant 0 or 2, each with ``CHECK_STATUS``, and the
       disjoint variants accepted; a disabled tenant's region accepted;
       tenant 0's old region refused while its drain is held by held
       results and accepted after it, and tenant 0's own switch during
       that drain refused as drain busy without changing ``CHECK_STATUS``;
       a disabled tenant enabled during its own drain; the three window
       registers refused while an ADD of the tenant waits for its write
       response, and another tenant refused on that window then; ADD and
       DELETE of a disabled tenant refused with ``UpdErrWindow`` ahead of
       the length check, its ``FILTER_WRITE`` accepted
   * - ``isolation_filter_words``
     - tenant 1's shadow IPv4 region is written onto tenant 0's active one.
       A filter word there is then refused for tenant 0 and for tenant 1
       (``FILTER_WRITE`` of either family and an ADD with that word), while
       tenant 0's lookups under a route whose bits are in that word keep
       the route. Tenant 1's switch is refused with ``UpdErrConfig`` and
       ``CHECK_STATUS`` names tenant 0. The word stays refused once tenant 0
       is disabled, and is taken once tenant 0 has no IPv4 slot
   * - ``isolation_neighbours``
     - tenants 0 and 1 with adjacent IPv4 regions and tenant 0's IPv4 table
       ending where tenant 1's window starts. Filter words on either side of
       the boundary (a tenth of them on the other side, which must be
       refused), ADD and DELETE in the two boundary buckets and random
       updates of both, under lookups of both: every result is before or
       after the commands it overlaps and the memory matches the model
   * - ``isolation_enable_retry``
     - tenant 1 disabled with its window grown over tenant 0's, and its
       refused enabling write sent again as soon as it is answered, for
       2,000 cycles in each of two rounds. In the first round tenant 0
       switches to a valid shadow bank (``UpdOk``), in the second eight
       times, at random offsets, to a shadow bank with budget 0
       (``UpdErrConfig``). Every switch must be answered within ``4T + 40``
       cycles of its command handshake, every enabling write with PSLVERR
       within its PREADY bound, and the 120 lookups of the other tenants
       sent at the start of a round within the round. ``CHECK_STATUS``
       after each round holds the enabling write's refusal, and
       ``TENANT_CTRL`` of tenant 1 stays clear. A switch with the APB port
       idle is timed for reference
   * - ``check_status_bits``
     - ``CHECK_STATUS`` of refused enabling writes of tenant 1. A 1 MiB
       window based one bucket above its alignment with the IPv4 table at
       the aligned base sets ``WINDOW`` alone, and with a table of one
       bucket in the last 64 bytes of the misaligned window also ``TABLE``,
       like a table just past an aligned window. The window overlap takes
       the base as written, so a misaligned 4 GiB window that reaches 64
       bytes into tenant 2's sets ``WINDOW`` and ``TENANT_WINDOW`` and names
       tenant 2. A 32-byte window, lengths out of order, an IPv6 region
       misaligned on the IPv4 one and budget 0 set bits 0 to 5 together. The
       window of the last tenant and the region of tenant 2, and the other
       way round, set ``TABLE``, ``TENANT_REGION`` and ``TENANT_WINDOW`` and
       name tenant 2. An IPv6 family without slots whose region and table
       break every rule passes, and the accepted write leaves
       ``CHECK_STATUS`` as it was

The first five tests, ``registers`` and ``check_status_bits`` pass in both
builds. The register model places the tables of a misaligned window against
the base with its bits below the window size cleared, as the interface
specification does. The tables of ``isolation_random`` start at or above
the window base, where the aligned and the misaligned base give the same
bits, so only ``check_status_bits`` tells the two placements apart.

The bound of ``4T + 40`` cycles in ``isolation_enable_retry`` covers the
switch's own checks, the check of one enabling write ahead of it and the
command and response path, with room to spare. A switch alone is answered in
16 cycles in the small build and 28 in the large one. On the default seed,
switches beside the writes are answered in at most 23 (small) and 47
(large) cycles, and enabling writes in access cycle 14 and 38 at the latest
(``2T + 6``).

Unit testbenches
----------------

``dv/unit/`` holds self-checking testbenches of the probe scheduler, of
priority select, of the update engine, of the register file's
statistics and of the two-port RAM wrapper, built for both builds and run
on seed 7 by ``make test``. Each build makes ten runs: ``probe_sched``,
``prio_select``, ``prio_select_backpressure``, ``regs_stats``, ``ram`` and
the five runs of the update engine testbench. Failures of a unit testbench are listed in
``dv/unit/known_failures.txt``.

The scheduler testbench models the read tracker's slot pool, the overflow
hops and the memory's returns, and checks every AR against the requested
reads (order, address, slot, issue report). In every cycle it also checks
that the AR handshakes stay within one R beat a cycle, with room for the
reads that the AR queue releases at once after a stall, and at the end that
no deficit fell below ``-(B_MAX + R) x beats_per_bucket`` beats. Its phases
run in this order:

.. list-table::
   :header-rows: 1

   * - phase
     - stimulus
     - checks
   * - ``latency``
     - lone rounds of idle tenants
     - round to ARVALID within three cycles
   * - ``random``
     - random weights, backpressure, AR stalls of up to 600 cycles, hops,
       update reads, pool limits from 2 slots
     - every read issued once, hops ahead of primaries
   * - ``exhaust``
     - a pool of four slots, every primary hopping
     - hops issued with no free slot
   * - ``fairness``
     - every tenant backlogged, weights 1, 4 and 16
     - beat shares within 5% of the weights, reads at the full beat rate
   * - ``sparse``
     - a one-read round every 2,000 cycles against backlogged tenants, then
       rounds of two to eight reads
     - its first read within four cycles, later reads one a cycle while the
       reserve lasts (eight reads in both builds)
   * - ``bursty``
     - a weight-1 tenant in short bursts against backlogged tenants
     - its share at most 2.5 times its weight share plus ``B_MAX`` reads
   * - ``contention``
     - idle tenants coming back a few cycles apart
     - first read within four cycles plus ``beats_per_bucket`` cycles for
       each participant served early meanwhile
   * - ``hops``
     - every primary of one tenant hopping, a pool of 12 slots, all
       backlogged
     - beat shares within 5% of the weights, hops included
   * - ``debt``
     - a full round of ``B_MAX`` reads from idle, every primary hopping
     - debt below the borrowing floor, and within its bound
   * - ``update``
     - update reads always waiting beside backlogged tenants, update
       weight 8
     - the update engine's share within 5% of its weight, reads at the full
       beat rate
   * - ``busy``
     - a weight of 250 for every tenant, half of them with so few contexts
       that their lists run empty while they stay active
     - beat shares within 5% of the weights
   * - ``overtake``
     - busy tenants whose lists run empty now and then, against a tenant
       back from idle with rounds of two to eight reads
     - the idle tenant's reads one a cycle, none overtaken by a busy tenant

The priority select testbench drives candidates, issues, outcomes and sent
results, and checks rounds, decisions and releases against its own model of
the lookups. Its phases are mixed traffic, small budgets at full admission
rate, a gapless candidate stream that needs ``hold_req`` bubbles, error
ordering with returns in any order, and one candidate, outcome and result
per cycle, and an overload phase in which lower contexts keep taking
lookups without reads while stage-1 decisions arrive about every second
cycle and context 31 waits among them, and an outcome flood with an
outcome offered in every cycle. Every decision without a read is checked
against ``C + 6`` cycles from its candidate vector, and in the flood
against 14 cycles (13 with two beats a bucket) plus 4 for every other one
waiting with it. Every beat skip must come while a decision without reads
waits, at most ``4 + ceil(n / 4)`` in any ``n`` cycles. The probe scheduler
testbench holds an R beat in 10% of the cycles of its random phase and
checks that the grants pay for each of them. The run
``prio_select_backpressure`` adds short and then long
``round_ready`` stalls of up to 400 cycles at full rate. It checks that
the round queue never holds more than it can take, because priority select
holds admission before the queue fills.

The statistics testbench (``regs_stats``) drives lookup events of one
tenant into the register file's statistics block every cycle and reads the
lookup counter as LO then HI. No counter counts to bit 32 in a run, so we
force every low half to 48 below the carry once after reset. Eight passes
shift the reads by a cycle each against the events, so the carry meets
every cycle between a LO read and its HI read. Every 48-bit value must lie
within four events of those sent and must never fall, and each pass must
read a value past the carry.

The RAM testbench (``ram``) builds ``swl_ram_1r1w`` with ``SYNTHESIS``
defined, so the array is made of two rows of register file macros (on
their simulation model) and a word of 100 bits spans two of them. It fills
all 256 words and then makes random reads and writes for 6,000 cycles,
never reading the word written on the same edge. The word read must show
in the next cycle and stay until the next read, whatever the read address
does meanwhile, as it does in the wrapper's own model. The other tests only
reach that model, because simulation does not map the macros.

The update engine testbench stands in for every partner of the engine. Its
memory serves the engine's reads from a bucket image, its AXI subordinate
lands writes and answers them late and in any order, and it takes filter
writes, admits and decides lookups of every tenant and answers epoch
switches. Every tenant is enabled, with a window and a slice of the filter
words that no other tenant shares, so that a legal filter word never lies
in another tenant's region. The testbench decides each ADD and DELETE
itself from the buckets it served, and checks every write (address,
strobes, data), filter word and response against that decision. The
ordering checks follow the update ordering rules:

* Two commands in flight never hold one bucket, and a spare is written only
  after the last write response of every earlier command of its tenant.
* A DELETE makes its first write only after every earlier FILTER_WRITE
  and EPOCH_SWITCH of its tenant and every earlier ADD of its tenant whose
  route nests with its own has had its last write response and its filter
  word, after every earlier DELETE of its tenant whose route nests with its
  own has had its last write response, and after every lookup of its tenant
  admitted before that turn has been decided.
* Filter words of one tenant are written in command order, each after the
  write responses of its own command and of every earlier command of the
  tenant.
* Responses are sent in command order, each after its command's last write
  response and filter word.

Commands and lookups of other tenants never hold a DELETE, and the
``tenant_pass`` phase requires the engine to let one through. Before the
engine starts, the ``checker`` phase gives the ordering checks made-up
histories. It expects a fault for each of the tenant's own open writes,
missing filter words and undecided early lookups, and none for another
tenant's traffic.

.. list-table::
   :header-rows: 1

   * - run
     - phases
     - stimulus
   * - ``update_directed``
     - ``checker``, ``basic``, ``checks``, ``free_length``, ``errors``
     - made-up histories for the checks, then insert, next-hop rewrite,
       fill, spare, overflow insert and delete and unlink, every intake
       check, a filter word in a region that another tenant's counting
       region covers and in one that does not count, ADD, DELETE, filter
       words and a switch of a disabled tenant, entries with a clear valid
       bit and a length other than 255,
       an overflow pointer outside the window, read errors and a write
       error at each step
   * - ``update_meet``
     - ``spare_reuse``, ``same_bucket``, ``slow_head``, ``tenant_pass``
     - a DELETE that empties an overflow bucket which the next ADD takes as
       its spare, write responses 150 to 250 cycles late, back-to-back
       commands on one bucket, a read held 2,000 cycles ahead of 3 ``U`` fast
       commands, and a DELETE behind another tenant's ADD whose read is
       held 2,000 cycles, which must write before that read returns
   * - ``update_random``
     - ``random``, ``dense``
     - random commands of every tenant with spares and filter words,
       lookups admitted in up to 60% of the cycles and decided up to 800
       cycles later, every ready at 60 to 70%, for 60,000 cycles and then
       40,000 cycles with latencies of at most 20 cycles
   * - ``update_random_errors``
     - ``random_errors``
     - random traffic without spares, 3% of the reads and writes answered
       with an error, 30,000 cycles
   * - ``update_reset``
     - ``reset``
     - reset in mid-traffic, a command offered from the first cycle after
       it, then 10,000 cycles of random traffic

Coverage and mutants
--------------------

The harness of the top-level tests is built with line and branch coverage
and the cover points of the RTL, so every run of the list leaves coverage
data. ``make coverage-gate`` merges the data of both builds and fails when
less than 90% of the RTL's lines or of its branches were reached or when a
cover point was never hit. Every exclusion in
``dv/formal/coverage_exclusions.txt`` gives its place, the text found
there and its reason. The gate fails when that text is not within five
lines of the place, or when an exclusion covers a point that the tests
reach. Four cover points sit in the read tracker: an overflow hop, an
overflow pointer outside the window, a read error and, in the small build,
a second beat that directly follows its first. Two sit in the register
file: an enabling write that waits behind an epoch switch under check, and
a switch that waits behind an enabling write, both reached by
``isolation_enable_retry``.

Three exclusions remain: the package's build function, which runs only at
elaboration, and the defaults of the update context's write kinds and of a
bank's family registers, whose cases name every value that can arrive.
With the data of the large, small and reduced builds merged, the gate
reaches 99.66% of lines (1,462 of 1,467), 98.16% of branches (1,443 of
1,470) and all six cover points.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the test that the row names, which must then fail. The
rows are deliberate test bugs, and the design never contains them. A build
error or a wall-clock time-out is no kill, but the cycle watchdog of a
testbench is. A row that survives its test passes only when its
equivalence proof in ``dv/mutants/proofs/`` holds or when it is one of the
two waivers of ``dv/mutants/waivers.tsv``, each with its reason. A proof is
an EQY run of the original file against the mutated one, or a SymbiYosys
miter of the two copies of the module, whose module names the run gives
``_gold`` and ``_gate`` suffixes. The SymbiYosys proofs run ``check
-assert`` after elaboration, so a port that the miter leaves open stops the
proof with an error instead of giving each copy its own free input. A
survivor that is settled neither way is listed with its reason in
``dv/mutants/known.tsv`` and stays a known issue.

The table holds 77 one-line faults, drawn across every unit, the update
engine and the register file's statistics, epoch and isolation logic.

A row is found at its line, or anywhere in its file when its text occurs
there exactly once. The texts of m33 to m35 and m40 occur twice in their
files, so those rows name their lines (184, 201 and 206 of the update
contexts and 117 of the statistics module). Twelve rows (m04, m06, m09, m15
to m19, m51, m61, m63 and m64) no longer count, because their text is gone
from their files, so 65 count. In the CI run on
commit bbff9bc the mutant table ran beside the other checks in 1,907 s and
passed. Each mutant build took 6 to 231 s.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 60
   * - proved equivalent
     - 3 (m03 by EQY in 742 s, m50 by SymbiYosys in 72 s, m65 by
       SymbiYosys in 6 s)
   * - waived
     - 2 (m12, m23)
   * - known survivors
     - none
   * - no longer counted
     - 12

The rows are settled by these tests:

.. list-table::
   :header-rows: 1

   * - test
     - rows killed
     - other rows
   * - ``random``
     - m01, m05, m07, m20, m21, m24, m25, m48, m49, m74, m75
     - m03 proved, m23 waived
   * - ``quota_changes``
     - m02
     -
   * - ``registers``
     - m26 to m30, m53 to m56
     -
   * - ``statistics``
     - m40
     -
   * - ``update_random``
     - m31, m33 to m39, m46, m57 to m59, m77
     -
   * - ``update_errors``
     - m32, m70, m71
     -
   * - ``update_epoch_random``
     - m44, m45
     -
   * - ``isolation_switch``
     - m43
     -
   * - ``isolation_random``
     - m66 to m68
     - m65 proved
   * - ``isolation_filter_words``
     - m69
     -
   * - ``completion_bound``
     - m47
     -
   * - ``reset_mid_traffic`` (large build)
     - m22
     -
   * - prio_select unit testbench
     - m08
     - m50 proved
   * - probe_sched unit testbench
     - m10, m11, m13, m14, m52, m60, m62, m76
     - m12 waived
   * - regs_stats unit testbench
     - m41, m42
     -
   * - RAM unit testbench
     - m72 (small build), m73 (large build)
     -

Every test runs in the small build unless named otherwise. Most tests
fail within a few seconds, and the longest besides m59 were m74 (73 s),
m20 (66 s) and m01 (62 s). m59 makes the last write of a command start
again after its response, so the command never responds while the repeated
writes still count as progress for the general watchdog. The update
response watchdog kills it at cycle 101,976, after 3.3 s. The cycle limit of
``update_random`` alone would take about 300 s, the runner's limit of
processor seconds a test.

In m47 the completion arbiter's round-robin pointer also moves on early
picks, so the unmarked tenant it points at loses its turn.
``completion_bound`` was written for it and kills it in the small build:
tenant 1 waits for 12 results of others against the bound of 7. m50 and
m65 are equivalent from reset, and each is proved by a SymbiYosys miter of
the original and the mutated module, reset together in the first cycle,
with basecase and k-induction at a stated depth. The miter of m65
(``swl_regs_isolation``, small build) asserts equal outputs and equal flops
but for the subject's window register and the window ends registered from
it, at depth 12. The miter of m50 (``swl_prio_select_rounds`` with four
contexts, an arrival queue of four and full-width rounds) asserts equal
outputs, the same rounds waiting in the same order across buffer, RAM read
and RAM, and the pointer invariants of each copy, at depth 2. Neither proof
passes on a mutant that does change the result (m66 in the scan, a bypass
that ignores a non-empty RAM in the rounds).

What continuous integration runs
--------------------------------

``make ci`` runs lint and elaboration of the three builds, the model
self-test, every unit testbench run listed above in the large and small
builds, every top-level test above in the large and small builds, the
tests ``random``, ``latency`` and ``registers`` of the reduced build, the
coverage gate with its six cover points, the formal proofs with their
property runs in both simulators, and the whole mutant table. Each
performance test runs on its fixed seed only.

The two blocks' suites run side by side. Each block's mutant table needs
only the sources, so it starts together with the block's checks at
``nice -n 19`` and takes the cores that the checks leave idle. Its time
limits count processor seconds (300 per test run, 2,400 per build and 1,800
per proof), so a mutant that waits for a core is not stopped, and a command
that sleeps is stopped an hour past its limit. The proofs still follow the
tests, because their limits are in wall-clock time. The LPM engine's mutant
table is the larger and usually ends last, so it runs ``nproc`` mutants at a
time, and the flow table's mutants, builds and test runs take half of
``nproc``. A mutant worker keeps its copy of the tree and its builds from
one mutant to the next and compiles through ccache where it is installed, so
an object whose source is the same as in an earlier build is not compiled
again.

These are not run by it:

.. list-table::
   :header-rows: 1

   * - check
     - reason
   * - the other top-level tests on the reduced build
     - The reduced build exists for the layout and the netlist checks, and
       its three tests show that the RTL works at its sizes. The
       performance tests are defined for the product builds.
   * - ``perf_update`` and ``perf_latency`` on further seeds
     - Each takes several minutes. The seeds are run by hand with
       ``make test-one ... ARGS=+seed=N`` when the figures are quoted.
   * - ``make test-sim``, the top-level tests in the second simulator
     - It doubles the test time. The formal property modules run in both
       simulators within ``make formal``.
   * - ``make model``, the Murphi models
     - Its 64 runs take about 45 minutes with two at a time and need the
       rumur package.
   * - ``make synth``, ``make pnr``, ``make equivalence`` and ``make gls``
     - These are the sign-off steps of a release, outside the per-landing
       run, and take about 25 minutes together.

Formal proofs
-------------

We prove the common blocks, the deficit round robin of the probe scheduler,
the read tracker and the response order of the update engine in SymbiYosys
at small sizes. The properties of each
block sit in a property module in ``dv/formal/props/`` that is bound into
every instance of the block. The proof reads them with ``FORMAL`` defined, as
clocked assertions of one expression, and the simulator reads the same
expressions through ``SWL_ASSERT``. What a block needs from its neighbours is
assumed only in the proof of that block. Inside another unit under proof, and
in simulation, it is asserted, so the real neighbours are held to it.

.. list-table::
   :header-rows: 1

   * - block and size
     - properties
     - engine and result
   * - ``swl_free_list``, 32 identifiers (the smallest it takes), two
       releases per cycle
     - Every identifier is free, waiting in the three-entry output queue or
       held by a user, and never two of these. No identifier sits in the
       queue twice. The free count is 32 less the identifiers held. When an
       identifier is not held, one is offered within one cycle, and the
       offer stays steady until it is taken.
     - k-induction at depth 2, unbounded
   * - ``swl_fifo``, depths 3 and 4, and ``swl_skid``, 4-bit data
     - The output follows a reference queue, so nothing is lost, duplicated
       or reordered. Count, valid and ready follow the occupancy, and the
       head stays steady until it is taken.
     - k-induction at depth 3, unbounded
   * - ``swl_rr_arb``, 4 and 5 requesters
     - There is one grant, only to a requester, whenever there is a request.
       A request held up is granted after at most 3 (or 4) grants to others.
     - PDR, unbounded
   * - ``swl_probe_sched_drr``, 4 participants, a debt of 2 reads, reads of
       one and of two beats, steady weights of 1 and 2
     - Grants go only to eligible participants, one at a time, and only
       while grants or early grants are enabled. A round starts only when no
       eligible participant has credit for a read, credit that covers an
       eligible read is granted before anything else but an early grant, a
       credit grant never passes an eligible funded participant whose credit
       has a higher top set bit, and no participant's credit exceeds its cap
       (two quanta or 32 reads a unit of weight, at most 510 beats). A fresh grant goes only to a
       participant with nothing waiting ahead of the scheduler. Whenever
       grants are enabled and a hop is ready, something is granted, and when
       no primary can get a tracker slot a hop is granted. These hold from
       reset on, while the registered quantum, cap and round threshold still
       hold their reset values.
     - PDR, unbounded
   * - ``swl_read_tracker``, 32 slots, 2 tenants, buckets of one and of two
       beats
     - Every last beat is delivered exactly once, three cycles later and for
       its own slot, as an outcome, a hop or update data. A slot is released
       only while it is held and after its last beat. A hop keeps its slot
       and happens at most once per slot. No slot that is held is free or
       waits in the free list's output queue, and the free list properties
       hold inside the tracker.
     - k-induction at depth 4, unbounded. A cover run of 16 cycles reaches a
       hop that returns and releases its slot, and a slot taken twice.
   * - ``swl_update``, 16 update contexts (the fewest its arbiters take), 2
       tenants, no lookups
     - Every response answers an accepted command, in command order, with
       its tag and tenant, and stays steady until it is taken.
     - BMC, bounded at 10 cycles, which covers commands answered without a
       bucket write. A cover run reaches an ADD answered after its bucket
       write in 16 cycles.

The assumptions are the ones the neighbours of each block keep:

* A user of the free list releases only identifiers it holds, and two
  releases in one cycle name different identifiers.
* The caller of the round robin makes a participant eligible only while it
  is backlogged, enables early grants whenever it enables grants, and makes
  every participant with a ready hop eligible while grants are enabled. Hops
  keep every deficit above the debt limit, as the engine's one hop per slot
  does.
* The scheduler takes a slot only when one is offered and issues one primary
  per slot it holds. The memory returns beats only for a slot whose primary
  or hop is outstanding, and in the small build the first beat of a bucket
  before its last.
* The update engine gets read data only for a context whose read was
  issued, a write response only for a context whose address and last data
  beat were sent, and one epoch response per request. Its lookup inputs stay
  idle in the proof, so a DELETE never waits for lookups there.

``make formal`` runs every proof and fails on any result but a pass, so an
undecided induction, an unreached cover or a time-out (ten minutes per proof)
fails too. The whole run takes about two minutes on two cores, most of it
in the bounded update engine proof. It then runs the property modules of the
common blocks and of the deficit round robin on random traffic at the proof
sizes, with a reset every 20,011 cycles, in both simulators. Each run fails
on any failed assertion (``make formal-sim`` and ``make formal-sim-second``
run them alone). The top-level tests of both builds were also run with
``dv/formal/props/props.f`` added to the harness build, and no property
failed.

The update engine's response order is proved only to 10 cycles, because
each further cycle of the bounded run takes half a minute or more, and its
per-bucket serialization and publishing order are not proved at all.

No bound is proved on how long one tenant's hop waits, and none holds at the
interface of the round robin alone. While credit is left with a participant
that waits for a tracker slot, spare grants go to the first eligible
participant after the last grant, so a participant with a new hop every
cycle keeps another one's hop waiting. In the engine each slot makes at most one
hop, which limits that wait.
