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

