Test plan
=========

Every top-level test drives ``swl_lpm`` from the C++ testbench in
``dv/tb/`` against the AXI memory model and checks each result, and the
reads it caused, against the reference model in ``dv/model/``. Each test
runs on a fixed seed in both builds, under both simulators, with assertions
on. ``make test`` runs the list below, and ``make test-one TEST=name
BUILD=large`` runs one test.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``random``
     - random tables and traffic with random latency, reordering, split
       32-byte halves, interleaved beats (small build) and backpressure on
       every port, per-tenant read totals
   * - ``false_positive``
     - every candidate a false positive, so lookups fall to the default route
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
     - 12 cycles from request to AR and 8 from the last R beat to the result
   * - ``throughput``
     - one lookup and one result per cycle, one AR per cycle
   * - ``arready_hold``
     - ARREADY held low while decided lookups have queued reads
   * - ``slot_exhaustion``
     - every bucket linked with the read slot pool used up
   * - ``credit_backpressure``, ``credit_quota``
     - a tenant without credits holding its quota, guarantee checks,
       credit saturation
   * - ``reset_first_cycle``, ``reset_mid_traffic``, ``random_init``
     - an access on every port in the first cycle after reset, reset under
       traffic, and a random start state
   * - ``registers``
     - programming from reset, every register and every PSLVERR case
   * - ``perf_throughput``
     - lookups per cycle against the memory bound, 16 tenants backlogged,
       memory latency 200 to 400 cycles
   * - ``perf_fairness``
     - read-beat shares over 100,000 cycles with equal and unequal weights,
       and with one tenant's filters loaded and its buckets linked
   * - ``perf_latency``
     - a tenant under its share against 15 backlogged ones, cycles past its
       memory latency

Unit testbenches
----------------

``dv/unit/`` holds self-checking testbenches of priority select (rounds,
decisions, releases, full rate) and of the probe scheduler (issue order,
addresses, overflow hops, slot use, DRR shares with weights 1, 4 and 16, a
sparse tenant among backlogged ones, and a bursty light tenant).

Formal proofs
-------------

We prove the common blocks, the deficit round robin of the probe scheduler
and the read tracker in SymbiYosys at small sizes. The properties of each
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
     - Every identifier is free, offered or held by a user, and never two of
       these. The free count is 32 less the identifiers held. An identifier
       that is not held is offered within one cycle, and the offer stays
       steady until it is taken.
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
     - Grants go only to eligible participants, one at a time. Whenever the
       port has room and a hop is ready, something is granted, and when no
       primary can get a tracker slot a hop is granted.
     - PDR, unbounded
   * - ``swl_read_tracker``, 32 slots, 2 tenants, buckets of one and of two
       beats
     - Every last beat is delivered exactly once, three cycles later and for
       its own slot, as an outcome, a hop or update data. A slot is released
       only while it is held and after its last beat. A hop keeps its slot
       and happens at most once per slot. The slot offered is never one that
       is held, and the free list properties hold inside the tracker.
     - k-induction at depth 4, unbounded. A cover run of 16 cycles reaches a
       hop that returns and releases its slot, and a slot taken twice.

The assumptions are the ones the neighbours of each block keep:

* A user of the free list releases only identifiers it holds, and two
  releases in one cycle name different identifiers.
* The caller of the round robin makes a participant eligible only while it
  is backlogged and the port has room, and makes every participant with a
  ready hop eligible while the port has room.
* The scheduler takes a slot only when one is offered and issues one primary
  per slot it holds. The memory returns beats only for a slot whose primary
  or hop is outstanding, and in the small build the first beat of a bucket
  before its last.

``make formal`` runs every proof and fails on any result but a pass, so an
undecided induction, an unreached cover or a time-out (ten minutes per proof)
fails too. The whole run takes three to four minutes on two cores, most of it
in the free list and read tracker proofs. It then runs the property modules
of the common blocks and of the round robin in the simulator on random
traffic at the proof sizes, with a reset every 20,011 cycles (``make
formal-sim`` runs this part alone). The top-level tests of both builds were also run with
``dv/formal/props/props.f`` added to the harness build, and no property
failed.

A bound on how long one tenant's hop waits and the ordering rules of the
update engine are not proved. The hop wait bound does not hold at the
interface of the round robin alone. While the pointer rests on a participant
that waits for a tracker slot, spare grants go to the first eligible
participant after the pointer, so a participant with a new hop every cycle
keeps another one's hop waiting. In the engine each slot makes at most one
hop, which limits that wait.

Planned with the update engine
------------------------------

These tests come with the update engine, because they need its command
stream:

* ADD and DELETE streams beside random lookups, every result the route
  from before or after each overlapping update;
* an update to the bucket a lookup is reading, and DELETE then ADD on one
  slot with the two halves of a read served at different times;
* ADD of a longer prefix followed by DELETE of a shorter one in another
  bucket, with lookups filtered between the two (a result must never be
  DEFAULT);
* DELETE that empties an overflow bucket followed by an ADD that takes the
  same bucket as its spare under another primary (the new route must
  survive);
* full bucket, spare use, overflow insert, overflow emptied and unlinked;
* an epoch switch that renumbers the active lengths with 500 lookups in
  flight, a switch while one tenant is out of credits, a second switch
  during a drain, and a switch refused for an overlapping region;
* every update error case;
* the update throughput target.

